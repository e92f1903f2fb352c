#!/usr/bin/env python3
# =============================================================================
# report.py : synthesis and layout figures from the flow reports
# =============================================================================
import argparse
import json
import pathlib
import re
import sys

UNITS = ("ctrl", "ingress", "regbuf", "link", "vtxassoc", "puppi", "outsort")
FLOP = re.compile(r"^(DFF|SDF|ASYNC_DFF)")
LATCH = re.compile(r"^(DHL|DLL)")


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} not found")
    return path.read_text(errors="replace")


# -----------------------------------------------------------------------------
# Cell statistics
# -----------------------------------------------------------------------------
def module_stats(text):
    stats = {}
    for match in re.finditer(r"^=== (\S+) ===\n(.*?)(?=^=== |\Z)", text, re.S | re.M):
        name, body = match.groups()
        if name == "design":
            continue
        if "Local Count" not in body:
            raise Missing(f"no statistics for module {name}")
        cells = re.search(r"^\s+(\d+)\s+\S+\s+cells$", body, re.M)
        types = re.findall(r"^\s+(\d+)\s+\S+\s+(\w+_ASAP7_75t_\w+)$", body, re.M)
        stats[name] = {
            "cells": int(cells.group(1)) if cells else 0,
            "flops": sum(int(n) for n, cell in types if FLOP.match(cell)),
            "latches": sum(int(n) for n, cell in types if LATCH.match(cell)),
        }
    return stats


def unit_of(module):
    match = re.search(r"\$tq_pfc\.u_(\w+)", module)
    return match.group(1) if match else "top level"


# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------
def section(text, name):
    match = re.search(rf"^STA-SECTION {name}\n(.*?)^STA-SECTION-END {name}$", text, re.S | re.M)
    if not match:
        raise Missing(f"timing section '{name}' missing")
    return match.group(1)


def paths(text):
    found = []
    for block in re.split(r"^(?=Startpoint:)", text, flags=re.M)[1:]:
        start = re.search(r"^Startpoint: (\S+)", block, re.M).group(1)
        end = re.search(r"^Endpoint: (\S+)", block, re.M).group(1)
        slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((VIOLATED|MET)", block, re.M)
        if not slack:
            raise Missing(f"path {start} -> {end} has no slack line")
        cells = set(re.findall(r"^\s.*?\s(\S+)/\w+ \(\w+_ASAP7_75t_\w+\)", block, re.M))
        found.append({"start": start, "end": end, "slack": float(slack.group(1)),
                      "levels": max(len(cells) - 1, 0)})
    return found


def worst_slack(text):
    match = re.search(r"worst slack max (\S+)", text)
    if not match:
        raise Missing("worst slack line missing")
    return match.group(1)


def show_path(path):
    return (f"{path['slack']:8.1f} ps  {path['levels']:3} cells  "
            f"{path['start']} -> {path['end']}")


# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
def synth_report(work):
    reports = work / "reports" / "asap7" / "tq_pfc" / "base"
    stats = module_stats(read(reports / "synth_stat.txt"))
    timing = read(reports / "sta_synth.rpt")

    hierarchy = re.search(r"=== design hierarchy ===.*?^\s+(\d+)\s+\S+\s+cells$",
                          read(reports / "synth_stat.txt"), re.S | re.M)
    if not hierarchy:
        raise Missing("design hierarchy totals missing")
    units = {}
    for module, figures in stats.items():
        entry = units.setdefault(unit_of(module), {"cells": 0, "flops": 0, "latches": 0})
        for key in entry:
            entry[key] += figures[key]

    print("Synthesis of tq_pfc, ASAP7, slow corner (WC), clk 3125 ps")
    print("Resets are not buffered before placement, so only data paths are timed.\n")
    print(f"{'Unit':12} {'Cells':>9} {'Flops':>8} {'Latches':>8}  Worst slack, ps")
    unit_paths = {unit: paths(section(timing, f"unit {unit}")) for unit in UNITS}
    for unit in list(UNITS) + ["top level"]:
        figures = units.get(unit, {"cells": 0, "flops": 0, "latches": 0})
        worst = unit_paths.get(unit)
        slack = f"{worst[0]['slack']:.1f}" if worst else "-"
        print(f"{unit:12} {figures['cells']:9} {figures['flops']:8} {figures['latches']:8}  {slack}")
    total_flops = sum(entry["flops"] for entry in units.values())
    print(f"{'total':12} {int(hierarchy.group(1)):9} {total_flops:8}")

    print(f"\nWorst slack {worst_slack(section(timing, 'summary'))} ps")
    print("\nWorst paths of the design")
    for path in paths(section(timing, "paths")):
        print("  " + show_path(path))
    for unit in UNITS:
        print(f"\nWorst paths into tq_{unit}")
        for path in unit_paths[unit]:
            print("  " + show_path(path))
        if not unit_paths[unit]:
            print("  no registered endpoint")
    return 0


def pnr_report(work):
    metrics = {}
    for path in sorted((work / "logs").rglob("*.json")):
        try:
            metrics.update(json.loads(path.read_text()))
        except (json.JSONDecodeError, UnicodeDecodeError):
            continue
    keys = sorted(k for k in metrics if re.search(
        r"^finish__timing__(setup|hold)__ws|^detailedroute__route__drc_errors$"
        r"|^detailedroute__route__net$|^finish__design__instance__count$", k))
    if not any(k.startswith("finish__timing__setup__ws") for k in keys) or \
       "detailedroute__route__drc_errors" not in keys:
        raise Missing("layout metrics missing, the flow did not finish")
    failed = False
    print("Layout of tq_pfc at reduced capacities, ASAP7")
    for key in keys:
        value = metrics[key]
        bad = ("timing" in key and float(value) < 0) or (key.endswith("drc_errors") and value)
        failed = failed or bad
        print(f"  {key:56} {value}{'  FAIL' if bad else ''}")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pnr", action="store_true")
    parser.add_argument("work", type=pathlib.Path)
    options = parser.parse_args()
    try:
        return pnr_report(options.work) if options.pnr else synth_report(options.work)
    except Missing as error:
        print(f"report: FAIL, {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
