# =============================================================================
# tqrun.py : build and run one cocotb bench on Verilator
# =============================================================================
import os
import pathlib
import shlex
import shutil
import sys
import xml.etree.ElementTree as ET

from cocotb_tools.runner import Verilator

ROOT = pathlib.Path(__file__).resolve().parents[2]
RTL = pathlib.Path(os.environ.get("TQ_RTL_DIR", ROOT / "rtl")).resolve()
BUILD = pathlib.Path(os.environ.get("TQ_BUILD_DIR", ROOT / "build" / "sim")).resolve()
SIM_ARGS = [
    "--assert",
    "-Wno-fatal",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-O2",
]
# The simulations are single-threaded, numpy's BLAS pool included
SIM_ENV = {"OPENBLAS_NUM_THREADS": "1", "OMP_NUM_THREADS": "1"}


def jobserver():
    """True when MAKEFLAGS names a fifo job server that can be reached."""
    for flag in shlex.split(os.environ.get("MAKEFLAGS", "")):
        if flag.startswith("--jobserver-auth=fifo:"):
            return os.path.exists(flag.split(":", 1)[1])
    return False


def objcache():
    """Put the C++ build on ccache when it is installed and OBJCACHE is not set.

    Every build compiles the same Verilator and cocotb runtime files, and a
    mutant build repeats most of its bench's model, so these come from the
    cache. The cache is kept in build/ and starts empty in a clean tree.
    """
    if "OBJCACHE" in os.environ or not shutil.which("ccache"):
        return
    os.environ["OBJCACHE"] = "ccache"
    os.environ["CCACHE_DIR"] = str(ROOT / "build" / "ccache")


class Runner(Verilator):
    """cocotb's Verilator runner with the C++ build on make's job server.

    cocotb runs the C++ build as make -j 4, which takes four jobs beside
    make's slots. Without -j the build joins the job server named in
    MAKEFLAGS and holds no more than the slots it is given.
    """

    def _build_command(self):
        commands = super()._build_command()
        for command in commands:
            if command[0] == "make" and jobserver() and "-j" in command:
                index = command.index("-j")
                del command[index:index + 2]
        return commands


def build_args(coverage=False):
    """Verilator arguments of every build, with coverage and TQ_CXX_OPT."""
    args = list(SIM_ARGS)
    if coverage or os.environ.get("TQ_COVERAGE") == "1":
        args += ["--coverage-line", "--coverage-user"]

    # Added C++ flags land after verilated.mk's OPT_FAST, so an -O level here
    # replaces its -Os.
    if os.environ.get("TQ_CXX_OPT"):
        args += ["-CFLAGS", os.environ["TQ_CXX_OPT"]]
    return args


def read_filelist(path):
    """Source files of a .f list and its -F includes, relative to each list's folder."""
    path = pathlib.Path(path)
    files = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith("+incdir"):
            continue
        if line.startswith("-F "):
            files += read_filelist(path.parent / line[3:].strip())
            continue
        files.append(str((path.parent / line).resolve()))
    return list(dict.fromkeys(files))


def failures(results_xml):
    tree = ET.parse(results_xml)
    count = 0
    total = 0
    for case in tree.iter("testcase"):
        total += 1
        if case.find("failure") is not None or case.find("error") is not None:
            count += 1
    if total == 0:
        return 1
    return count


def run_bench(name, toplevel, sources, test_module, test_dir, seed=1,
              parameters=None, extra_args=(), testcase=None, coverage=False):
    """Build toplevel into BUILD/<name> and run test_module; exit nonzero on failure."""
    build_dir = BUILD / name
    args = build_args(coverage) + list(extra_args)
    objcache()
    runner = Runner()
    runner.build(
        sources=[str(s) for s in sources],
        includes=[str(RTL)],
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        build_args=args,
        parameters=parameters or {},
        always=False,
        timescale=("1ns", "1ps"),
    )
    # The precompiled headers are nine tenths of a build folder, about 340 MB
    # for a large model, and serve only its compile. Without them a run of
    # every bench and mutant holds a few GB of disk at once instead of 13.
    for header in build_dir.glob("*.gch"):
        header.unlink()
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        test_dir=str(build_dir),
        build_dir=build_dir,
        seed=seed,
        testcase=testcase,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env={"PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(ROOT / "dv" / "model"), str(test_dir),
                                                   os.environ.get("PYTHONPATH", "")]),
                   **SIM_ENV},
    )
    failed = failures(results)
    if failed:
        print(f"{name}: {failed} failing test(s)", file=sys.stderr)
        sys.exit(1)
    print(f"{name}: pass")
