#!/usr/bin/env python3
"""Run a unit's testbench with the unit's gate-level netlist in place of its RTL."""

import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent

# per unit: testbench, RTL file replaced by the netlist, bound checker left out, and the
# lines of the test file that look inside the unit, which a flat netlist does not have
UNITS = {
    "wbl_slice_ingress": {
        "testbench": "xbar",
        "rtl": "rtl/xbar/wbl_slice_ingress.v",
        "checker": "dv/checkers/wbl_slice_ingress_chk.sv",
        "tests_file": "xbar_tests.svh",
        "probes": [
            (r"if \(\$signed\(g_slice\[0\]\.u_ingress\.u_drr\.deficit_reg\[2\]\) < lowest\)",
             "if (1'b0)"),
            (r"lowest = g_slice\[0\]\.u_ingress\.u_drr\.deficit_reg\[2\];", "lowest = lowest;"),
        ],
    },
}


def expand(listing):
    """Source words of a .f file, with nested lists expanded in place."""
    words = []
    for line in (ROOT / listing).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            words += expand(line[3:].strip())
        else:
            words += line.split()
    return words


def write_sources(unit, netlist, cells, out):
    setup = UNITS[unit]
    testbench = setup["testbench"]
    words = ["+incdir+rtl/include", f"+incdir+{out}"]
    words += [w for w in expand("rtl/wbl.f") if w != setup["rtl"]]
    words += expand("rtl/lib/asap7.f")
    words += [str(netlist), *cells]
    words += [w for w in expand(f"dv/{testbench}/files.f") if w != setup["checker"]]
    words.insert(2, f"+incdir+dv/{testbench}")
    (out / "files.f").write_text("\n".join(words) + "\n")

    # the test file with the unit's internal probes taken out
    text = (ROOT / "dv" / testbench / setup["tests_file"]).read_text()
    for pattern, replacement in setup["probes"]:
        text, count = re.subn(pattern, replacement, text)
        if count == 0:
            sys.exit(f"unit_test: probe {pattern} not found in {setup['tests_file']}")
    (out / setup["tests_file"]).write_text(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--design", required=True)
    parser.add_argument("--netlist", required=True, type=pathlib.Path)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--cells", nargs="+", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", nargs="*", help="test names, default every test of the list")
    args = parser.parse_args()

    if args.design not in UNITS:
        print(f"unit_test: {args.design} has no unit testbench of its own")
        return
    setup = UNITS[args.design]
    testbench = setup["testbench"]
    out = args.out.resolve()
    out.mkdir(parents=True, exist_ok=True)
    write_sources(args.design, args.netlist.resolve(), args.cells, out)

    build = subprocess.run(
        ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
         "-Wno-style", "-O2", "-fno-gate", "-j", str(args.jobs), "--x-assign", "unique",
         "--x-initial", "unique", "-f", str(out / "files.f"), "--top-module", f"tb_{testbench}",
         "-Mdir", str(out / "obj"), "-CFLAGS", "-O0"],
        cwd=ROOT, stdout=open(out / "build.log", "w"), stderr=subprocess.STDOUT)
    if build.returncode != 0:
        sys.exit(f"unit_test: build failed, see {out / 'build.log'}")

    failed = []
    for line in (ROOT / "dv" / testbench / "tests.txt").read_text().splitlines():
        name, _, extra = line.strip().partition(" ")
        if not name or name.startswith("#") or (args.only and name not in args.only):
            continue
        log = out / f"{name}.log"
        run = subprocess.run([str(out / "obj" / f"Vtb_{testbench}"), f"+test={name}",
                              "+verilator+seed+1", "+verilator+rand+reset+2", *extra.split()],
                             cwd=ROOT, stdout=open(log, "w"), stderr=subprocess.STDOUT)
        text = log.read_text(errors="replace")
        passed = run.returncode == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
        print(f"unit_test: {testbench}/{name} {'pass' if passed else 'FAIL'}")
        if not passed:
            failed.append(name)
    if failed:
        sys.exit(f"unit_test: {len(failed)} failed: {' '.join(failed)}")


if __name__ == "__main__":
    main()
