#!/usr/bin/env python3
"""Build every unit testbench with Verilator, run its tests and summarize."""

import argparse
import filecmp
import json
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
UNITS = ["top", "slice", "slice_smoke", "l2mem", "l1", "xbar", "ctrl", "amo"]
WATCH_SECONDS = 900

# c++ optimisation of each testbench build
# Testbenches whose tests are all short are compiled at -O0, the rest at -O1
# in place of Verilator's default -Os, whose top-level build takes over twenty
# CPU minutes.
OPTIMISE = {
    "top": "-O1",
    "slice": "-O1",
    "slice_smoke": "-O0",
    "l2mem": "-O1",
    "l1": "-O1",
    "xbar": "-O0",
    "ctrl": "-O0",
    "amo": "-O0",
}
BUILD_SLOTS = {"top": 4}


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


def timed(cmd, log, timeout=None, append=False):
    """Run cmd with output to log; return exit code, wall seconds and cpu seconds."""
    start = time.monotonic()
    with open(log, "a" if append else "w") as out:
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
        expired = threading.Event()

        def kill():
            expired.set()
            os.killpg(proc.pid, signal.SIGKILL)

        timer = threading.Timer(timeout, kill) if timeout else None
        if timer:
            timer.start()
        _, status, usage = os.wait4(proc.pid, 0)
        if timer:
            timer.cancel()
    code = None if expired.is_set() else os.waitstatus_to_exitcode(status)
    return code, time.monotonic() - start, usage.ru_utime + usage.ru_stime


def signature(cmd, make_flags):
    """Everything that decides the object files of a build, apart from the sources."""
    tools = subprocess.run(["verilator", "--version"], capture_output=True, text=True).stdout
    tools += subprocess.run(["c++", "--version"], capture_output=True, text=True).stdout
    words = [w for i, w in enumerate(cmd) if "-Mdir" not in cmd[max(i - 1, 0):i + 1]
             and "-j" not in cmd[max(i - 1, 0):i + 1]]
    return json.dumps({"tools": tools, "command": words, "make": make_flags}, indent=1) + "\n"


def reuse_objects(base, build_dir):
    """Keep the objects of base whose sources came out of Verilator byte for byte the same.

    Verilator rewrites every output file, so make would recompile them all. An unchanged
    file gets back the time stamp of its twin in base, and the objects, dependency files
    and precompiled headers of base are copied next to it, so make compiles only what
    differs.
    """
    kept = 0
    for path in build_dir.iterdir():
        twin = base / path.name
        if path.suffix in (".cpp", ".h", ".mk", ".dat") and twin.is_file():
            if filecmp.cmp(path, twin, shallow=False):
                stamp = twin.stat()
                os.utime(path, ns=(stamp.st_atime_ns, stamp.st_mtime_ns))
                kept += path.suffix == ".cpp"
    for twin in base.iterdir():
        if twin.suffix in (".o", ".d", ".gch") and not (build_dir / twin.name).exists():
            shutil.copy2(twin, build_dir / twin.name)
    return kept


def build(unit, build_dir, jobs, define=None, optimise=None, reuse=None):
    level = optimise or OPTIMISE.get(unit, "-O1")
    cmd = ["verilator", "--main", "--exe", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
           "-Wno-style", "-O2", "-j", str(jobs), "+incdir+rtl/include",
           "--x-assign", "unique", "--x-initial", "unique",
           "--output-groups", "0",
           "-f", "rtl/wbl.f", "-f", f"dv/{unit}/files.f", "--top-module", f"tb_{unit}",
           "-Mdir", str(build_dir)]
    make_flags = [f"OPT_FAST={level}", "OPT_SLOW=-O0", f"OPT_GLOBAL={level}"]
    if define:
        cmd.append(f"+define+{define}")
        if define == "WBL_ASAP7_MACROS":
            cmd += ["-f", "rtl/lib/asap7.f"]
    log = build_dir.parent / f"{build_dir.name}_build.log"
    build_dir.parent.mkdir(parents=True, exist_ok=True)
    stamp = signature(cmd, make_flags)

    # an earlier build of the same signature lends its objects
    previous = build_dir.parent / f"{build_dir.name}.previous"
    shutil.rmtree(previous, ignore_errors=True)
    if build_dir.exists():
        build_dir.rename(previous)
    candidates = [d for d in (reuse, previous) if d]
    base = next((d for d in candidates if (d / "wbl_build.json").is_file()
                 and (d / "wbl_build.json").read_text() == stamp), None)

    code, wall, cpu = timed(cmd, log)
    if code == 0:
        kept = reuse_objects(base, build_dir) if base else 0
        make = ["make", "-C", str(build_dir), "-f", f"Vtb_{unit}.mk", "-j", str(jobs),
                *make_flags, "-f", str(ROOT / "dv/common/testbench.mk"), f"Vtb_{unit}"]
        with open(log, "a") as out:
            out.write(f"reused {kept} compiled files of {base}\n" if base else "")
        code, make_wall, make_cpu = timed(make, log, append=True)
        wall += make_wall
        cpu += make_cpu
    if code == 0:
        (build_dir / "wbl_build.json").write_text(stamp)
    shutil.rmtree(previous, ignore_errors=True)
    return code == 0, log, wall, cpu


