#!/usr/bin/env python3
# =============================================================================
# run_gates.py : netlist simulation of tq_pfc in Icarus
# =============================================================================
import argparse
import json
import os
import pathlib
import re
import sys
import time
import xml.etree.ElementTree as ET

from cocotb_tools.runner import get_runner

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(ROOT / "dv" / "common"))
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "top"))

import tqrun  # noqa: E402
from topenv import layout_sizes  # noqa: E402

TESTS = ("test_reset_from_x", "test_events")
CH_W = 50
NE_W = 47
CELLS = "platforms/asap7/verilog/stdcell"


def fail(text):
    print(f"gates: FAIL, {text}", flush=True)
    sys.exit(1)


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
def cell_models(flow_home):
    folder = pathlib.Path(flow_home) / CELLS
    models = sorted(folder.glob("*RVT*.v"))
    empty = folder / "empty.v"
    if not models or not empty.is_file():
        fail(f"no *RVT*.v or empty.v cell models in {folder}")
    return [str(p) for p in models] + [str(empty)]


def check_netlist(netlist):
    """The netlist must exist, be newer than the RTL and hold the layout capacities."""
    if not netlist.is_file():
        fail(f"no netlist at {netlist}")
    sources = [pathlib.Path(p) for p in tqrun.read_filelist(ROOT / "rtl" / "tq_pfc.f")]
    for source in list(sources):
        for name in re.findall(r'^\s*`include\s+"([^"]+)"', source.read_text(), re.M):
            header = ROOT / "rtl" / name
            if header not in sources:
                sources.append(header)
    newer = [p.name for p in sources if p.stat().st_mtime > netlist.stat().st_mtime]
    if newer:
        fail(f"{netlist} is older than {', '.join(sorted(newer))}")

    # the port widths of the kept tq_link block give the capacities it was built with
    text = netlist.read_text()
    match = re.search(r"^module \\?tq_link\S*\s*\((.*?)^endmodule", text, re.M | re.S)
    if match is None:
        fail(f"no tq_link block in {netlist}")
    widths = {}
    for _, high, name in re.findall(r"^\s*(input|output)\s+(?:\[(\d+):0\]\s+)?(\w+);",
                                    match.group(1), re.M):
        widths[name] = int(high) + 1 if high else 1
    try:
        built = {"ntrk": widths["rb_trk_valid"], "nhad": widths["rb_had_valid"],
                 "nem": widths["rb_em_valid"], "nmu": widths["rb_mu_valid"],
                 "nch": widths["lk_ch"] // CH_W, "nne": widths["lk_ne"] // NE_W}
    except KeyError as error:
        fail(f"tq_link block of {netlist} has no port {error}")
    want = {name: getattr(layout_sizes("reduced"), name) for name in built}
    if built != want:
        fail(f"{netlist} is built with {built}, layout capacities {want}")


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", type=pathlib.Path)
    parser.add_argument("--build", type=pathlib.Path, default=ROOT / "build" / "gates" / "sim")
    parser.add_argument("--flow-home", default=os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
    options = parser.parse_args()

    check_netlist(options.netlist)
    sources = [str(options.netlist.resolve())] + cell_models(options.flow_home)
    build = options.build.resolve()
    build.mkdir(parents=True, exist_ok=True)
    figures = build / "figures.json"
    figures.unlink(missing_ok=True)

    start = time.monotonic()
    runner = get_runner("icarus")
    runner.build(sources=sources, hdl_toplevel="tq_pfc", build_dir=build,
                 timescale=("1ns", "1ps"), always=True)
    built = time.monotonic() - start

    # each test in its own simulator run, so both start from X
    failed = []
    for test in TESTS:
        results = build / f"{test}.xml"
        results.unlink(missing_ok=True)
        try:
            runner.test(test_module="tb_gates", hdl_toplevel="tq_pfc", test_dir=build,
                        build_dir=build, testcase=test, results_xml=str(results),
                        extra_env={"PYTHONPATH": os.pathsep.join(
                            [str(HERE), os.environ.get("PYTHONPATH", "")])})
        except (RuntimeError, SystemExit) as error:
            print(f"gates: {test} stopped: {error}", flush=True)
        cases = list(ET.parse(results).iter("testcase")) if results.is_file() else []
        if len(cases) != 1 or any(c.find("failure") is not None or c.find("error") is not None
                                  for c in cases):
            failed.append(test)

    if not figures.is_file():
        fail(f"the tests left no figures in {figures}")
    data = json.loads(figures.read_text())
    print(f"gates: netlist {options.netlist}")
    print(f"gates: build {built:.0f} s, total {time.monotonic() - start:.0f} s")
    for test, values in data.items():
        print(f"gates: {test:14} " + ", ".join(f"{k} {v}" for k, v in values.items()))
    missing = [t for t in TESTS if t.removeprefix("test_") not in data]
    if failed or missing:
        fail(f"failed {', '.join(failed + missing)}")
    print("gates: pass")


if __name__ == "__main__":
    main()
