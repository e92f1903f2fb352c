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


def command(harness, name):
    """The tool run of one harness; an eqy run first writes its mutant's RTL copy."""
    if harness.suffix == ".sby":
        return ["sby", "-f", "--prefix", str(WORK / name), harness.name]
    subprocess.run([sys.executable, str(ROOT / "scripts" / "mutants.py"), "apply", harness.stem,
                    str(WORK / "mutants" / harness.stem)], check=True)
    return ["eqy", "-f", "-j", "4", "-d", str(WORK / name), harness.name]


def main():
    # the equivalence proofs of retired mutants run beside the design proofs:
    # SymbiYosys harnesses, and eqy runs against a copy of the RTL that holds
    # the mutant, each named after its row
    harnesses = sorted(ROOT.glob("dv/formal/*/*.sby")) + \
        sorted(ROOT.glob("dv/mutants/equivalence/*.sby")) + \
        sorted(ROOT.glob("dv/mutants/equivalence/*.eqy"))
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
                result = subprocess.run(command(sby, name), cwd=sby.parent, stdout=out,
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
        failed += not passed
        print(f"{'pass' if passed else 'FAIL':6} {str(sby.relative_to(ROOT)):44} {verdict:14} "
              f"depth {','.join(depth) or '-':8} {time.monotonic() - start:7.1f} s  "
              f"{log.relative_to(ROOT)}", flush=True)

    print(f"formal: {'FAIL' if failed else 'pass'}, {failed} of {len(harnesses)} not proved")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
