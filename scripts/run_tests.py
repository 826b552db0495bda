#!/usr/bin/env python3
"""Build every unit testbench with Verilator, run its tests and summarize."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
UNITS = ["ctrl", "amo", "l1", "xbar", "l2mem", "slice_smoke", "slice", "top"]
WATCH_SECONDS = 900


def read_known(path):
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def read_tests(unit):
    tests = []
    for line in (ROOT / "dv" / unit / "tests.txt").read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            name, _, args = line.partition(" ")
            tests.append((name, args.split()))
    return tests


def build(unit, build_dir, jobs, extra_define=None):
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
           "-Wno-style", "-O2", "-j", str(jobs), "+incdir+rtl/include",
           "--x-assign", "unique", "--x-initial", "unique",
           "-f", "rtl/wbl.f", "-f", f"dv/{unit}/files.f", "--top-module", f"tb_{unit}",
           "-Mdir", str(build_dir)]
    if extra_define:
        cmd.append(f"+define+{extra_define}")
        if extra_define == "WBL_ASAP7_MACROS":
            cmd += ["-f", "rtl/lib/asap7.f"]
    log = build_dir.parent / f"{build_dir.name}_build.log"
    build_dir.parent.mkdir(parents=True, exist_ok=True)
    with open(log, "w") as out:
        result = subprocess.run(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
    return result.returncode == 0, log


def prepare(unit, build_root):
    generator = ROOT / "dv" / unit / "gen_vectors.py"
    if unit == "top":
        generator = ROOT / "dv" / "amo" / "gen_vectors.py"
    if not generator.exists():
        return True
    result = subprocess.run([sys.executable, str(generator), str(build_root / f"{unit}_vectors")],
                            cwd=ROOT)
    return result.returncode == 0


def run_one(unit, build_dir, name, args, seed):
    exe = build_dir / f"Vtb_{unit}"
    args = [a.replace("{build}", str(build_dir.parent)) for a in args]
    cmd = [str(exe), f"+test={name}", f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
           *args]
    log = build_dir.parent / f"{unit}_{name}.log"
    try:
        with open(log, "w") as out:
            result = subprocess.run(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=WATCH_SECONDS)
        code = result.returncode
    except subprocess.TimeoutExpired:
        code = -1
    text = log.read_text(errors="replace")
    passed = code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    figures = re.findall(r"^FIGURE\s+(\S+)\s+(\S+)", text, re.M)
    return passed, code, log, figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--units", default=",".join(UNITS))
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--define", default=None)
    parser.add_argument("--only", default=None, help="run one test, unit/name")
    parser.add_argument("--seed", type=int, default=1)
    opts = parser.parse_args()

    known = read_known(ROOT / "dv" / "known_failures.txt")
    units = [u for u in opts.units.split(",") if (ROOT / "dv" / u / "tests.txt").exists()]
    if opts.only:
        units = [opts.only.split("/")[0]]
    missing = [u for u in opts.units.split(",") if u not in units and not opts.only]
    build_root = ROOT / opts.build

    passed = failed = known_failed = 0
    problems = []
    figures = []
    for unit in units:
        build_dir = build_root / unit
        ok, log = build(unit, build_dir, max(1, opts.jobs), opts.define)
        ok = ok and prepare(unit, build_root)
        tests = read_tests(unit)
        if opts.only:
            tests = [t for t in tests if f"{unit}/{t[0]}" == opts.only]
        if not ok:
            print(f"BUILD FAILED {unit} (see {log})")
            for name, _ in tests:
                key = f"{unit}/{name}"
                if key in known:
                    known_failed += 1
                    print(f"KNOWN-FAIL {key}: build failed; {known[key]}")
                else:
                    failed += 1
                    problems.append(key)
            continue
        with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
            futures = {pool.submit(run_one, unit, build_dir, n, a, opts.seed): n
                       for n, a in tests}
            for future in concurrent.futures.as_completed(futures):
                name = futures[future]
                key = f"{unit}/{name}"
                ok, code, log, figs = future.result()
                figures += [(key, f, v) for f, v in figs]
                if ok:
                    passed += 1
                    note = " (listed as known failure: remove it from the list)" if key in known else ""
                    print(f"PASS {key}{note}")
                elif key in known:
                    known_failed += 1
                    print(f"KNOWN-FAIL {key} (exit {code}, {log}): {known[key]}")
                else:
                    failed += 1
                    problems.append(key)
                    print(f"FAIL {key} (exit {code}, see {log})")

    fig_path = build_root / "figures.txt"
    fig_path.parent.mkdir(parents=True, exist_ok=True)
    with open(fig_path, "w") as out:
        for key, name, value in sorted(figures):
            out.write(f"{name} {value} {key}\n")
            print(f"FIGURE {name} {value} ({key})")
    for unit in missing:
        print(f"no testbench: {unit}")
    print(f"known failures: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