def prepare(unit, build_root):
    generator = ROOT / "dv" / unit / "gen_vectors.py"
    if unit == "top":
        generator = ROOT / "dv" / "amo" / "gen_vectors.py"
    if not generator.exists():
        return True
    result = subprocess.run([sys.executable, str(generator), str(build_root / f"{unit}_vectors")],
                            cwd=ROOT)
    return result.returncode == 0


def run_one(unit, build_dir, name, args, seed, seconds):
    exe = build_dir / f"Vtb_{unit}"
    args = [a.replace("{build}", str(build_dir.parent)) for a in args]
    cmd = [str(exe), f"+test={name}", f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
           *args]
    log = build_dir.parent / f"{unit}_{name}.log"
    code, wall, cpu = timed(cmd, log, seconds)
    text = log.read_text(errors="replace")
    passed = code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    figures = re.findall(r"^FIGURE\s+(\S+)\s+(\S+)", text, re.M)
    return passed, code, log, figures, wall, cpu


class Pool:
    """Run jobs of a given slot count on at most `slots` slots, highest priority first."""

    def __init__(self, slots):
        self.slots = slots
        self.free = slots
        self.queue = []
        self.running = 0
        self.order = 0
        self.cond = threading.Condition()

    def submit(self, priority, cost, work):
        with self.cond:
            self.queue.append((priority, self.order, min(cost, self.slots), work))
            self.order += 1
            self.queue.sort(key=lambda job: (job[0], job[1]))
            self.cond.notify_all()

    def _run(self, cost, work):
        try:
            work()
        finally:
            with self.cond:
                self.free += cost
                self.running -= 1
                self.cond.notify_all()

    def wait(self):
        with self.cond:
            while self.queue or self.running:
                # the first job that fits, so that a wide build waiting for slots leaves the
                # free ones to narrower jobs behind it
                fits = [i for i, job in enumerate(self.queue) if job[2] <= self.free]
                if fits:
                    _, _, cost, work = self.queue.pop(fits[0])
                    self.free -= cost
                    self.running += 1
                    threading.Thread(target=self._run, args=(cost, work), daemon=True).start()
                else:
                    self.cond.wait()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--units", default=",".join(UNITS))
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--define", default=None)
    parser.add_argument("--only", default=None, help="run one test, unit/name")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=WATCH_SECONDS,
                        help="wall-clock limit of one test in seconds")
    parser.add_argument("--optimise", default=None,
                        help="c++ optimisation of every build, for example -O0")
    parser.add_argument("--reuse", default=None,
                        help="folder of earlier builds whose unchanged objects are kept")
    parser.add_argument("--step", action="append", default=[],
                        help="another check run on the same slots, name:slots=command")
    opts = parser.parse_args()
    started = time.monotonic()

    known = read_known(ROOT / "dv" / "known_failures.txt")
    requested = opts.units.split(",")
    units = [u for u in UNITS if u in requested] + [u for u in requested if u not in UNITS]
    units = [u for u in units if (ROOT / "dv" / u / "tests.txt").exists()]
    if opts.only:
        units = [opts.only.split("/")[0]]
    missing = [u for u in requested if u not in units and not opts.only]
    build_root = ROOT / opts.build
    durations_path = build_root / "durations.json"
    durations = json.loads(durations_path.read_text()) if durations_path.exists() else {}
    jobs = max(1, opts.jobs)

    lock = threading.Lock()
    pool = Pool(jobs)
    tally = {"passed": 0, "failed": 0, "known": 0}
    problems = []
    figures = []
    test_cpu = [0.0]
    cpu_total = {"build": 0.0, "test": 0.0, "step": 0.0}
    measured = {}

    def record(key, ok, code, log, figs, wall, cpu):
        with lock:
            figures.extend((key, f, v) for f, v in figs)
            test_cpu[0] += cpu
            cpu_total["test"] += cpu
            measured[key] = round(wall, 1)
            stamp = f"[{wall:.0f} s, cpu {cpu:.0f} s]"
            if code is None:
                print(f"TIMEOUT {key} after {wall:.0f} s (see {log})", flush=True)
            if ok:
                tally["passed"] += 1
                note = " (listed as known failure: remove it from the list)" if key in known else ""
                print(f"PASS {key} {stamp}{note}", flush=True)
            elif key in known:
                tally["known"] += 1
                print(f"KNOWN-FAIL {key} (exit {code}, {log}) {stamp}: {known[key]}", flush=True)
            else:
                tally["failed"] += 1
                problems.append(key)
                print(f"FAIL {key} (exit {code}, see {log}) {stamp}", flush=True)

    def build_unit(rank, unit, slots):
        build_dir = build_root / unit
        reuse = pathlib.Path(opts.reuse).resolve() / unit if opts.reuse else None
        ok, log, wall, cpu = build(unit, build_dir, slots, opts.define, opts.optimise, reuse)
        ok = ok and prepare(unit, build_root)
        tests = read_tests(unit)
        if opts.only:
            tests = [t for t in tests if f"{unit}/{t[0]}" == opts.only]
        with lock:
            cpu_total["build"] += cpu
            print(f"build {unit}: {wall:.0f} s, cpu {cpu:.0f} s", flush=True)
        if not ok:
            with lock:
                print(f"BUILD FAILED {unit} (see {log})", flush=True)
                for name, _ in tests:
                    key = f"{unit}/{name}"
                    if key in known:
                        tally["known"] += 1
                        print(f"KNOWN-FAIL {key}: build failed; {known[key]}")
                    else:
                        tally["failed"] += 1
                        problems.append(key)
            return
        # longest known test first, so that it does not finish last
        for order, (name, args) in enumerate(tests):
            key = f"{unit}/{name}"
            priority = (1, -durations.get(key, 0.0), rank, order)

            def work(name=name, args=args, key=key):
                record(key, *run_one(unit, build_dir, name, args, opts.seed, opts.timeout))

            pool.submit(priority, 1, work)

    def run_step(name, command):
        log = build_root / f"step_{name}.log"
        build_root.mkdir(parents=True, exist_ok=True)
        code, wall, cpu = timed(["bash", "-c", command], log)
        with lock:
            cpu_total["step"] += cpu
            if code == 0:
                print(f"step {name}: {wall:.0f} s, cpu {cpu:.0f} s", flush=True)
            else:
                tally["failed"] += 1
                problems.append(name)
                tail = log.read_text(errors="replace").splitlines()[-20:]
                print("\n".join(tail))
                print(f"STEP FAILED {name} (exit {code}, see {log}) [{wall:.0f} s, cpu {cpu:.0f} s]",
                      flush=True)

    # the top-level build first, because its tests end the run, then the other checks
    for rank, unit in enumerate(units):
        slots = min(jobs, BUILD_SLOTS.get(unit, 2))
        pool.submit((0, rank), slots, lambda r=rank, u=unit, s=slots: build_unit(r, u, s))
    for order, spec in enumerate(opts.step):
        name, _, command = spec.partition("=")
        name, _, slots = name.partition(":")
        priority = (0, 0.5 + order / len(opts.step))
        pool.submit(priority, int(slots or 1), lambda n=name, c=command: run_step(n, c))
    pool.wait()

    build_root.mkdir(parents=True, exist_ok=True)
    if not opts.only:
        durations.update(measured)
        durations_path.write_text(json.dumps(durations, indent=1, sort_keys=True) + "\n")
    with open(build_root / "figures.txt", "w") as out:
        for key, name, value in sorted(figures):
            out.write(f"{name} {value} {key}\n")
            print(f"FIGURE {name} {value} ({key})")
    for unit in missing:
        print(f"no testbench: {unit}")
    total = sum(cpu_total.values())
    print(f"tests: {time.monotonic() - started:.0f} s, test cpu {test_cpu[0]:.0f} s")
    print(f"cpu: builds {cpu_total['build']:.0f} s, tests {cpu_total['test']:.0f} s, "
          f"other steps {cpu_total['step']:.0f} s, total {total:.0f} s "
          f"({total / 2:.0f} s on two cores at best)")
    print(f"known failures: {tally['known']}")
    print(f"{tally['passed']} passed, {tally['failed']} failed")
    return 1 if tally["failed"] or tally["passed"] == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
