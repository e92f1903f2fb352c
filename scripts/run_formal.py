#!/usr/bin/env python3
# =============================================================================
# run_formal.py : run every SymbiYosys harness, pass only on PASS
# =============================================================================
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[1]
WORK = ROOT / "build" / "formal"
TIMEOUT = 3600


def main():
    # the equivalence proofs of retired mutants run beside the design proofs
    harnesses = sorted(ROOT.glob("dv/formal/*/*.sby")) + \
        sorted(ROOT.glob("dv/mutants/equivalence/*.sby"))
    if not harnesses:
        print("formal: FAIL, no harness found under dv/formal")
        return 1
    WORK.mkdir(parents=True, exist_ok=True)

    failed = 0
    for sby in harnesses:
        name = f"{sby.parent.name}_{sby.stem}"
        log = WORK / f"{name}.log"
        depth = re.findall(r"^\s*depth\s+(\d+)", sby.read_text(), re.M)
        start = time.monotonic()
        try:
            with open(log, "w") as out:
                result = subprocess.run(["sby", "-f", "--prefix", str(WORK / name), sby.name],
                                        cwd=sby.parent, stdout=out, stderr=subprocess.STDOUT,
                                        timeout=TIMEOUT)
            verdicts = re.findall(r"DONE \((\w+), rc=\d+\)", log.read_text(errors="replace"))
            passed = result.returncode == 0 and verdicts and set(verdicts) == {"PASS"}
            verdict = ",".join(verdicts) or f"no verdict, rc {result.returncode}"
        except subprocess.TimeoutExpired:
            passed = False
            verdict = "TIMEOUT"
        failed += not passed
        print(f"{'pass' if passed else 'FAIL':6} {str(sby.relative_to(ROOT)):44} {verdict:14} "
              f"depth {','.join(depth) or '-':8} {time.monotonic() - start:7.1f} s  "
              f"{log.relative_to(ROOT)}", flush=True)

    print(f"formal: {'FAIL' if failed else 'pass'}, {failed} of {len(harnesses)} not proved")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
