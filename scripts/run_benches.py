#!/usr/bin/env python3
# =============================================================================
# run_benches.py : model tests, unit and top-level testbenches, coverage
# =============================================================================
import argparse
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[1]
BUILD = ROOT / "build"
TIMEOUT = 1800
TARGET = 90.0
# cover modules and the RTL files of each block
BLOCKS = {
    "tq_pfc": ("tq_pfc_cover", re.compile(r"^tq_(?!jm_|jetmet)")),
    "tq_jetmet": ("tq_jetmet_cover", re.compile(r"^tq_(jm_|jetmet)")),
}

# Benches that must exist; any other dv/unit/*/tb_*.py found is run as well
REQUIRED = [
    "dv/unit/regbuf/tb_regbuf.py",
    "dv/unit/link/tb_link.py",
    "dv/unit/puppi/tb_puppi.py",
    "dv/unit/outsort/tb_outsort.py",
    "dv/top/tb_top.py",
    "dv/top/tb_reduced.py",
    "dv/top_jm/tb_jetmet.py",
    "dv/top_jm/tb_jm_reduced.py",
    "dv/top_jm/tb_chain.py",
]
MODEL = "dv/model/test_model.py"

# The layout capacities build other logic than the full size, so those
# benches run without coverage and stay out of the full-size figures. The
# chain repeats the two blocks' own top-level benches and runs without it too.
REDUCED = "dv/top/tb_reduced.py"
NO_COVERAGE = (REDUCED, "dv/top_jm/tb_jm_reduced.py", "dv/top_jm/tb_chain.py")
TOP = ["dv/top/tb_top.py", REDUCED, "dv/top_jm/tb_jetmet.py", "dv/top_jm/tb_jm_reduced.py",
       "dv/top_jm/tb_chain.py"]


# -----------------------------------------------------------------------------
# Running
# -----------------------------------------------------------------------------
def bench_list():
    found = sorted(str(p.relative_to(ROOT)) for p in ROOT.glob("dv/unit/*/tb_*.py"))
    unit = [b for b in found if b not in REQUIRED]
    return [b for b in REQUIRED if b.startswith("dv/unit/")] + unit + TOP


def run(command, log, env):
    start = time.monotonic()
    try:
        with open(log, "w") as out:
            result = subprocess.run(command, cwd=ROOT, env=env, stdout=out,
                                    stderr=subprocess.STDOUT, timeout=TIMEOUT)
        status = "pass" if result.returncode == 0 else "FAIL"
    except subprocess.TimeoutExpired:
        status = "TIMEOUT"
    return status, time.monotonic() - start


def counts(log):
    text = pathlib.Path(log).read_text(errors="replace")
    tests = fails = skips = 0
    for match in re.finditer(r"TESTS=(\d+) PASS=(\d+) FAIL=(\d+) SKIP=(\d+)", text):
        tests += int(match.group(1))
        fails += int(match.group(3))
        skips += int(match.group(4))
    match = re.search(r"^=*\s*(\d+ \w+(?:, \d+ \w+)*) in [\d.]+s", text, re.M)
    if match:
        words = dict((k, int(v)) for v, k in re.findall(r"(\d+) (\w+)", match.group(1)))
        tests = sum(words.values())
        fails = words.get("failed", 0) + words.get("error", 0) + words.get("errors", 0)
        skips = words.get("skipped", 0)
    return tests, fails, skips


def report(status, name, log, seconds):
    tests, fails, skips = counts(log)
    print(f"{status:8} {name:36} tests {tests:4}  failed {fails:3}  skipped {skips:3}"
          f"  {seconds:7.1f} s  {log.relative_to(ROOT)}", flush=True)


# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------
def collect(bench, store):
    """Move the coverage file a bench left in its run folder into the store."""
    found = [p for p in (ROOT / "dv").rglob("coverage.dat")]
    found += [p for p in (BUILD / "cov" / "sim").rglob("coverage.dat")]
    for index, path in enumerate(found):
        shutil.move(str(path), store / f"{pathlib.Path(bench).stem}_{index}.dat")
    return len(found)


def summarize(info):
    """Line and branch counts, hit and total, of every rtl/ file in an lcov info file."""
    files = {}
    current = None
    for line in info.read_text().splitlines():
        if line.startswith("SF:"):
            path = pathlib.Path(line[3:]).resolve()
            current = None
            if path.parent == (ROOT / "rtl").resolve():
                current = files.setdefault(path.name, {"line": [0, 0], "branch": [0, 0]})
        elif current is not None and line.startswith("DA:"):
            current["line"][0] += 1
            current["line"][1] += int(line.split(",")[1]) > 0
        elif current is not None and line.startswith("BRDA:"):
            current["branch"][0] += 1
            current["branch"][1] += line.split(",")[3] not in ("-", "0")
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def cover_points(merged, module):
    """Hit counts of the named cover properties of a cover module in a coverage file."""
    points = {}
    for line in merged.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:]
                      if "\x02" in item)
        if fields.get("page") != f"v_user/{module}":
            continue
        name = fields.get("o", "")
        points[name] = points.get(name, 0) + int(match.group(2))
    return points


