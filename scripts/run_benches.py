#!/usr/bin/env python3
# =============================================================================
# run_benches.py : model tests, unit and top-level testbenches, coverage
# =============================================================================
import argparse
import atexit
import concurrent.futures
import contextlib
import fcntl
import hashlib
import importlib.metadata
import json
import os
import pathlib
import re
import resource
import shlex
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[1]
BUILD = ROOT / "build"
COVER = BUILD / "cov"
# Wall-clock guard against a hung simulator. The benches share the cores
# with the other targets, so a long bench can take twice its CPU time, and
# every bench has its own cycle watchdog for a hung design.
TIMEOUT = 3600
TARGET = 90.0

# Large builds at once, across every target. The C++ build of tq_pfc with
# coverage runs two compilers of up to 1.2 GB each.
LARGE_BUILDS = 4

# cover modules and the RTL files of each block
BLOCKS = {
    "tq_pfc":    ("tq_pfc_cover",    re.compile(r"^tq_(?!jm_|jetmet|pv_|pvfind)")),
    "tq_jetmet": ("tq_jetmet_cover", re.compile(r"^tq_(jm_|jetmet)")),
    "tq_pvfind": ("tq_pvfind_cover", re.compile(r"^tq_(pv_|pvfind)")),
}

# Benches that must exist, longest first. Other unit benches
# (dv/unit/*/tb_*.py) and model tests (dv/model/test_*.py) that are found run
# as well, the benches with coverage.
#
# A coverage bench is built with coverage in make test, and make coverage
# reports from its data. The layout sizes build other logic than the full
# size, and the chained bench repeats the blocks' own top-level benches, so
# these are built without. A large bench builds tq_pfc or tq_jetmet whole.
BENCHES = [
    # bench                                    coverage  large
    ("dv/top_pv/tb_chain.py",                  False,    True),
    ("dv/top/tb_top.py",                       True,     True),
    ("dv/top/tb_reduced.py",                   False,    True),
    ("dv/top_pv/tb_pv_config.py",              True,     False),
    ("dv/unit/pv_peak/tb_pv_peak.py",          True,     False),
    ("dv/top_pv/tb_pvfind.py",                 True,     False),
    ("dv/top_jm/tb_jetmet.py",                 True,     True),
    ("dv/unit/pv_ingress/tb_pv_ingress.py",    True,     False),
    ("dv/unit/link/tb_link.py",                True,     False),
    ("dv/unit/outsort/tb_outsort.py",          True,     False),
    ("dv/unit/regbuf/tb_regbuf.py",            True,     False),
    ("dv/top_jm/tb_jm_reduced.py",             False,    True),
    ("dv/top_pv/tb_pv_reduced.py",             False,    False),
    ("dv/unit/puppi/tb_puppi.py",              True,     False),
    ("dv/unit/pv_ctrl/tb_pv_ctrl.py",          True,     False),
    ("dv/model/test_model.py",                 False,    False),
    ("dv/model/test_jetmet_model.py",          False,    False),
    ("dv/model/test_pvfind_model.py",          False,    False),
]


# -----------------------------------------------------------------------------
# Job slots
# -----------------------------------------------------------------------------
def jobserver():
    """Slot count and fifo of make's job server, when the environment names one."""
    count, fifo = None, None
    for flag in shlex.split(os.environ.get("MAKEFLAGS", "")):
        if re.fullmatch(r"-j\d+", flag):
            count = int(flag[2:])
        elif flag.startswith("--jobserver-auth=fifo:"):
            fifo = flag.split(":", 1)[1]
    if fifo and os.path.exists(fifo):
        return count or os.cpu_count() or 1, fifo
    return None, None


