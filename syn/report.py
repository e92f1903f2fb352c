#!/usr/bin/env python3
# =============================================================================
# report.py : synthesis and layout figures from the flow reports
# =============================================================================
import argparse
import json
import pathlib
import re
import sys

FLOP = re.compile(r"^(DFF|SDF|ASYNC_DFF)")
LATCH = re.compile(r"^(DHL|DLL)")
CELL = re.compile(r"_ASAP7_75t_[RLS]$")

STAT_KEYS = {"wires", "wire bits", "public wires", "public wire bits", "ports", "port bits",
             "memories", "memory bits", "processes", "cells", "submodules"}
STAT_ROW = re.compile(r"^\s+(\d+|-)\s+(\S+)\s+(\S.*?)\s*$")
STAT_RULE = re.compile(r"^\s+(\+-+|\|\s+\+-|\|\s+\|)")
STAT_AREA = re.compile(r"^\s+Chip area for (?:top )?module '\\(\S+)': ([\d.]+)$")
STAT_SEQ = re.compile(r"^\s+of which used for sequential elements: [\d.]+ \((?:[\d.]+|-?nan)%\)$")
STAT_PREAMBLE = re.compile(r"^(Found gzip magic in file .*|\d+\. Printing statistics\.)$")

END_GROUP = re.compile(r"^(max_delay/setup|min_delay/hold) group \S+$")
END_HEAD = re.compile(r"^\s*Required\s+Actual$|^Endpoint\s+Delay\s+Delay\s+Slack$|^-+$")
END_ROW = re.compile(r"^(\S+)(?: \(\S+\))?\s+-?[\d.]+\s+-?[\d.]+\s+(-?[\d.]+) \((MET|VIOLATED)\)$")

PORT = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+);$")
PORT_DELAY = re.compile(r"^(set_input_delay|set_output_delay) (-?[\d.]+) (.*)\[get_ports "
                        r"(?:\{([^}]*)\}|(\S+))\]$")
EXCEPTION = re.compile(r"^(set_false_path|set_disable_timing|set_case_analysis)\b")
TREE_ROW = re.compile(r"^(\S+) (-?[\d.]+) (-?[\d.]+) (-?[\d.]+) (-?[\d.]+) (\d+) (\d+)$")
REFERENCE = re.compile(r"-reference_pin \[get_pins \{(.+?)\}\]")

# Port budgets of port_delays.tcl
PORT_MAX = 625.0
PORT_MIN = 50.0


