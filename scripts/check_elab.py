#!/usr/bin/env python3
# =============================================================================
# check_elab.py : verdict on the Yosys elaboration log
# =============================================================================
import pathlib
import re
import sys

SECTIONS = ("latches", "latch-detail", "check", "memories", "roms")


def sections(text):
    found = {}
    for name in SECTIONS:
        match = re.search(rf"ELAB-SECTION {name}\n(.*?)ELAB-SECTION-END {name}\n", text, re.S)
        if match:
            found[name] = [line for line in match.group(1).splitlines() if line.strip()]
    return found


def main():
    log = pathlib.Path(sys.argv[1])
    if not log.is_file():
        print(f"elab: FAIL, no log {log}")
        return 1
    text = log.read_text(errors="replace")
    for line in text.splitlines():
        if line.startswith("ERROR"):
            print(f"elab: {line}")
    found = sections(text)
    failed = False

    for name in SECTIONS:
        if name not in found:
            print(f"elab: FAIL, section '{name}' missing from {log}")
            failed = True

    # proc names the process of each latch it infers
    latches = found.get("latches", [])
    for line in re.findall(r"^Latch inferred for signal .*$", text, re.M):
        print(f"elab: {line}")
    for line in latches:
        print(f"elab: latch {line}")
    for line in found.get("latch-detail", []):
        print(f"elab: {line}")

    problems = [line for line in found.get("check", []) if line.startswith("Warning")]
    summary = [line for line in found.get("check", []) if "Found and reported" in line]
    if problems:
        for line in found["check"]:
            print(f"elab: {line}")
    if "check" in found and not summary:
        print("elab: FAIL, check printed no summary line")
        failed = True

    memories = found.get("memories", [])
    for line in memories:
        print(f"elab: inferred memory {line}")

    for line in found.get("roms", []):
        print(f"elab: read-only case tables, {line.strip()}")

    failed = failed or bool(latches) or bool(problems) or bool(memories)
    if summary and any(not re.search(r"Found and reported 0 problems", s) for s in summary):
        failed = True
    print(f"elab: {'FAIL' if failed else 'pass'}, {len(latches)} latches, "
          f"{len(problems)} check warnings, {len(memories)} memories")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
