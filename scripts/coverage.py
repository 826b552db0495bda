#!/usr/bin/env python3
"""Merge the coverage data of the tests and report the RTL's line and branch coverage."""

import argparse
import collections
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
UNITS = ["l1", "xbar", "slice", "l2mem", "ctrl", "amo", "lib", "top"]
TARGET = 90.0
# A counter in a loop body counts every iteration and the instances of a module share a point, so
# one point can count thousands of times in a time slot (about 5,800 for the loop of wbl_first_set).
# A count above this many per time slot of the run, or above 2^40, is stray memory, not a count.
PER_SLOT = 1 << 16
LARGEST = 1 << 40
RECORD = re.compile(r"^C '((?:\x01[^\x01\x02]+\x02[^\x01\x02]*)+)' (\d+)$")


class Unreadable(Exception):
    pass


def read_exclusions(path):
    """Each line is a file, optionally :first or :first-last, and the reason."""
    rules = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = re.match(r"^(rtl/\S+?)(?::(\d+)(?:-(\d+))?)?\s+(\S.*)$", line)
        if not match:
            raise Unreadable(f"{path}:{number}: needs a file under rtl/ and a reason")
        name, first, last, reason = match.groups()
        if not (ROOT / name).is_file():
            raise Unreadable(f"{path}:{number}: no file {name}")
        first = int(first) if first else 1
        last = int(last) if last else (first if match.group(2) else 10 ** 9)
        rules.append({"file": name, "first": first, "last": last, "reason": reason, "used": 0})
    return rules


def read_points(path):
    lines = path.read_text(errors="strict").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise Unreadable(f"{path}: not a Verilator coverage file")
    for number, line in enumerate(lines[1:], 2):
        match = RECORD.match(line)
        if not match:
            raise Unreadable(f"{path}:{number}: cannot parse {line[:80]!r}")
        fields = dict(pair.split("\x02", 1) for pair in match.group(1).split("\x01")[1:])
        missing = {"f", "l", "t", "o", "page"} - fields.keys()
        if missing:
            raise Unreadable(f"{path}:{number}: no {', '.join(sorted(missing))}")
        yield fields, int(match.group(2))


def implausible(path, points):
    """The counts of a data file that its own run could not have reached."""
    slots = sum(count for fields, count in points if fields["t"] == "run")
    if not slots:
        return [f"{path}: no count of time slots, so its counts cannot be checked"]
    bound = min(slots * PER_SLOT, LARGEST)
    wrong = [(count, fields) for fields, count in points if fields["t"] != "run" and count > bound]
    problems = [f"{path}: {fields['f']}:{fields['l']} {fields['t']} {fields.get('h', '')} counts "
                f"{count}, above {bound} ({slots} time slots)" for count, fields in wrong[:5]]
    if len(wrong) > 5:
        problems.append(f"{path}: {len(wrong) - 5} more counts above {bound}")
    return problems


