#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw one-line RTL faults and run them against the benches
# =============================================================================
import argparse
import csv
import hashlib
import json
import os
import pathlib
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[1]
RTL = ROOT / "rtl"
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = pathlib.Path(os.environ.get("TQ_MUTANTS_DIR", ROOT / "build" / "mutants")).resolve()

# units of each block, named after their file lists rtl/tq_<unit>.f, and
# whether a unit is drawn from its own files alone (tq_<unit>*.v), for units
# that list files of another block
BLOCKS = {
    "pfc":    (("ctrl", "ingress", "regbuf", "link", "vtxassoc", "puppi", "outsort"), False),
    "jetmet": (("jm_ctrl", "jm_ingress", "jm_cone", "jm_met", "jm_outsort"),          False),
    "pvfind": (("pv_ingress", "pv_hist", "pv_peak", "pv_ctrl"),                        True),
}
UNITS = sum((units for units, _ in BLOCKS.values()), ())
TOPS = ("tq_pfc.v", "tq_jetmet.v", "tq_pvfind.v")
COLUMNS = ("id", "unit", "file", "line", "class", "old", "new", "bench", "testcase", "status",
           "reason")
# rows that are kept in the table but not run, each with its reason
RETIRED = ("line gone", "no build", "equivalent", "waived")
SEED = "tarqeq-pfc mutants"
COUNT = 30
TIMEOUT = 3600
CXX_OPT = "-O0"

sys.path.insert(0, str(ROOT / "dv" / "common"))
from tqrun import read_filelist  # noqa: E402
from run_benches import Slots, bench_list, dispatch, history, job_count, longest_first  # noqa: E402

CONTROL = re.compile(r"(valid|strobe|start|state|count|cnt|rst|reset|tag|sof|"
                     r"last|hdr|run|freeze|rel)(?![A-Za-z])", re.I)
SKIP = re.compile(r"^\s*(`|module\b|endmodule|input\b|output\b|inout\b|for\s*\(|genvar\b|"
                  r"integer\b|localparam\b|parameter\b|function\b|task\b|case[xz]?\b|"
                  r"default\b|end\w*\b\s*$|begin\b\s*$)|\$|assert")
ASSIGN = re.compile(r"^\s*(?:assign\s+|wire\s+(?:signed\s+)?(?:\[[^\]]*\]\s*)?)?"
                    r"[\w.\[\]:'{}, +\-*`]+?\s*(<=|=)(?!=)")
