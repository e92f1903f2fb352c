#!/usr/bin/env python3
# =============================================================================
# run_formal.py : run every SymbiYosys harness, pass only on PASS
# =============================================================================
import argparse
import json
import os
import pathlib
import re
import subprocess
import sys
import threading
import time

from run_benches import Slots, dispatch, history, job_count, longest_first

ROOT = pathlib.Path(__file__).resolve().parents[1]
WORK = ROOT / "build" / "formal"
TIMEOUT = 3600

# proof folders under dv/formal that must hold at least one harness
REQUIRED = [
    "latency",
    "outsort",
    "jm_latency",
    "jm_cone",
    "jm_outsort",
    "pv_latency",
    "pv_hist",
]


def command(harness, name):
    """The tool run of one harness; an eqy run first writes its mutant's RTL copy.

    eqy is given no -j, so the make it runs takes its slots from the job server.
    """
    if harness.suffix == ".sby":
        return ["sby", "-f", "--prefix", str(WORK / name), harness.name]
    subprocess.run([sys.executable, str(ROOT / "scripts" / "mutants.py"), "apply", harness.stem,
                    str(WORK / "mutants" / harness.stem)], check=True)
    return ["eqy", "-f", "-d", str(WORK / name), harness.name]


def prove(harness):
    name = f"{harness.parent.name}_{harness.stem}"
    log = WORK / f"{name}.log"
    depth = re.findall(r"^\s*(?:\w+:\s*)?depth\s+(\d+)", harness.read_text(), re.M)
    start = time.monotonic()
    try:
        with open(log, "w") as out:
            result = subprocess.run(command(harness, name), cwd=harness.parent, stdout=out,
                                    stderr=subprocess.STDOUT, timeout=TIMEOUT)
        verdicts = re.findall(r"DONE \((\w+), rc=\d+\)", log.read_text(errors="replace"))
        passed = result.returncode == 0 and verdicts and set(verdicts) == {"PASS"}
        verdict = ",".join(verdicts) or f"no verdict, rc {result.returncode}"
    except subprocess.CalledProcessError:
        passed = False
        verdict = "no mutant copy"
    except subprocess.TimeoutExpired:
        passed = False
        verdict = "TIMEOUT"
    return bool(passed), verdict, ",".join(depth) or "-", log, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=job_count(os.environ.get("TQ_JOBS")),
                        help="slots in use at once, the cores or make's -j unless given")
    parser.add_argument("--only", nargs="+", default=[], metavar="HARNESS",
                        help="run only these harnesses, by file name, for trials")
    options = parser.parse_args()

    # The equivalence proofs of retired mutants run beside the design proofs:
    # SymbiYosys harnesses, and eqy runs against a copy of the RTL that holds
    # the mutant, each named after its row. Without the times of an earlier
    # run they start first, because they are the longest.
    harnesses = sorted(ROOT.glob("dv/mutants/equivalence/*.eqy")) + \
        sorted(ROOT.glob("dv/mutants/equivalence/*.sby")) + \
        sorted(ROOT.glob("dv/formal/*/*.sby"))
    missing = 0
    if options.only:
        harnesses = [path for path in harnesses if path.name in options.only]
        print(f"formal: {len(harnesses)} harnesses chosen, the others and the required list "
              f"are not checked", flush=True)
    else:
        for folder in REQUIRED:
            if not any((ROOT / "dv" / "formal" / folder).glob("*.sby")):
                print(f"{'MISSING':6} dv/formal/{folder}", flush=True)
                missing += 1
    if not harnesses:
        print("formal: FAIL, no harness found under dv/formal")
        return 1
    WORK.mkdir(parents=True, exist_ok=True)

    times = WORK / "times.json"
    seconds = history(times)
    names = {str(path.relative_to(ROOT)): path for path in harnesses}
    order = longest_first(list(names), seconds)
    lock = threading.Lock()

    def work(name):
        passed, verdict, depth, log, elapsed = prove(names[name])
        with lock:
            print(f"{'pass' if passed else 'FAIL':6} {name:44} {verdict:14} depth {depth:8} "
                  f"{elapsed:7.1f} s  {log.relative_to(ROOT)}", flush=True)
            if passed:
                seconds[name] = round(elapsed, 1)
        return passed

    start = time.monotonic()
    slots = Slots(options.jobs)
    results = dispatch([(name, False) for name in order], work, slots)
    times.write_text(json.dumps(seconds, indent=1, sort_keys=True) + "\n")

    failed = missing + results.count(False)
    print(f"formal: {'FAIL' if failed else 'pass'}, {failed} of {missing + len(harnesses)} "
          f"not proved, {time.monotonic() - start:.1f} s on {slots.cap} slots")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
