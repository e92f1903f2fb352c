#!/usr/bin/env python3
# =============================================================================
# run_jm_gates.py : netlist simulation of tq_jetmet in Icarus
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
for _path in (HERE, ROOT / "dv" / "common", ROOT / "dv" / "top_jm"):
    sys.path.insert(0, str(_path))

import tqrun  # noqa: E402
from run_gates import cell_models, fail  # noqa: E402
from tb_jm_reduced import layout_defines  # noqa: E402

TOP = "tq_jetmet"
TESTS = ("test_reset_from_x", "test_events")
HEADER = ROOT / "rtl" / "tq_jm_defs.vh"
CELL = re.compile(r"^\s+(\w+_ASAP7_75t_\w+)\s+\S+\s*\(", re.M)


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
def header_value(name):
    match = re.search(rf"^`define\s+{name}\s+(\d+)\s*$", HEADER.read_text(), re.M)
    if match is None:
        fail(f"no `define {name} in {HEADER}")
    return int(match.group(1))


def module_ports(text, name, netlist):
    """Port widths of the kept block whose module name starts with name."""
    match = re.search(rf"^module \\?{name}\S*\s*\((.*?)^endmodule", text, re.M | re.S)
    if match is None:
        fail(f"no {name} block in {netlist}")
    widths = {}
    for _, high, port in re.findall(r"^\s*(input|output)\s+(?:\[(\d+):0\]\s+)?(\w+);",
                                    match.group(1), re.M):
        widths[port] = int(high) + 1 if high else 1
    return widths


def check_netlist(netlist, nrank, njet):
    """The netlist must exist, be newer than the RTL and hold the layout capacities."""
    if not netlist.is_file():
        fail(f"no netlist at {netlist}")
    sources = [pathlib.Path(p) for p in tqrun.read_filelist(ROOT / "rtl" / f"{TOP}.f")]
    for source in list(sources):
        for name in re.findall(r'^\s*`include\s+"([^"]+)"', source.read_text(), re.M):
            header = ROOT / "rtl" / name
            if header not in sources:
                sources.append(header)
    newer = [p.name for p in sources if p.stat().st_mtime > netlist.stat().st_mtime]
    if newer:
        fail(f"{netlist} is older than {', '.join(sorted(newer))}")

    # the cone block's bank and jet ports give the capacities it was built with
    text = netlist.read_text()
    ports = module_ports(text, "tq_jm_cone", netlist)
    try:
        built = {"nrank": ports["fill_bank"] // (header_value("TQJ_NREG")
                                                 * header_value("TQJ_CAND_W")),
                 "njet": ports["cone_jets"] // header_value("TQJ_JET_W")}
    except KeyError as error:
        fail(f"tq_jm_cone block of {netlist} has no port {error}")
    want = {"nrank": nrank, "njet": njet}
    if built != want:
        fail(f"{netlist} is built with {built}, layout capacities {want}")
    return len(CELL.findall(text))


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", type=pathlib.Path)
    parser.add_argument("--build", type=pathlib.Path,
                        default=ROOT / "build" / "gates_jm" / "sim")
    parser.add_argument("--flow-home", default=os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
    options = parser.parse_args()

    try:
        defines = layout_defines()
    except ValueError as error:
        fail(str(error))
    nrank, njet = int(defines["TQJ_NRANK"]), int(defines["TQJ_NJET"])
    cells = check_netlist(options.netlist, nrank, njet)
    sources = [str(options.netlist.resolve())] + cell_models(options.flow_home)
    build = options.build.resolve()
    build.mkdir(parents=True, exist_ok=True)
    figures = build / "figures.json"
    figures.unlink(missing_ok=True)

    start = time.monotonic()
    runner = get_runner("icarus")
    runner.build(sources=sources, hdl_toplevel=TOP, build_dir=build,
                 timescale=("1ns", "1ps"), always=True)
    built = time.monotonic() - start

    # each test in its own simulator run, so both start from X
    env = {"PYTHONPATH": os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")]),
           "TQJ_NRANK": str(nrank), "TQJ_NJET": str(njet)}
    failed = []
    for test in TESTS:
        results = build / f"{test}.xml"
        results.unlink(missing_ok=True)
        try:
            runner.test(test_module="tb_jm_gates", hdl_toplevel=TOP, test_dir=build,
                        build_dir=build, testcase=test, results_xml=str(results),
                        extra_env=env)
        except (RuntimeError, SystemExit) as error:
            print(f"gates: {test} stopped: {error}", flush=True)
        cases = list(ET.parse(results).iter("testcase")) if results.is_file() else []
        if len(cases) != 1 or any(c.find("failure") is not None or c.find("error") is not None
                                  for c in cases):
            failed.append(test)

    if not figures.is_file():
        fail(f"the tests left no figures in {figures}")
    data = json.loads(figures.read_text())
    print(f"gates: netlist {options.netlist}, {cells} cells, {nrank} ranks, {njet} jets")
    print(f"gates: build {built:.0f} s, total {time.monotonic() - start:.0f} s")
    for test, values in data.items():
        print(f"gates: {test:14} " + ", ".join(f"{k} {v}" for k, v in values.items()))
    missing = [t for t in TESTS if t.removeprefix("test_") not in data]
    if failed or missing:
        fail(f"failed {', '.join(dict.fromkeys(failed + missing))}")
    print("gates: pass")


if __name__ == "__main__":
    main()
