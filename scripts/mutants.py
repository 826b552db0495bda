#!/usr/bin/env python3
"""Draw one-line RTL mutants into the table, and run each against its test on a copy."""

import argparse
import concurrent.futures
import hashlib
import json
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "status", "context"]
CONTEXT_LINES = 2

# wall-clock limit of one row's test, well above the 460 s that a hung slice test takes to
# reach its watchdog on an idle core
ROW_SECONDS = 1800

# fixed operator list: (name, pattern, replacement), first match on the line is used
OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("lt-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-gt", r">=", ">"),
    ("inc-dec", r"\+ 1'b1|\+ 1\b", "- 1"),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("not-drop", r"!(?!=)", ""),
    ("bitand-bitor", r"(?<![&])&(?![&])", "|"),
]
CONTROL_WORDS = re.compile(r"valid|ready|state|_q\b|count|ptr|credit|stall|squash|grant|pending|"
                           r"full|empty|busy|hold|idle|if \(")
SKIP = re.compile(r"^\s*(//|`|localparam|parameter|input|output|wire \[|reg \[|module|end)")


def random_source(seed):
    path = ROOT / "build" / "mutants" / f"random-{seed}"
    path.parent.mkdir(parents=True, exist_ok=True)
    block = b""
    counter = 0
    while len(block) < 1 << 16:
        block += hashlib.sha256(f"{seed}:{counter}".encode()).digest()
        counter += 1
    path.write_bytes(block)
    return path


def candidates(area):
    found = {"control": [], "data": []}
    for path in sorted((ROOT / "rtl" / area).glob("*.v")):
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if SKIP.match(text) or "assign" not in text and "<=" not in text and "if (" not in text:
                continue
            for name, pattern, replacement in OPERATORS:
                if re.search(pattern, text):
                    kind = "control" if CONTROL_WORDS.search(text) else "data"
                    found[kind].append(f"{path.relative_to(ROOT)}:{number}:{name}")
                    break
    return found


def neighbours(lines, index):
    """Nearest non-blank lines above and below index, stripped, nearest first."""
    above = [t.strip() for t in reversed(lines[:index]) if t.strip()][:CONTEXT_LINES]
    below = [t.strip() for t in lines[index + 1:] if t.strip()][:CONTEXT_LINES]
    return above, below


def context_of(lines, index):
    above, below = neighbours(lines, index)
    return json.dumps({"above": above, "below": below})


def choose(copies, row, need_context=False):
    """The copy (lines, index, where) of the row's line that the stored context picks.

    Returns the copy and None, or None and why none can be picked. A single copy is taken as
    it stands unless need_context asks for matching neighbours too. Among several, the one
    whose neighbours match best is taken, and a tie is reported, never settled by the old
    line number.
    """
    if not copies:
        return None, "line gone"
    if len(copies) == 1 and not need_context:
        return copies[0], None
    stored = json.loads(row.get("context") or "{}")
    want_above = stored.get("above", [])
    want_below = stored.get("below", [])

    def score(copy):
        above, below = neighbours(copy[0], copy[1])
        hits = sum(a == b for a, b in zip(above, want_above))
        hits += sum(a == b for a, b in zip(below, want_below))
        return hits

    scores = [score(c) for c in copies]
    best = max(scores)
    tied = [c for c, n in zip(copies, scores) if n == best]
    if best == 0:
        return None, f"{len(copies)} copies of its text, none with its neighbours"
    if len(tied) > 1:
        where = ", ".join(c[2] for c in tied)
        return None, f"{len(copies)} copies of its text, neighbours match equally at {where}"
    return tied[0], None


def copies_in(path, row):
    lines = path.read_text().splitlines() if path.exists() else []
    name = path.relative_to(ROOT)
    return [(lines, i, f"{name}:{i + 1}") for i, text in enumerate(lines)
            if text.strip() == row["old"]]