def cover_report(merged, module):
    points = cover_points(merged, module)
    if not points or "" in points:
        print(f"coverage: FAIL, no named cover points of {module} in {merged.relative_to(ROOT)}")
        return 1
    for name, count in sorted(points.items()):
        print(f"coverage: cover {name:28} {count:8}  {'hit' if count else 'NOT HIT'}")
    missed = sorted(name for name, count in points.items() if not count)
    if missed:
        print(f"coverage: FAIL, cover points of {module} not hit: {', '.join(missed)}")
    return 1 if missed else 0


def coverage_report(store):
    dats = sorted(str(p) for p in store.glob("*.dat"))
    if not dats:
        print("coverage: FAIL, no coverage data")
        return 1
    merged = store.parent / "merged.dat"
    info = store.parent / "merged.info"
    for stale in (merged, info):
        stale.unlink(missing_ok=True)
    subprocess.run(["verilator_coverage", "--write", str(merged), *dats], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(store.parent / "annotated"),
                    str(merged)], check=True, stdout=subprocess.DEVNULL)
    files = summarize(info)

    # every RTL file with procedural code must appear, since only that carries
    # coverage points (the top levels hold instances and wires alone)
    sources = sorted(p.name for p in (ROOT / "rtl").glob("tq_*.v")
                     if re.search(r"\balways\b", p.read_text()))
    missing = [name for name in sources if name not in files]
    if missing:
        print(f"coverage: FAIL, no coverage data for {', '.join(missing)}")
        return 1

    failed = 0
    for block, (module, pattern) in BLOCKS.items():
        totals = {"line": [0, 0], "branch": [0, 0]}
        print(f"coverage: {block}")
        print(f"coverage: {'file':24} {'lines':>15} {'branches':>15}")
        for name, counts in sorted(files.items()):
            if not pattern.match(name):
                continue
            row = []
            for kind in ("line", "branch"):
                total, hit = counts[kind]
                totals[kind][0] += total
                totals[kind][1] += hit
                row.append(f"{hit:5}/{total:5} {percent(hit, total):5.1f}%" if total
                           else f"{'-':>17}")
            print(f"coverage: {name:24} {row[0]} {row[1]}")
        for kind in ("line", "branch"):
            total, hit = totals[kind]
            if total == 0:
                print(f"coverage: FAIL, no {kind} data for {block} in {info.relative_to(ROOT)}")
                failed = 1
                continue
            figure = percent(hit, total)
            verdict = "met" if figure >= TARGET else "UNMET"
            failed |= figure < TARGET
            print(f"coverage: {block} {kind:6} {hit:6} of {total:6}  {figure:5.1f} %  "
                  f"target {TARGET:.0f} %  {verdict}")
        failed |= cover_report(merged, module)
    print(f"coverage: annotated sources in {(store.parent / 'annotated').relative_to(ROOT)}")
    return failed


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--coverage", action="store_true")
    options = parser.parse_args()

    env = dict(os.environ)
    logs = BUILD / ("cov" if options.coverage else "test") / "logs"
    store = BUILD / "cov" / "dat"
    if logs.exists():
        shutil.rmtree(logs)
    logs.mkdir(parents=True)
    if options.coverage:
        env["TQ_COVERAGE"] = "1"
        env["TQ_BUILD_DIR"] = str(BUILD / "cov" / "sim")
        shutil.rmtree(store, ignore_errors=True)
        store.mkdir(parents=True)
        for stale in (ROOT / "dv").rglob("coverage.dat"):
            stale.unlink()

    failed = 0
    passed = 0
    for path in REQUIRED + [MODEL]:
        if not (ROOT / path).is_file():
            print(f"{'MISSING':8} {path}")
            failed += 1

    if not options.coverage and (ROOT / MODEL).is_file():
        log = logs / "test_model.log"
        status, seconds = run([sys.executable, "-m", "pytest", "-q", "dv/model"], log, env)
        report(status, "dv/model", log, seconds)
        failed += status != "pass"
        passed += status == "pass"

    for bench in bench_list():
        if not (ROOT / bench).is_file():
            continue
        log = logs / (pathlib.Path(bench).stem + ".log")
        bench_env = env
        if options.coverage and bench in NO_COVERAGE:
            bench_env = dict(env)
            del bench_env["TQ_COVERAGE"]
            bench_env["TQ_BUILD_DIR"] = str(BUILD / "cov" / pathlib.Path(bench).stem)
        status, seconds = run([sys.executable, bench], log, bench_env)
        report(status, bench, log, seconds)
        failed += status != "pass"
        passed += status == "pass"
        if options.coverage and bench in NO_COVERAGE:
            continue
        if options.coverage and not collect(bench, store):
            print(f"coverage: FAIL, {bench} left no coverage data")
            failed += 1

    if options.coverage:
        print("coverage: model tests are not run, they hold no RTL")
        failed += coverage_report(store)
    print(f"{'coverage' if options.coverage else 'test'}: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