CONDITION = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\(")


# -----------------------------------------------------------------------------
# Fault operators
# -----------------------------------------------------------------------------
def depth_map(text):
    depth, level = [], 0
    for char in text:
        if char == "[":
            level += 1
        depth.append(level)
        if char == "]":
            level -= 1
    return depth


def regions(code):
    """Spans of a line that hold expressions: an if condition and an assigned value."""
    spans = []
    condition = None
    match = CONDITION.match(code)
    if match:
        start = match.end()
        level = 1
        for index in range(start, len(code)):
            level += {"(": 1, ")": -1}.get(code[index], 0)
            if level == 0:
                condition = (start, index)
                spans.append(condition)
                break
        if condition is None:
            return [], None
        rest = code[condition[1] + 1:]
        match = ASSIGN.match(rest)
        if match:
            spans.append((condition[1] + 1 + match.end(), len(code.rstrip().rstrip(";"))))
        return spans, condition
    match = ASSIGN.match(code)
    if match:
        spans.append((match.end(), len(code.rstrip().rstrip(";"))))
    return spans, None


def options(code):
    """Every (operator, new code) that one fault operator gives for this line."""
    found = []
    spans, condition = regions(code)

    if condition:
        start, end = condition
        found.append(("invert", code[:start] + "!(" + code[start:end] + ")" + code[end:]))
    for start, end in spans:
        text = code[start:end]
        if text.count("?") == 1 and condition != (start, end):
            mark = start + text.index("?")
            lead, level = mark, 0
            while lead > start and not (code[lead - 1] == "(" and level == 0):
                level += {")": 1, "(": -1}.get(code[lead - 1], 0)
                lead -= 1
            head = code[lead:mark].strip()
            lead += len(code[lead:mark]) - len(code[lead:mark].lstrip())
            found.append(("invert", code[:lead] + "!(" + head + ") " + code[mark:]))

        depth = depth_map(text)
        for match in re.finditer(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", text):
            if depth[match.start()]:
                continue
            swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
            at = start + match.start()
            found.append(("relation", code[:at] + swap + code[at + len(match.group(1)):]))

        for match in re.finditer(r"(?<![\w'`$])(\d+)'([sS]?)([dDhHbB])([0-9a-fA-F_]+)\b"
                                 r"|(?<![\w'`$.])(\d+)\b(?!')", text):
            if depth[match.start()]:
                continue
            at = start + match.start()
            if match.group(5) is not None:
                value = int(match.group(5))
                for step in (1, -1):
                    if value + step >= 0:
                        new = str(value + step)
                        found.append(("constant", code[:at] + new + code[at + len(match.group(0)):]))
                continue
            width = int(match.group(1))
            base = {"d": 10, "h": 16, "b": 2}[match.group(3).lower()]
            value = int(match.group(4).replace("_", ""), base)
            for step in (1, -1):
                if 0 <= value + step < 2 ** width:
                    digits = {10: "{:d}", 16: "{:x}", 2: "{:b}"}[base].format(value + step)
                    new = f"{width}'{match.group(2)}{match.group(3)}{digits}"
                    found.append(("constant", code[:at] + new + code[at + len(match.group(0)):]))

        for match in re.finditer(r"&&|\|\||(?<![&|~])[&|](?![&|=])", text):
            if depth[match.start()]:
                continue
            swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}[match.group(0)]
            at = start + match.start()
            found.append(("logic", code[:at] + swap + code[at + len(match.group(0)):]))

        for match in re.finditer(r"(?<=[\w)\]}])\s*([+-])(?![:+-])", text):
            if depth[match.start(1)]:
                continue
            at = start + match.start(1)
            found.append(("arith", code[:at] + {"+": "-", "-": "+"}[match.group(1)] + code[at + 1:]))

        for match in re.finditer(r"(?<![\w`'.$])([A-Za-z_]\w*)\[([^\[\]:`]+)\](?!\s*\.)", text):
            if depth[match.start()] or match.group(1) in ("begin", "end"):
                continue
            at = start + match.start()
            for bit in ("1'b0", "1'b1"):
                found.append(("bit", code[:at] + bit + code[at + len(match.group(0)):]))
    return [(name, new) for name, new in found if new != code]


# -----------------------------------------------------------------------------
# Drawing
# -----------------------------------------------------------------------------
def unit_files(units, own):
    files = {}
    for unit in units:
        listing = RTL / f"tq_{unit}.f"
        if not listing.is_file():
            sys.exit(f"mutants: {listing.relative_to(ROOT)} not written yet, draw refused")
        for path in read_filelist(listing):
            path = pathlib.Path(path)
            if own and not path.name.startswith(f"tq_{unit}"):
                continue
            if path.suffix == ".v" and path.name not in TOPS:
                files[path.relative_to(RTL).as_posix()] = unit
    return files


def random_source(key, size=1 << 20):
    """A fixed byte stream for shuf, SHA-256 of the seed, key and a counter."""
    path = WORK / "random" / (hashlib.sha256(key.encode()).hexdigest()[:16] + ".bin")
    if not path.exists():
        path.parent.mkdir(parents=True, exist_ok=True)
        blocks = (hashlib.sha256(f"{SEED}:{key}:{n}".encode()).digest() for n in range(size // 32))
        path.write_bytes(b"".join(blocks))
    return path


def shuffle(items, key):
    result = subprocess.run(["shuf", f"--random-source={random_source(key)}"],
                            input="".join(item + "\n" for item in items),
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def named_files(names):
    """The unit of each named file, the first unit in UNITS whose list holds it."""
    files = {}
    for units, own in BLOCKS.values():
        for name, unit in unit_files(units, own).items():
            files.setdefault(name, unit)
    unknown = [name for name in names if name not in files]
    if unknown:
        sys.exit(f"mutants: {', '.join(unknown)} in no unit's file list, draw refused")
    return {name: files[name] for name in names}


def draw(count, rows, files):
    taken = {(row["file"], row["line"]) for row in rows}
    missing = [name for name in files if not (RTL / name).is_file()]
    if missing:
        sys.exit(f"mutants: {', '.join(missing)} not written yet, draw refused")

    pools = {"control": {}, "data": {}}
    for name, unit in sorted(files.items()):
        for number, text in enumerate((RTL / name).read_text().splitlines(), 1):
            code = text.split("//")[0].rstrip()
            if not code.strip() or SKIP.search(code) or (name, str(number)) in taken:
                continue
            choices = options(code)
            if choices:
                kind = "control" if CONTROL.search(code) else "data"
                pools[kind][f"{name}:{number}"] = (unit, text, choices)

    key = f"draw{len(rows)}"
    drawn = []
    for kind in ("control", "data"):
        share = count // 2 if kind == "control" else count - count // 2
        for item in shuffle(sorted(pools[kind]), f"{key}:{kind}")[:share]:
            unit, text, choices = pools[kind][item]
            pick = int(shuffle([str(i) for i in range(len(choices))], f"{key}:{item}")[0])
            name, number = item.rsplit(":", 1)
            indent = len(text) - len(text.lstrip())
            new = choices[pick][1] + text[len(text.split("//")[0].rstrip()):]
            drawn.append({"unit": unit, "file": name, "line": number, "class": kind,
                          "old": text.strip(), "new": new[indent:].strip(),
                          "bench": "", "testcase": "", "status": "", "reason": ""})
    drawn.sort(key=lambda row: (UNITS.index(row["unit"]), row["file"], int(row["line"])))
    for index, row in enumerate(drawn, len(rows) + 1):
        row["id"] = f"m{index:02d}"
    return rows + drawn


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def load():
    if not TABLE.exists():
        return []
    with open(TABLE, newline="") as handle:
        rows = list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))
    for row in rows:
        for column in COLUMNS:
            row[column] = row.get(column) or ""
    return rows


def save(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE,
                                lineterminator="\n", escapechar="\\")
        writer.writeheader()
        writer.writerows(rows)


def show(rows, results=None, places=None):
    for row in rows:
        extra = f"  {results[row['id']]}" if results else ""
        line = row["line"]
        if places and str(places[row["id"]]) != line:
            line = f"{line}>{places[row['id']] or 'gone'}"
        print(f"{row['id']:4} {row['unit']:10} {row['file']:22} {line:>9} {row['class']:8} "
              f"{row['bench'] or '-':30} {row['testcase'] or '-':34}{extra}\n"
              f"     - {row['old']}\n     + {row['new']}")
        if row["reason"]:
            print(f"     {row['status']}: {row['reason']}")


# -----------------------------------------------------------------------------
# Running
# -----------------------------------------------------------------------------
def plain(text):
    return "".join(text.split())


def locate(rows):
    """Current line of every row, or None when its text is gone or cannot be placed."""
    found = {}
    for name in sorted({row["file"] for row in rows}):
        path = RTL / name
        lines = path.read_text().splitlines() if path.is_file() else []
        mine = [row for row in rows if row["file"] == name]
        places = {row["id"]: [n for n, text in enumerate(lines, 1)
                              if plain(text) == plain(row["old"])] for row in mine}

        # Edits move lines, so a row is found again by its text. A text that
        # occurs more than once is taken at its own line number, or where the
        # nearest unique rows above and below it have moved, and only when
        # that leaves one place.
        shifts = sorted((int(row["line"]), places[row["id"]][0] - int(row["line"]))
                        for row in mine if len(places[row["id"]]) == 1)
        for row in mine:
            number, same = int(row["line"]), places[row["id"]]
            if len(same) < 2:
                found[row["id"]] = same[0] if same else None
                continue
            above = [shift for line, shift in shifts if line < number][-1:]
            below = [shift for line, shift in shifts if line > number][:1]
            guesses = {number} | {number + shift for shift in above + below}
            hits = sorted(guesses & set(same))
            found[row["id"]] = hits[0] if len(hits) == 1 else None
    return found


def copy(row, number, work):
    """A copy of the RTL under work/rtl with the row's line replaced."""
    lines = (RTL / row["file"]).read_text().splitlines()
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(RTL, work / "rtl")
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"]
    (work / "rtl" / row["file"]).write_text("\n".join(lines) + "\n")


def apply(ident, work):
    """Write the mutant copy of one row for a proof; fail when its line is gone."""
    rows = load()
    chosen = [row for row in rows if row["id"] == ident]
    if not chosen:
        sys.exit(f"mutants: no row {ident}")
    number = locate(rows)[ident]
    if number is None:
        sys.exit(f"mutants: the line of {ident} is gone")
    copy(chosen[0], number, pathlib.Path(work))
    return 0


def run_case(row, work, env, case):
    """One bench run on the mutant copy, of one test case or of the whole bench."""
    env = dict(env)
    if case:
        env["COCOTB_TEST_FILTER"] = rf"\.{re.escape(case)}$"
    log = work / (f"run_{case}.log" if case else "run.log")
    try:
        with open(log, "w") as out:
            result = subprocess.run([sys.executable, row["bench"]], cwd=ROOT, env=env,
                                    stdout=out, stderr=subprocess.STDOUT, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return "TIMEOUT"
    text = log.read_text(errors="replace")
    if result.returncode == 0:
        return "SURVIVED"

    # A failing test or a bound assertion that stops the simulation is a kill.
    # The bench also fails when the filter matches no test, so a named test
    # must be seen running.
    if case and not re.search(rf"running \S+\.{re.escape(case)}\b", text):
        return "NO TEST"
    if re.search(r"\*\*\s+\S+\s+FAIL\b|Assertion failed", text):
        return "killed"
    return "BUILD ERROR"


def run_one(row, number):
    if row["status"] in RETIRED:
        return row["status"]
    if not row["bench"]:
        return "no bench"
    if number is None:
        return "LINE GONE"
    work = WORK / row["id"]
    copy(row, number, work)

    # The named test cases run in turn and the first kill ends the row.
    # Mutant builds compile at -O0, because most of a row's time is the
    # compile of a model that runs one short test.
    env = dict(os.environ, TQ_RTL_DIR=str(work / "rtl"), TQ_BUILD_DIR=str(work / "sim"))
    env.setdefault("TQ_CXX_OPT", CXX_OPT)
    status = "SURVIVED"
    for case in row["testcase"].split() or [""]:
        status = run_case(row, work, env, case)
        if status != "SURVIVED":
            break

    # A killed row's build is removed, about 25 MB each without its
    # precompiled headers, so that the 70-odd rows do not pile up on disk.
    # Its logs and source copy stay, and any other outcome keeps the build.
    if status == "killed":
        shutil.rmtree(work / "sim", ignore_errors=True)
    return status


def run(ids, jobs):
    rows = load()
    if not rows:
        sys.exit("mutants: no table, draw first")
    chosen = [row for row in rows if not ids or row["id"] in ids]
    places = locate(rows)
    results = {}

    # Longest first from the last run's times. Without them, rows that run a
    # whole bench go ahead of rows that run one test case.
    times = WORK / "times.json"
    seconds = history(times)
    order = [row["id"] for row in chosen if not row["testcase"]]
    order += [row["id"] for row in chosen if row["testcase"]]
    order = longest_first(order, seconds)
    by_id = {row["id"]: row for row in chosen}
    lock = threading.Lock()

    def job(ident):
        start = time.monotonic()
        status = run_one(by_id[ident], places[ident])
        elapsed = time.monotonic() - start
        with lock:
            results[ident] = status
            if status in ("killed", "SURVIVED"):
                seconds[ident] = round(elapsed, 1)
            print(f"{ident:4} {status:12} {elapsed:7.1f} s", flush=True)

    start = time.monotonic()
    slots = Slots(jobs)
    WORK.mkdir(parents=True, exist_ok=True)
    large = {bench for bench, (_, big) in bench_list().items() if big}
    dispatch([(ident, by_id[ident]["bench"] in large) for ident in order], job, slots)
    times.write_text(json.dumps(seconds, indent=1, sort_keys=True) + "\n")
    print()
    show(chosen, results, places)

    tally = {}
    for status in results.values():
        tally[status] = tally.get(status, 0) + 1
    print("\nmutants: " + ", ".join(f"{count} {status}" for status, count in sorted(tally.items()))
          + f", {time.monotonic() - start:.1f} s on {slots.cap} slots")
    bad = [i for i, status in results.items() if status not in ("killed", "no bench") + RETIRED]

    # retired rows need a reason, and at most two may be waived
    unexplained = [row["id"] for row in rows if row["status"] and not row["reason"]]
    unknown = [row["id"] for row in rows if row["status"] and row["status"] not in RETIRED]
    waived = [row["id"] for row in rows if row["status"] == "waived"]
    if unexplained or unknown or len(waived) > 2:
        print(f"mutants: FAIL, no reason {unexplained}, unknown status {unknown}, "
              f"{len(waived)} waived")
        return 1
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--add", type=int, default=0,
                             help="append this many rows to an existing table")
    draw_parser.add_argument("--block", choices=BLOCKS, default="pfc",
                             help="draw over the units of this block")
    draw_parser.add_argument("--files", nargs="+", default=[],
                             help="draw over these files under rtl/ alone")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("ids", nargs="*")
    run_parser.add_argument("-j", "--jobs", type=int, default=job_count(os.environ.get("TQ_JOBS")),
                            help="mutants run at once, the cores or make's -j unless given")
    bench_parser = sub.add_parser("bench", help="set the bench of a unit's rows")
    bench_parser.add_argument("unit", choices=UNITS)
    bench_parser.add_argument("bench")
    bench_parser.add_argument("testcase", nargs="*", default=[],
                              help="test cases run in turn until one kills the mutant")
    bench_parser.add_argument("--rows", nargs="+", default=[],
                              help="set only these rows of the unit")
    apply_parser = sub.add_parser("apply", help="write one mutant's RTL copy for a proof")
    apply_parser.add_argument("id")
    apply_parser.add_argument("work")
    sub.add_parser("show")
    options_ = parser.parse_args()

    rows = load()
    if options_.command == "draw":
        if rows and not options_.add:
            sys.exit("mutants: the table exists, later draws only add rows (draw --add N)")
        if options_.files:
            files = named_files(options_.files)
        else:
            files = unit_files(*BLOCKS[options_.block])
        rows = draw(options_.add or COUNT, rows, files)
        save(rows)
        show(rows)
        return 0
    if options_.command == "bench":
        unknown = set(options_.rows) - {row["id"] for row in rows if row["unit"] == options_.unit}
        if unknown:
            sys.exit(f"mutants: {', '.join(sorted(unknown))} not rows of {options_.unit}")
        for row in rows:
            if row["unit"] == options_.unit and (not options_.rows or row["id"] in options_.rows):
                row["bench"] = options_.bench
                row["testcase"] = " ".join(options_.testcase)
        save(rows)
        return 0
    if options_.command == "apply":
        return apply(options_.id, options_.work)
    if options_.command == "show":
        show(rows, places=locate(rows))
        return 0
    return run(set(options_.ids), options_.jobs)


if __name__ == "__main__":
    sys.exit(main())
