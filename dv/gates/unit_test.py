#!/usr/bin/env python3
"""Run a unit's testbench with the unit's gate-level netlist in place of its RTL."""

import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
TEST_SECONDS = 900

# per unit: the testbench that exercises it, the RTL file that the netlist replaces, the
# checkers bound to the unit (left out), and edits to testbench files that look inside the
# unit, which a flat netlist does not have
UNITS = {
    "wbl_slice_ingress": {
        "testbench": "xbar",
        "rtl": "rtl/xbar/wbl_slice_ingress.v",
        "drop": ["dv/checkers/wbl_slice_ingress_chk.sv"],
        "patches": {
            "dv/xbar/xbar_tests.svh": [
                (r"if \(\$signed\(g_slice\[0\]\.u_ingress\.u_drr\.deficit_reg\[2\]\) < lowest\)",
                 "if (1'b0)"),
                (r"lowest = g_slice\[0\]\.u_ingress\.u_drr\.deficit_reg\[2\];", "lowest = lowest;"),
                (r"if \(lowest >= 0\) fail\(\"charges never drove tenant 2 below zero\"\);", ";"),
            ],
        },
    },
    "wbl_ctrl": {
        "testbench": "ctrl",
        "rtl": "rtl/ctrl/wbl_ctrl.v",
        "drop": [],
        "patches": {
            "dv/ctrl/tb_ctrl.sv": [
                (r"(force|release) u_dut\.u_tenant_mgr\.u_counters\.[^;]*;", ";"),
                # busy is read back over APB right after the wait, so a command still
                # running after the limit fails there
                (r"while \(u_dut\.u_tenant_mgr\.u_maint_regs\.busy_reg\)", "while (cycles < limit)"),
            ],
        },
        "skip": {
            "counters": "preloads the event counters by force on registers inside wbl_ctrl",
        },
    },
    "wbl_l1_scope": {
        "testbench": "l1",
        "rtl": "rtl/l1/wbl_l1_scope.v",
        "drop": [],
        "patches": {
            # the marker wait registers are inside the netlist, so every marker is taken as waiting
            "dv/checkers/wbl_l1_chk.sv": [
                (r"\{u_scope\.u_acquire_marks\.wait_reg, u_scope\.u_port_marks\.wait_reg\}",
                 "16'hffff"),
            ],
            "dv/l1/l1_tests.svh": [
                (r"writes = int'\(dut\.u_scope\.writes_reg\[5\]\);", "writes = 1;"),
                (r"int'\(dut\.u_scope\.writes_reg\[5\]\) != writes", "1'b0"),
                (r"int'\(dut\.u_scope\.writes_reg\[5\]\) != 0", "1'b0"),
            ],
        },
    },
    "wbl_l1_out": {
        "testbench": "l1",
        "rtl": "rtl/l1/wbl_l1_out.v",
        "drop": ["dv/checkers/wbl_l1_queue_chk.sv"],
        "patches": {
            # the queue's ready is inside the netlist, so the push check always holds
            "dv/checkers/wbl_l1_chk.sv": [
                (r"\(u_out\.queue_ready\)", "(1'b1)"),
            ],
        },
    },
    "wbl_probe_router": {
        "testbench": "top",
        "rtl": "rtl/top/wbl_probe_router.v",
        "drop": ["dv/checkers/wbl_probe_router_chk.sv"],
        "patches": {},
        "tests": ["probe_busy_slice", "probe_outstanding", "probe_errors", "probe_reset",
                  "host_probe"],
    },
}

# top-level tests run with one unit's netlist inside the RTL of wbl_top
TOP = {
    "wbl_ctrl": {"drop": [], "tests": ["apb_regs", "maint_flush_all"]},
    "wbl_probe_router": {"drop": ["dv/checkers/wbl_probe_router_chk.sv"],
                         "tests": ["probe_busy_slice"]},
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


def patch(path, edits, out):
    text = (ROOT / path).read_text()
    for pattern, replacement in edits:
        text, count = re.subn(pattern, replacement, text)
        if count == 0:
            sys.exit(f"unit_test: {pattern} not found in {path}")
    copy = out / pathlib.Path(path).name
    copy.write_text(text)
    return str(copy)


def write_sources(setup, netlist, cells, out):
    testbench = setup["testbench"]

    # patched include files are found in out first, patched sources replace their word
    replaced = {path: patch(path, edits, out) for path, edits in setup["patches"].items()}
    words = ["+incdir+rtl/include", f"+incdir+{out}", f"+incdir+dv/{testbench}"]
    words += [w for w in expand("rtl/wbl.f") if w != setup["rtl"]]
    words += expand("rtl/lib/asap7.f")
    words += [str(netlist), *cells]
    for word in expand(f"dv/{testbench}/files.f"):
        if word not in setup["drop"]:
            words.append(replaced.get(word, word))
    (out / "files.f").write_text("\n".join(words) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--design", required=True)
    parser.add_argument("--netlist", required=True, type=pathlib.Path)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--cells", nargs="+", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", nargs="*", help="test names, default every test of the unit")
    parser.add_argument("--top", action="store_true",
                        help="run the unit's top-level tests in tb_top instead")
    args = parser.parse_args()

    table = TOP if args.top else UNITS
    if args.design not in table:
        sys.exit(f"unit_test: no testbench is set up for {args.design}")
    if not args.netlist.exists():
        sys.exit(f"unit_test: {args.netlist} is missing")
    setup = table[args.design]
    if args.top:
        setup = {"testbench": "top", "rtl": UNITS[args.design]["rtl"], "patches": {}, **setup}
    testbench = setup["testbench"]
    out = args.out.resolve()
    out.mkdir(parents=True, exist_ok=True)
    write_sources(setup, args.netlist.resolve(), args.cells, out)

    build = subprocess.run(
        ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
         "-Wno-style", "-O2", "-fno-gate", "-j", str(args.jobs), "--x-assign", "unique",
         "--x-initial", "unique", "-f", str(out / "files.f"), "--top-module", f"tb_{testbench}",
         "-Mdir", str(out / "obj"), "-CFLAGS", "-O0"],
        cwd=ROOT, stdout=open(out / "build.log", "w"), stderr=subprocess.STDOUT)
    if build.returncode != 0:
        sys.exit(f"unit_test: build failed, see {out / 'build.log'}")

    wanted = args.only or setup.get("tests")
    skip = setup.get("skip", {})
    failed = []
    for line in (ROOT / "dv" / testbench / "tests.txt").read_text().splitlines():
        name, _, extra = line.strip().partition(" ")
        if not name or name.startswith("#") or (wanted and name not in wanted):
            continue
        if name in skip:
            print(f"unit_test: {testbench}/{name} not run, {skip[name]}")
            continue
        log = out / f"{name}.log"
        try:
            run = subprocess.run([str(out / "obj" / f"Vtb_{testbench}"), f"+test={name}",
                                  "+verilator+seed+1", "+verilator+rand+reset+2", *extra.split()],
                                 cwd=ROOT, stdout=open(log, "w"), stderr=subprocess.STDOUT,
                                 timeout=TEST_SECONDS)
            code = run.returncode
        except subprocess.TimeoutExpired:
            code = None
        text = log.read_text(errors="replace")
        passed = code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
        print(f"unit_test: {testbench}/{name} {'pass' if passed else 'FAIL'}"
              + ("" if code is not None else f" (stopped after {TEST_SECONDS} s)"))
        if not passed:
            failed.append(name)
    if failed:
        sys.exit(f"unit_test: {len(failed)} failed: {' '.join(failed)}")


if __name__ == "__main__":
    main()