class Slots:
    """Job slots, shared through make's job server with the other targets.

    Outside make a job server of our own is made, so that sby and the make
    that eqy runs take their extra slots from the same pool.
    """

    def __init__(self, jobs=None):
        self.count, fifo = jobserver()
        own = fifo is None
        if own:
            self.count = jobs or os.cpu_count() or 1
            fifo = self.serve()
        self.fd = os.open(fifo, os.O_RDWR | os.O_NONBLOCK)
        if own:
            os.write(self.fd, b"+" * (self.count - 1))
        self.cap = min(jobs, self.count) if jobs else self.count
        self.spare = True
        self.used = 0
        self.lock = threading.Lock()
        self.freed = threading.Event()

    def serve(self):
        folder = tempfile.mkdtemp(prefix="tq-jobs-")
        fifo = os.path.join(folder, "fifo")
        os.mkfifo(fifo)
        atexit.register(shutil.rmtree, folder, ignore_errors=True)
        flags = [flag for flag in shlex.split(os.environ.get("MAKEFLAGS", ""))
                 if not flag.startswith(("-j", "--jobserver"))]
        os.environ["MAKEFLAGS"] = " ".join([f"-j{self.count}", f"--jobserver-auth=fifo:{fifo}"]
                                           + flags)
        return fifo

    def take(self):
        """Wait for a free slot and hold it; the slot make gave this process is b''."""
        while True:
            with self.lock:
                if self.used < self.cap:
                    token = None
                    if self.spare:
                        self.spare = False
                        token = b""
                    else:
                        try:
                            token = os.read(self.fd, 1) or None
                        except BlockingIOError:
                            pass
                    if token is not None:
                        self.used += 1
                        return token
                self.freed.clear()
            self.freed.wait(0.5)

    def give(self, token):
        with self.lock:
            self.used -= 1
            if token:
                os.write(self.fd, token)
            else:
                self.spare = True
        self.freed.set()


def large_build():
    """One of the LARGE_BUILDS locks, shared by every target, or None when all are held."""
    folder = BUILD / "locks"
    folder.mkdir(parents=True, exist_ok=True)
    for index in range(LARGE_BUILDS):
        handle = os.open(folder / f"large{index}", os.O_RDWR | os.O_CREAT)
        try:
            fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
            return handle
        except BlockingIOError:
            os.close(handle)
    return None


def dispatch(jobs, work, slots):
    """Call work(job) for every (job, large) in order, each once it holds a slot.

    A large job waits for one of the large-build locks as well. While they
    are all held, the next job that is not large goes ahead of it.
    """
    def hold(job, token, handle):
        try:
            return work(job)
        finally:
            if handle is not None:
                os.close(handle)
            slots.give(token)

    pending = list(jobs)
    futures = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(jobs))) as pool:
        while pending:
            token = slots.take()
            chosen, handle, tried = None, None, False
            for index, (job, large) in enumerate(pending):
                if large and not tried:
                    handle, tried = large_build(), True
                if not large or handle is not None:
                    chosen = index
                    break
            if chosen is None:
                slots.give(token)
                time.sleep(1)
                continue
            job, _ = pending.pop(chosen)
            futures[job] = pool.submit(hold, job, token, handle)
        return [futures[job].result() for job, _ in jobs]


def history(path):
    """Seconds of each job in the last run, for putting the longest first."""
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError):
        return {}


def longest_first(names, seconds):
    """Known times longest first, new jobs ahead of them in their given order."""
    known = [name for name in names if name in seconds]
    return ([name for name in names if name not in seconds]
            + sorted(known, key=lambda name: -seconds[name]))


def job_count(text):
    return int(text) if text else None


# -----------------------------------------------------------------------------
# Running
# -----------------------------------------------------------------------------
def bench_list():
    table = {bench: (coverage, large) for bench, coverage, large in BENCHES}
    found = sorted(str(p.relative_to(ROOT)) for p in ROOT.glob("dv/unit/*/tb_*.py"))
    found += sorted(str(p.relative_to(ROOT)) for p in ROOT.glob("dv/model/test_*.py"))
    extra = {bench: (not is_model(bench), False) for bench in found if bench not in table}
    return {**table, **extra}


def is_model(bench):
    return pathlib.Path(bench).name.startswith("test_")


# Process groups of the benches under way, killed if this script stops
GROUPS = set()
GROUPS_LOCK = threading.Lock()


