#!/usr/bin/env python3
# =============================================================================
# run_pv_gates.py : netlist simulation of tq_pvfind in Icarus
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
for _path in (HERE, ROOT / "dv" / "common"):
    sys.path.insert(0, str(_path))

import tqrun  # noqa: E402
from run_gates import cell_models, fail  # noqa: E402
from run_jm_gates import module_ports  # noqa: E402

TOP = "tq_pvfind"
TESTS = ("test_reset_from_x", "test_events")
HEADER = ROOT / "rtl" / "tq_pv_defs.vh"
CONFIG = ROOT / "syn" / "tq_pvfind" / "config.mk"
CELL = re.compile(r"^\s+(\w+_ASAP7_75t_\w+)\s+\S+\s*\(", re.M)


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
def header_value(name):
    match = re.search(rf"^`define\s+{name}\s+(\d+)\s*$", HEADER.read_text(), re.M)
    if match is None:
        fail(f"no `define {name} in {HEADER}")
    return int(match.group(1))


def layout_bin_shift(path=CONFIG):
    """TQV_BIN_SHIFT of the reduced build that make pnr lays out."""
    text = pathlib.Path(path).read_text().replace("\\\n", " ")
    block = re.search(r"^ifeq \(\$\(TQ_SIZE\),reduced\)\n(.*?)^endif", text, re.M | re.S)
    found = re.findall(r"-DTQV_BIN_SHIFT=(\d+)", block.group(1) if block else "")
    if len(found) != 1:
        fail(f"no single reduced TQV_BIN_SHIFT in {path}")
    return int(found[0])


def check_netlist(netlist, nbin):
    """The netlist must exist, be newer than the RTL and hold nbin bins."""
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

    # the search copy leaving the histogram block holds one count per bin
    text = netlist.read_text()
    width = header_value("TQV_HIST_W")
    built = {}
    for block, port in (("tq_pv_hist", "search"), ("tq_pv_peak", "search")):
        ports = module_ports(text, block, netlist)
        if port not in ports:
            fail(f"{block} block of {netlist} has no port {port}")
        if ports[port] % width:
            fail(f"{block} port {port} of {netlist} is {ports[port]} bits, not whole bins")
        built[block] = ports[port] // width
    if set(built.values()) != {nbin}:
        fail(f"{netlist} is built with {built} bins, the layout size has {nbin}")
    return len(CELL.findall(text))


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", type=pathlib.Path)
    parser.add_argument("--build", type=pathlib.Path,
                        default=ROOT / "build" / "gates_pv" / "sim")
    parser.add_argument("--flow-home", default=os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
    options = parser.parse_args()

    shift = layout_bin_shift()
    nbin = (1 << header_value("TQV_Z0_RANGE_W")) >> shift
    cells = check_netlist(options.netlist, nbin)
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
           "TQV_BIN_SHIFT": str(shift)}
    failed = []
    for test in TESTS:
        results = build / f"{test}.xml"
        results.unlink(missing_ok=True)
        try:
            runner.test(test_module="tb_pv_gates", hdl_toplevel=TOP, test_dir=build,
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
    print(f"gates: netlist {options.netlist}, {cells} cells, {nbin} bins")
    print(f"gates: build {built:.0f} s, total {time.monotonic() - start:.0f} s")
    for test, values in data.items():
        print(f"gates: {test:14} " + ", ".join(f"{k} {v}" for k, v in values.items()))
    missing = [t for t in TESTS if t.removeprefix("test_") not in data]
    if failed or missing:
        fail(f"failed {', '.join(dict.fromkeys(failed + missing))}")
    print("gates: pass")


if __name__ == "__main__":
    main()