def source_files():
    """The design's files, from the file lists under rtl/."""
    found, lists = [], [ROOT / "rtl" / "wbl.f"]
    while lists:
        for word in lists.pop().read_text().split():
            if word.startswith("-f"):
                continue
            if word.endswith(".f"):
                lists.append(ROOT / word)
            elif word.endswith((".v", ".sv")) and not word.startswith("+"):
                found.append(word)
    return found


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", nargs="+", help="coverage.dat of every test")
    parser.add_argument("--exclusions", default=str(ROOT / "dv" / "coverage_exclusions.txt"))
    parser.add_argument("--merged", default=None, help="merged data file, beside the first by default")
    opts = parser.parse_args()
    data = [pathlib.Path(d) for d in opts.data]
    absent = [str(d) for d in data if not d.is_file()]
    if absent:
        print(f"coverage: {len(absent)} data files missing, first {absent[0]}")
        return 1
    merged = pathlib.Path(opts.merged) if opts.merged else data[0].parent / "merged.dat"

    # the merge skips lines it cannot read, so every file is read here first
    problems = []
    try:
        for path in data:
            problems += implausible(path, list(read_points(path)))
    except (Unreadable, UnicodeDecodeError, ValueError) as error:
        print(f"coverage: {error}")
        return 1
    if problems:
        print("\n".join(f"coverage: {problem}" for problem in problems))
        return 1

    # merge with the standard tool, then read the one file it writes
    result = subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data)],
                            capture_output=True, text=True)
    if result.returncode != 0 or not merged.is_file():
        print(result.stdout + result.stderr + "coverage: verilator_coverage failed")
        return 1
    try:
        rules = read_exclusions(pathlib.Path(opts.exclusions))
        points = list(read_points(merged))
    except (Unreadable, UnicodeDecodeError, ValueError) as error:
        print(f"coverage: {error}")
        return 1
    problems = implausible(merged, points)
    if problems:
        print("\n".join(f"coverage: {problem}" for problem in problems))
        return 1

    # the instances of a point are merged, so a point counts once per source position
    hits = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    for fields, count in points:
        name = fields["f"]
        if fields["t"] == "user" and name.startswith("dv/checkers/") and fields["o"].startswith("cp_"):
            covers[(fields["page"].split("/")[-1], fields["o"])] += count
        if fields["t"] not in ("line", "branch") or not name.startswith("rtl/"):
            continue
        key = (name, int(fields["l"]), fields.get("n", ""), fields["t"])
        hits[key] += count

    # exclusions
    kept = {}
    for key, count in hits.items():
        rule = next((r for r in rules if r["file"] == key[0] and r["first"] <= key[1] <= r["last"]),
                    None)
        if rule:
            rule["used"] += 1
        else:
            kept[key] = count
    measured = {key[0] for key in hits}
    failures = []
    for rule in rules:
        if rule["used"] == 0 and rule["file"] in measured:
            failures.append(f"exclusion {rule['file']}:{rule['first']} matches no point")
    excluded_files = {r["file"] for r in rules}
    for name in source_files():
        if name not in measured and name not in excluded_files:
            failures.append(f"{name} has no coverage points and no exclusion")

    # per unit, per file and over the design
    tally = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (name, _, _, kind), count in kept.items():
        unit = name.split("/")[1]
        for group in (unit, name, "design"):
            column = 2 if kind == "branch" else 0
            tally[group][column] += 1
            tally[group][column + 1] += count > 0
    print(f"{'unit':<10} {'lines':>16} {'branches':>16}")
    for group in UNITS + ["design"]:
        lines, lines_hit, branches, branches_hit = tally[group]
        print(f"{group:<10} {percent(lines_hit, lines):6.1f}% {lines_hit:>4}/{lines:<4} "
              f"{percent(branches_hit, branches):6.1f}% {branches_hit:>4}/{branches:<4}")
    files = [(entry[0] - entry[1] + entry[2] - entry[3], name) for name, entry in tally.items()
             if name.startswith("rtl/")]
    print("files with the most points missed:")
    for missed, name in sorted(f for f in files if f[0])[::-1][:12]:
        lines, lines_hit, branches, branches_hit = tally[name]
        print(f"  {name:<44} {missed:>4} missed, lines {percent(lines_hit, lines):5.1f}%, "
              f"branches {percent(branches_hit, branches):5.1f}%")

    # cover points of the checkers
    print("cover points:")
    for (module, name), count in sorted(covers.items()):
        print(f"  {module}.{name:<40} {count}")
        if count == 0:
            failures.append(f"cover point {module}.{name} never hit")
    if not covers:
        failures.append("no cover points in the data")

    design = tally["design"]
    for label, hit, total in (("lines", design[1], design[0]), ("branches", design[3], design[2])):
        if percent(hit, total) < TARGET:
            failures.append(f"design {label} {percent(hit, total):.1f}% is below the target of "
                            f"{TARGET:.0f}%")
    for failure in failures:
        print(f"coverage: {failure}")
    print(f"coverage: {'target missed' if failures else 'target met'} "
          f"({len(data)} data files, {len(rules)} exclusions)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