def run(command, log, env):
    """Run one bench in a process group of its own; status, wall and CPU seconds.

    The CPU time is that of the bench and every process it waited for, the
    C++ build and the simulation included.
    """
    start = time.monotonic()
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=ROOT, env=env, stdin=subprocess.DEVNULL,
                                   stdout=out, stderr=subprocess.STDOUT, process_group=0)
    with GROUPS_LOCK:
        GROUPS.add(process.pid)
    expired = threading.Event()

    def expire():
        expired.set()
        kill_group(process.pid)

    timer = threading.Timer(TIMEOUT, expire)
    timer.start()
    try:
        _, code, usage = os.wait4(process.pid, 0)
    finally:
        timer.cancel()
        with GROUPS_LOCK:
            GROUPS.discard(process.pid)
    process.returncode = os.waitstatus_to_exitcode(code)
    status = "TIMEOUT" if expired.is_set() else "pass" if process.returncode == 0 else "FAIL"
    return status, time.monotonic() - start, usage.ru_utime + usage.ru_stime


def kill_group(pid):
    try:
        os.killpg(pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def kill_groups():
    with GROUPS_LOCK:
        for pid in GROUPS:
            kill_group(pid)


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


def report(status, name, log, wall, cpu, note=""):
    tests, fails, skips = counts(log)
    print(f"{status:8} {name:36} tests {tests:4}  failed {fails:3}  skipped {skips:3}"
          f"  {wall:7.1f} s  cpu {cpu:7.1f} s  {log.relative_to(ROOT)}{note}", flush=True)


def cpu_seconds():
    """User and system time of this script and every process it waited for."""
    total = 0.0
    for who in (resource.RUSAGE_SELF, resource.RUSAGE_CHILDREN):
        usage = resource.getrusage(who)
        total += usage.ru_utime + usage.ru_stime
    return total


# -----------------------------------------------------------------------------
# Coverage records
# -----------------------------------------------------------------------------
# A coverage bench runs in make test and leaves its coverage files in
# STORE/<stem> and a record in RUNS/<stem>.json: the digest of the sources
# and tools it ran on, its result and the hash of every coverage file. make
# coverage takes a bench from its record only while both hashes still
# match, and runs it again otherwise.
RUNS = COVER / "runs"
STORE = COVER / "dat"
# build options and bench settings that change a result
SETTINGS = re.compile(r"^(TQ|TQV|TQJ|COCOTB|VERILATOR)_")


def tools():
    verilator = subprocess.run(["verilator", "--version"], capture_output=True, text=True)
    return "\n".join([verilator.stdout.strip(), importlib.metadata.version("cocotb"),
                      sys.version])


def digest(tools_text):
    """Hash of the RTL, the benches, the tools and the settings in the environment."""
    hasher = hashlib.sha256(tools_text.encode())
    rtl = pathlib.Path(os.environ.get("TQ_RTL_DIR", ROOT / "rtl")).resolve()
    for folder in (rtl, ROOT / "dv"):
        hasher.update(f"\0{folder}\0".encode())
        for path in sorted(folder.rglob("*")):
            if path.is_file() and "__pycache__" not in path.parts:
                hasher.update(f"\0{path.relative_to(folder)}\0".encode())
                hasher.update(path.read_bytes())
    for name, value in sorted(os.environ.items()):
        if SETTINGS.match(name) and name not in ("TQ_JOBS", "TQ_BUILD_DIR", "TQ_COVERAGE"):
            hasher.update(f"\0{name}={value}".encode())
    return hasher.hexdigest()


def file_hash(path):
    hasher = hashlib.sha256()
    with open(path, "rb") as handle:
        for block in iter(lambda: handle.read(1 << 20), b""):
            hasher.update(block)
    return hasher.hexdigest()


def collect(folder, stem):
    """Move the coverage files a bench left in its own build folder to STORE/<stem>."""
    store = STORE / stem
    store.mkdir(parents=True, exist_ok=True)
    data = {}
    for index, path in enumerate(sorted(folder.rglob("coverage.dat"))):
        target = store / f"{index}.dat"
        shutil.move(str(path), target)
        data[target.name] = file_hash(target)
    return data


def forget(stem, sim):
    """Drop the record and coverage files of a bench before it runs again."""
    (RUNS / f"{stem}.json").unlink(missing_ok=True)
    shutil.rmtree(STORE / stem, ignore_errors=True)
    for stale in sim.rglob("coverage.dat"):
        stale.unlink()


@contextlib.contextmanager
def bench_lock(stem):
    handle = os.open(RUNS / f"{stem}.lock", os.O_RDWR | os.O_CREAT)
    try:
        fcntl.flock(handle, fcntl.LOCK_EX)
        yield
    finally:
        os.close(handle)


def write_record(stem, record):
    path = RUNS / f"{stem}.json"
    temporary = path.with_suffix(".tmp")
    temporary.write_text(json.dumps(record, indent=1, sort_keys=True) + "\n")
    temporary.replace(path)


def read_record(stem, current):
    """The record of a bench's last coverage run, or None if its sources or data changed."""
    try:
        record = json.loads((RUNS / f"{stem}.json").read_text())
    except (OSError, ValueError):
        return None
    if record.get("digest") != current or record.get("status") == "TIMEOUT":
        return None
    if not (RUNS / f"{stem}.log").is_file():
        return None
    for name, expected in record.get("data", {}).items():
        path = STORE / stem / name
        if not path.is_file() or file_hash(path) != expected:
            return None
    return record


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


def coverage_report(dats):
    if not dats:
        print("coverage: FAIL, no coverage data")
        return 1
    merged = COVER / "merged.dat"
    info = COVER / "merged.info"
    annotated = COVER / "annotated"
    for stale in (merged, info):
        stale.unlink(missing_ok=True)
    shutil.rmtree(annotated, ignore_errors=True)
    dats = [str(path) for path in dats]
    subprocess.run(["verilator_coverage", "--write", str(merged), *dats], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(annotated), str(merged)],
                   check=True, stdout=subprocess.DEVNULL)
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
    print(f"coverage: annotated sources in {annotated.relative_to(ROOT)}")
    return failed


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--coverage", action="store_true",
                        help="report coverage, running only the benches without current data")
    parser.add_argument("-j", "--jobs", type=int, default=job_count(os.environ.get("TQ_JOBS")),
                        help="slots in use at once, the cores or make's -j unless given")
    parser.add_argument("--only", nargs="+", default=[], metavar="BENCH",
                        help="run only these benches, by path or file name, for trials")
    options = parser.parse_args()

    mode = "coverage" if options.coverage else "test"
    folder = COVER if options.coverage else BUILD / "test"
    logs = folder / "logs"
    times = folder / "times.json"
    if logs.exists():
        shutil.rmtree(logs)
    logs.mkdir(parents=True)
    RUNS.mkdir(parents=True, exist_ok=True)
    tools_text = tools()
    current = digest(tools_text)

    benches = bench_list()
    stems = [pathlib.Path(bench).stem for bench in benches]
    if len(set(stems)) != len(stems):
        sys.exit(f"{mode}: FAIL, two benches share a file name, so their logs would collide")

    failed = 0
    passed = 0
    chosen = list(benches)
    if options.only:
        names = {bench: {bench, pathlib.Path(bench).name, pathlib.Path(bench).stem}
                 for bench in benches}
        chosen = [bench for bench in benches if names[bench] & set(options.only)]
        unknown = set(options.only) - set().union(*(names[bench] for bench in chosen))
        if unknown:
            sys.exit(f"{mode}: no bench {', '.join(sorted(unknown))}")
        print(f"{mode}: {len(chosen)} benches chosen, the others and the required list "
              f"are not checked", flush=True)
    for bench in chosen:
        if not (ROOT / bench).is_file():
            print(f"{'MISSING':8} {bench}", flush=True)
            failed += 1
    chosen = [bench for bench in chosen if (ROOT / bench).is_file()]
    if options.coverage:
        alone = [bench for bench in chosen if not benches[bench][0] and not is_model(bench)]
        if alone:
            print(f"coverage: run by make test alone: {', '.join(alone)}", flush=True)
        chosen = [bench for bench in chosen if benches[bench][0]]

    seconds = history(times)
    lock = threading.Lock()
    spent = {"cpu": 0.0}
    data = {}
    changed = []

    def finish(bench, status, log, wall, cpu, note=""):
        with lock:
            report(status, bench, log, wall, cpu, note)
            if status == "pass" and not note:
                seconds[bench] = round(wall, 1)
            if not note:
                spent["cpu"] += cpu

    def reuse(bench, record):
        """Report a coverage bench from the record of its last run."""
        stem = pathlib.Path(bench).stem
        log = logs / f"{stem}.log"
        shutil.copyfile(RUNS / f"{stem}.log", log)
        finish(bench, record["status"], log, record["wall"], record["cpu"],
               "  (earlier run)")
        data[bench] = [STORE / stem / name for name in sorted(record["data"])]
        return record["status"] == "pass", bool(record["data"])

    def work(bench):
        stem = pathlib.Path(bench).stem
        log = logs / f"{stem}.log"
        env = dict(os.environ, OPENBLAS_NUM_THREADS="1", OMP_NUM_THREADS="1")
        command = [sys.executable, bench]
        if is_model(bench):
            command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", bench]
        if not benches[bench][0]:
            status, wall, cpu = run(command, log, env)
            if status == "pass" and not counts(log)[0]:
                status = "NO TESTS"
            finish(bench, status, log, wall, cpu)
            return status == "pass", True

        # Each coverage bench builds and runs in a folder of its own, so that
        # the coverage file it leaves there is never taken by another one. A
        # lock keeps a make test and a make coverage that run at once from
        # building there together.
        sim = COVER / "sim" / stem
        with bench_lock(stem):
            if options.coverage:
                record = read_record(stem, current)
                if record:
                    return reuse(bench, record)
            forget(stem, sim)
            env.update(TQ_COVERAGE="1", TQ_BUILD_DIR=str(sim))
            status, wall, cpu = run(command, RUNS / f"{stem}.log", env)
            shutil.copyfile(RUNS / f"{stem}.log", log)
            if status == "pass" and not counts(log)[0]:
                status = "NO TESTS"
            found = collect(sim, stem)
            if digest(tools_text) == current:
                write_record(stem, {"digest": current, "status": status, "wall": round(wall, 1),
                                    "cpu": round(cpu, 1), "data": found})
            else:
                changed.append(bench)
        finish(bench, status, log, wall, cpu)
        data[bench] = [STORE / stem / name for name in sorted(found)]
        return status == "pass", bool(found)

    start = time.monotonic()
    results = []
    if options.coverage:
        records = {bench: read_record(pathlib.Path(bench).stem, current) for bench in chosen}
        results += [reuse(bench, records[bench]) for bench in chosen if records[bench]]
        chosen = [bench for bench in chosen if not records[bench]]
    slots = Slots(options.jobs)
    order = longest_first(chosen, seconds)

    # The benches run in process groups of their own, out of reach of the
    # terminal's signals, so they are stopped here.
    def stop(number, _):
        kill_groups()
        sys.exit(128 + number)

    for number in (signal.SIGINT, signal.SIGTERM):
        signal.signal(number, stop)
    results += dispatch([(bench, benches[bench][1]) for bench in order], work, slots)
    for ok, _ in results:
        passed += ok
        failed += not ok
    times.write_text(json.dumps(seconds, indent=1, sort_keys=True) + "\n")

    if options.coverage:
        print("coverage: model tests are not run, they hold no RTL")
        for bench in sorted(data):
            if not data[bench]:
                print(f"coverage: FAIL, {bench} left no coverage data")
                failed += 1
        for bench in sorted(changed):
            print(f"coverage: FAIL, the sources changed while {bench} ran")
        failed += len(changed)
        failed += coverage_report([path for bench in sorted(data) for path in data[bench]])
    print(f"{mode}: CPU {spent['cpu']:.1f} s in the benches run here, {cpu_seconds():.1f} s "
          f"in all, user and system")
    print(f"{mode}: {passed} passed, {failed} failed, {time.monotonic() - start:.1f} s "
          f"on {slots.cap} slots")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