def place(lines, row):
    """Index of the row's line in lines, and None or why it cannot be placed."""
    copies = [(lines, i, f"line {i + 1}") for i, text in enumerate(lines)
              if text.strip() == row["old"]]
    copy, problem = choose(copies, row)
    return (copy[1] if copy else None), problem


def read_table():
    rows = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if line and not line.startswith("#") and not line.startswith("id\t"):
                row = dict(zip(COLUMNS, line.split("\t")))
                row.setdefault("context", "")
                rows.append(row)
    return rows


def write_table(rows):
    lines = ["# Deliberate test bugs: one-line faults applied to a copy of the RTL, never to the product.",
             "# status: ci (runs in CI), pending (unit tests not yet all passing), proved:<proof> (equivalent, "
             "by the named proof), waived:<reason>, survived:<reason> (unmet, listed in the README)",
             "# context: the neighbouring lines that find the line again when its text is not unique",
             "\t".join(COLUMNS)]
    lines += ["\t".join(row[c] for c in COLUMNS) for row in rows]
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    TABLE.write_text("\n".join(lines) + "\n")


def draw(opts):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    pools = candidates(opts.area)
    source = random_source(opts.seed)
    next_id = max([int(r["id"]) for r in rows] or [0]) + 1
    for kind, count in (("control", (opts.count + 1) // 2), ("data", opts.count // 2)):
        pool = [c for c in pools[kind] if tuple(c.split(":")[:2]) not in taken]
        if not pool:
            continue
        picked = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                                input="\n".join(pool) + "\n", capture_output=True, text=True,
                                check=True).stdout.split()
        for item in picked:
            file, line, op = item.split(":")
            lines = (ROOT / file).read_text().splitlines()
            text = lines[int(line) - 1]
            _, pattern, replacement = next(o for o in OPERATORS if o[0] == op)
            new = re.sub(pattern, replacement, text, count=1)
            rows.append({"id": str(next_id), "unit": opts.unit, "file": file, "line": line,
                         "class": kind, "old": text.strip(), "new": new.strip(),
                         "test": opts.test, "status": "pending",
                         "context": context_of(lines, int(line) - 1)})
            next_id += 1
    write_table(rows)


def refresh(opts):
    """Point every row at its line again and store its current neighbours."""
    rows = read_table()
    unplaced = 0
    for row in rows:
        path = ROOT / row["file"]
        lines = path.read_text().splitlines() if path.exists() else []
        index, problem = place(lines, row)

        # a module split moves lines to another file of the same folder
        if problem == "line gone":
            others = [c for other in sorted(path.parent.glob("*.v")) if other != path
                      for c in copies_in(other, row)]
            copy, problem = choose(others, row)
            if copy:
                lines, index, where = copy
                moved_to = where.rpartition(":")[0]
                print(f"mutant {row['id']} {row['file']}: moved to {moved_to}")
                row["file"] = moved_to
            elif others:
                problem = f"line gone from its file; elsewhere in the folder {problem}"
        if index is None:
            print(f"mutant {row['id']} {row['file']}:{row['line']} not placed, {problem}; row left as it was")
            unplaced += 1
            continue
        if index + 1 != int(row["line"]):
            print(f"mutant {row['id']} {row['file']}: line {row['line']} is now {index + 1}")
        row["line"] = str(index + 1)
        row["context"] = context_of(lines, index)
    write_table(rows)
    if unplaced:
        print(f"mutants: {unplaced} rows not placed, fix them by hand")
    return 1 if unplaced else 0


def run_row(row, optimise, seconds, base=None):
    """Apply the row to a copy of the tree and run its test there.

    Returns the verdict, the line it was applied to and the wall and cpu seconds. base is
    the folder of the test step's builds, whose unchanged objects the mutant build keeps.
    """
    base = pathlib.Path(base) if base else ROOT / "build" / "test"
    work = base / "mutants" / f"m{row['id']}"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in ("rtl", "dv", "scripts"):
        shutil.copytree(ROOT / item, work / item)
    target = work / row["file"]
    lines = target.read_text().splitlines()
    index, problem = place(lines, row)
    if index is None:
        return problem, None, 0.0, 0.0
    lines[index] = lines[index].replace(row["old"], row["new"])
    target.write_text("\n".join(lines) + "\n")
    test, _, define = row["test"].partition("+")
    extra = ["--define", define] if define else []

    # the objects of the test step's build are kept wherever the mutant leaves the c++ alone
    if optimise == "auto" and not define and (base / test.split("/")[0] / "wbl_build.json").exists():
        extra += ["--reuse", str(base)]
    else:
        extra.append(f"--optimise={'-O0' if optimise == 'auto' else optimise}")
    command = [sys.executable, "scripts/run_tests.py", "--jobs", "1", "--only", test,
               "--build", "build/test", f"--timeout={seconds}", *extra]
    start = time.monotonic()
    with open(work / "run.log", "w") as log:
        proc = subprocess.Popen(command, cwd=work, stdout=log, stderr=subprocess.STDOUT)
        _, _, usage = os.wait4(proc.pid, 0)
    elapsed = time.monotonic() - start
    cpu = usage.ru_utime + usage.ru_stime
    out = (work / "run.log").read_text(errors="replace")
    if "BUILD FAILED" in out:
        verdict = "does not build"
    elif re.search(r"^TIMEOUT ", out, re.M):
        verdict = "timed out"
    elif re.search(r"^PASS ", out, re.M):
        verdict = "survived"
    elif re.search(r"^(FAIL|KNOWN-FAIL) ", out, re.M):
        verdict = "killed"
    else:
        verdict = "no result"
    return verdict, index + 1, elapsed, cpu


def ci_rows(include_pending=False):
    return [r for r in read_table() if r["status"] == "ci"
            or include_pending and r["status"] == "pending"]


def run(opts):
    rows = ci_rows(opts.all)
    if opts.ids:
        rows = [r for r in rows if r["id"] in opts.ids.split(",")]
    if not rows:
        print("mutants: no rows to run")
        return 1
    started = time.monotonic()
    bad = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, opts.jobs)) as pool:
        jobs = {pool.submit(run_row, r, opts.optimise, opts.timeout): r for r in rows}
        for job in concurrent.futures.as_completed(jobs):
            row = jobs[job]
            verdict, line, elapsed, cpu = job.result()
            where = f"{row['file']}:{line or row['line']}"
            print(f"mutant {row['id']} {where} {verdict} [{elapsed:.0f} s, cpu {cpu:.0f} s]", flush=True)
            if verdict != "killed":
                bad += 1
    print(f"mutants: {time.monotonic() - started:.0f} s")
    print(f"{len(rows) - bad} passed, {bad} failed")
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--area", required=True, help="rtl subfolder")
    d.add_argument("--unit", required=True)
    d.add_argument("--count", type=int, required=True)
    d.add_argument("--test", required=True, help="unit/test that must catch it")
    d.add_argument("--seed", type=int, default=2026)
    sub.add_parser("refresh", help="store the current line and neighbours of every row")
    r = sub.add_parser("run")
    r.add_argument("--jobs", type=int, default=8)
    r.add_argument("--all", action="store_true", help="also run pending rows")
    r.add_argument("--ids", default=None, help="comma list of row ids")
    r.add_argument("--optimise", default="auto",
                   help="c++ optimisation of the mutant builds; auto keeps the test step's "
                        "objects where they exist and builds at -O0 otherwise")
    r.add_argument("--timeout", type=int, default=ROW_SECONDS, help="wall-clock limit of one test")
    opts = parser.parse_args()
    if opts.command == "draw":
        return draw(opts) or 0
    if opts.command == "refresh":
        return refresh(opts)
    return run(opts)


if __name__ == "__main__":
    sys.exit(main())