class Failure(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Failure(f"{path} not found")
    return path.read_text(errors="replace")


def section(text, name, where):
    label = re.escape(name)
    match = re.search(rf"^STA-SECTION {label}\n(.*?)^STA-SECTION-END {label}$", text, re.S | re.M)
    if not match:
        raise Failure(f"{where}: section '{name}' missing")
    return match.group(1).splitlines()


def metric(metrics, path, key):
    if key not in metrics:
        raise Failure(f"metric {key} missing from {path}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        raise Failure(f"metric {key} in {path} is {value!r}, not a number")
    return value


# -----------------------------------------------------------------------------
# Yosys statistics
# -----------------------------------------------------------------------------
def stat_modules(text):
    """Cells, flip-flops, latches and area of every module in a stat report."""
    modules = {}
    references = set()
    current = None
    started = False
    for number, line in enumerate(text.splitlines(), 1):
        title = re.match(r"^=== (.+) ===$", line)
        if title:
            started = True
            current = {"cells": None, "flops": 0, "latches": 0, "area": None}
            modules[title.group(1)] = current
            continue
        if not started:
            if line.strip() and not STAT_PREAMBLE.match(line):
                raise Failure(f"synth_stat.txt line {number} not parsed: {line.strip()}")
            continue
        if not line.strip() or STAT_RULE.match(line) or STAT_SEQ.match(line):
            continue
        area = STAT_AREA.match(line)
        if area:
            current["area"] = float(area.group(2))
            continue
        row = STAT_ROW.match(line)
        if not row:
            raise Failure(f"synth_stat.txt line {number} not parsed: {line.strip()}")
        count, label = row.group(1), row.group(3)
        if label == "cells":
            current["cells"] = int(count)
        elif CELL.search(label):
            current["flops"] += int(count) if FLOP.match(label) else 0
            current["latches"] += int(count) if LATCH.match(label) else 0
        elif count.isdigit() and label not in STAT_KEYS:
            # a submodule row, checked against the module titles below
            references.add(label)
        elif label not in STAT_KEYS:
            raise Failure(f"synth_stat.txt line {number} not parsed: {line.strip()}")
    unknown = sorted(references - set(modules))
    if unknown:
        raise Failure(f"synth_stat.txt lists module {unknown[0]} but has no section for it")
    for name, figures in modules.items():
        if figures["area"] is None:
            raise Failure(f"synth_stat.txt has no chip area for {name}")
        if figures["cells"] is None:
            # a module without cells of its own prints no cells line
            if figures["area"] or figures["flops"]:
                raise Failure(f"synth_stat.txt has no cell count for {name}")
            figures["cells"] = 0
    return modules


# -----------------------------------------------------------------------------
# OpenSTA tables
# -----------------------------------------------------------------------------
def end_slacks(lines, where):
    """Slack of every row of a report_checks -format end table."""
    slacks = []
    for line in lines:
        if not line.strip() or END_GROUP.match(line) or END_HEAD.match(line):
            continue
        row = END_ROW.match(line)
        if not row:
            raise Failure(f"{where}: line not parsed: {line.strip()}")
        slacks.append(float(row.group(2)))
    return slacks


def worst(lines, where):
    slacks = end_slacks(lines, where)
    if not slacks:
        raise Failure(f"{where}: no constrained path")
    return min(slacks)


# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
def synth_report(block, work):
    reports = work / "reports" / "asap7" / block / "base"
    results = work / "results" / "asap7" / block / "base"
    modules = stat_modules(read(reports / "synth_stat.txt"))
    timing = read(reports / "sta_synth.rpt")
    period = read(results / "clock_period.txt").strip()

    units = [line.split() for line in section(timing, "units", "sta_synth.rpt")]
    if not units or any(len(entry) != 2 for entry in units):
        raise Failure("sta_synth.rpt: unit list empty or not parsed")
    untimed = " ".join(line.strip() for line in section(timing, "untimed", "sta_synth.rpt"))
    if "design hierarchy" not in modules or block not in modules:
        raise Failure(f"synth_stat.txt has no hierarchy totals for {block}")
    expected = {f"{module}${block}.{unit}": unit for unit, module in units}
    for name in modules:
        if name not in expected and name not in (block, "design hierarchy"):
            raise Failure(f"synth_stat.txt module {name} is not a configured unit")

    rows = []
    for unit, module in units:
        name = f"{module}${block}.{unit}"
        if name not in modules:
            raise Failure(f"synth_stat.txt has no module {name}, unit {unit} was flattened")
        lines = section(timing, f"unit {unit}", "sta_synth.rpt")
        slack = None if lines == ["No registers."] else worst(lines, f"sta_synth.rpt unit {unit}")
        rows.append((unit, modules[name], slack))
    rows.append(("top level", modules[block], None))

    total = modules["design hierarchy"]
    for key in ("cells", "flops", "latches"):
        if sum(figures[key] for _, figures, _ in rows) != total[key]:
            raise Failure(f"synth_stat.txt: unit {key} do not add up to the total")
    if abs(sum(figures["area"] for _, figures, _ in rows) - total["area"]) > 0.01:
        raise Failure("synth_stat.txt: unit areas do not add up to the total")
    design_slack = worst(section(timing, "design", "sta_synth.rpt"), "sta_synth.rpt design")

    print(f"Synthesis of {block}, ASAP7 slow corner (WC), clock period {period} ps")
    print(f"Not timed before placement, as the resets are not yet buffered: {untimed}")
    print()
    print(f"{'Unit':12} {'Cells':>9} {'Flops':>8} {'Latches':>8} {'Area, um2':>11} "
          f"{'Worst slack, ps':>16}")
    for unit, figures, slack in rows:
        shown = "-" if slack is None else f"{slack:.1f}"
        print(f"{unit:12} {figures['cells']:9} {figures['flops']:8} {figures['latches']:8} "
              f"{figures['area']:11.1f} {shown:>16}")
    print(f"{'total':12} {total['cells']:9} {total['flops']:8} {total['latches']:8} "
          f"{total['area']:11.1f} {design_slack:16.1f}")
    print()
    print(f"Worst paths are in {reports / 'sta_synth_paths.rpt'}")
    return 0


# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
def port_delays(netlist, sdc, block):
    """Ports of the layout netlist that lack a separate min or max delay."""
    header = re.search(rf"^module {re.escape(block)} \(.*?\);\n(.*?)^\s*(?:wire|endmodule)",
                       netlist, re.S | re.M)
    if not header:
        raise Failure(f"6_final.v: module {block} header not found")
    ports = {}
    for line in header.group(1).splitlines():
        if not line.strip():
            continue
        port = PORT.match(line)
        if not port:
            raise Failure(f"6_final.v: port line not parsed: {line.strip()}")
        direction, high, low, name = port.groups()
        if high is None:
            ports[name] = direction
        else:
            for bit in range(min(int(high), int(low)), max(int(high), int(low)) + 1):
                ports[f"{name}[{bit}]"] = direction

    clocks = set()
    delays = {}
    values = {}
    references = set()
    excluded = []
    for line in sdc.splitlines():
        if line.startswith("create_clock"):
            clocks.update(re.findall(r"\[get_ports \{?([^}\]]+)\}?\]", line))
        elif EXCEPTION.match(line) and re.search(r"rst|reset", line):
            excluded.append(line)
        elif line.startswith(("set_input_delay", "set_output_delay")):
            delay = PORT_DELAY.match(line)
            if not delay:
                raise Failure(f"6_final.sdc: delay line not parsed: {line}")
            kind = "input" if delay.group(1) == "set_input_delay" else "output"
            flags = delay.group(3).split()
            bounds = {bound for bound in ("min", "max") if f"-{bound}" in flags}
            for bound in bounds:
                values.setdefault((kind, bound), set()).add(float(delay.group(2)))
            reference = REFERENCE.search(delay.group(3))
            references.add(reference.group(1) if reference else None)
            for name in (delay.group(4) or delay.group(5)).split():
                delays.setdefault((kind, name), set()).update(bounds)

    missing = [name for name, direction in sorted(ports.items())
               if name not in clocks and delays.get((direction, name)) != {"min", "max"}]
    return len(ports) - len(clocks), missing, excluded, reference_edge(values, references)


def reference_edge(values, references):
    """Checks that every port delay is its budget beyond one reference pin."""
    expected = {("input", "max"): PORT_MAX, ("input", "min"): PORT_MIN,
                ("output", "max"): PORT_MAX, ("output", "min"): PORT_MIN}
    for key, budget in expected.items():
        if values.get(key) != {budget}:
            raise Failure(f"6_final.sdc: {key[0]} {key[1]} delays are "
                          f"{sorted(values.get(key, ()))}, not the budget {budget}")
    if len(references) != 1 or None in references:
        raise Failure(f"6_final.sdc: port delays refer to {len(references)} edges, not one "
                      f"reference pin")
    return next(iter(references)).replace("\\", "")


def tree_rows(lines, reference):
    """Reference edge, mean, earliest and latest register clock arrival per corner."""
    if not lines or lines[0].strip() != f"reference {reference}":
        raise Failure("6_signoff.rpt: tree section does not name the reference pin of 6_final.sdc")
    rows = {}
    for line in lines[1:]:
        row = TREE_ROW.match(line.strip())
        if not row:
            raise Failure(f"6_signoff.rpt: tree line not parsed: {line.strip()}")
        corner, *figures, count, total = row.groups()
        rows[corner] = tuple(float(value) for value in figures) + (int(count), int(total))
    for corner in ("WC", "BC"):
        if corner not in rows:
            raise Failure(f"6_signoff.rpt: no tree figures at {corner}")
    return rows


def pnr_report(block, work, size):
    logs = work / "logs" / "asap7" / block / "base"
    reports = work / "reports" / "asap7" / block / "base"
    results = work / "results" / "asap7" / block / "base"
    metrics = {}
    for name in ("5_2_route.json", "6_report.json"):
        try:
            metrics[name] = json.loads(read(logs / name))
        except json.JSONDecodeError as error:
            raise Failure(f"{logs / name} is not valid JSON: {error}")
    route, finish = metrics["5_2_route.json"], metrics["6_report.json"]
    signoff = read(reports / "6_signoff.rpt")
    period = read(results / "clock_period.txt").strip()

    area = metric(finish, "6_report.json", "finish__design__instance__area")
    cells = metric(finish, "6_report.json", "finish__design__instance__count__stdcell")
    flops = metric(finish, "6_report.json",
                   "finish__design__instance__count__class:sequential_cell")
    drc = metric(route, "5_2_route.json", "detailedroute__route__drc_errors")

    slacks = {}
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            slacks[check, corner] = worst(section(signoff, f"{check} {corner}", "6_signoff.rpt"),
                                          f"6_signoff.rpt {check} {corner}")
    for check in ("setup", "hold"):
        flow = metric(finish, "6_report.json", f"finish__timing__{check}__ws")
        ours = min(slacks[check, corner] for corner in ("WC", "BC"))
        # the report prints two decimals, so the two figures differ by rounding
        if abs(flow - ours) > 0.015:
            raise Failure(f"worst {check} slack {ours} ps over WC and BC differs from the "
                          f"flow's finish__timing__{check}__ws {flow} ps")

    routing = section(signoff, "routing", "6_signoff.rpt")
    nets = re.fullmatch(r"signal nets (\d+)", routing[0]) if routing else None
    unrouted = re.fullmatch(r"unrouted nets (\d+)", routing[1]) if len(routing) > 1 else None
    if not nets or not unrouted or any(not line.startswith("unrouted ") for line in routing[2:]):
        raise Failure("6_signoff.rpt: routing section not parsed")
    constraints = [line for line in section(signoff, "constraints", "6_signoff.rpt")
                   if line.strip()]

    timed_ports, missing, excluded, reference = port_delays(read(results / "6_final.v"),
                                                            read(results / "6_final.sdc"), block)
    tree = tree_rows(section(signoff, "tree", "6_signoff.rpt"), reference)

    checks = [
        ("Area, um2", f"{area:.1f}", True),
        ("Cells, tap cells included", f"{cells}", True),
        ("Flip-flops", f"{flops}", True),
    ]
    for corner in ("WC", "BC"):
        edge, mean, earliest, latest, count, total = tree[corner]
        checks.append((f"Port edge {corner}, ps", f"{edge:.1f}", True))
        checks.append((f"Routed tree {corner}, ps", f"{mean:.1f} ({earliest:.1f} to {latest:.1f})",
                       count == total))
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            slack = slacks[check, corner]
            checks.append((f"Worst {check} slack {corner}, ps", f"{slack:.2f}", slack >= 0))
    checks += [
        ("Router DRC violations", f"{drc}", drc == 0),
        ("Unrouted nets", f"{unrouted.group(1)} of {nets.group(1)}",
         int(unrouted.group(1)) == 0),
        ("Constraint warnings", f"{len(constraints)}", not constraints),
        ("Ports without min and max delay", f"{len(missing)} of {timed_ports}", not missing),
        ("Reset exceptions in the SDC", f"{len(excluded)}", not excluded),
    ]

    print(f"Layout of {block} at the {size} layout sizes, ASAP7 WC and BC, clock period {period} ps")
    print(f"Port delays refer to the clock pin {reference}")
    print()
    for label, value, passed in checks:
        print(f"  {label:34} {value:>24}{'' if passed else '  FAIL'}")
    notes = constraints + [f"no separate min and max delay: {name}" for name in missing[:20]]
    if len(missing) > 20:
        notes.append(f"and {len(missing) - 20} more ports")
    for line in notes + excluded:
        print(f"  {line}")
    failed = [label for label, _, passed in checks if not passed]
    print()
    if failed:
        print(f"report: FAIL, sign-off broken by: {', '.join(failed)}")
        return 1
    print("report: layout meets sign-off")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("step", choices=("synth", "pnr"))
    parser.add_argument("block")
    parser.add_argument("work", type=pathlib.Path)
    parser.add_argument("--size", default="reduced", help="set of layout sizes of a pnr run")
    options = parser.parse_args()
    try:
        if options.step == "pnr":
            return pnr_report(options.block, options.work, options.size)
        return synth_report(options.block, options.work)
    except Failure as error:
        print(f"report: FAIL, {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
