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
# wall seconds of every test and mutant row in a full run, so that the longest start first
SECONDS_PATH = ROOT / "scripts" / "test_seconds.json"
UNITS = ["top", "slice", "slice_smoke", "l2mem", "l1", "xbar", "ctrl", "amo"]
WATCH_SECONDS = 900
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "dv/common/coverage.vlt"]
# a hierarchical block's counters are freed by its wrapper's final block, and Verilator's own
# main writes the coverage after the final blocks, so coverage builds bring their own main
COVERAGE_MAIN = ROOT / "dv" / "common" / "tb_main.cpp"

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
# slots of each build, never more than half the pool so that the other builds, lint and
# elaboration go on beside it
BUILD_SLOTS = {"top": 4}

# modules replicated under a testbench that are verilated and compiled once, as hierarchical
# blocks, each with the file list of the checkers bound inside it
BLOCKS = {"top": {"wbl_l1": "dv/top/l1_block.f"}}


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


def signature(commands, make_flags, build_dir):
    """Everything that decides the object files of a build, apart from the sources."""
    tools = subprocess.run(["verilator", "--version"], capture_output=True, text=True).stdout
    tools += subprocess.run(["c++", "--version"], capture_output=True, text=True).stdout
    words = []
    for cmd in commands:
        words.append([w.replace(str(build_dir), "{build}").replace(str(ROOT), "{root}")
                      for i, w in enumerate(cmd)
                      if "-Mdir" not in cmd[max(i - 1, 0):i + 1]
                      and "-j" not in cmd[max(i - 1, 0):i + 1]])
    return json.dumps({"tools": tools, "commands": words, "make": make_flags}, indent=1) + "\n"


def reuse_objects(base, build_dir):
    """Keep the objects of base whose sources came out of Verilator byte for byte the same.

    Verilator rewrites every output file, so make would recompile them all. An unchanged
    file gets back the time stamp of its twin in base, and the objects, dependency files
    and precompiled headers of base are copied next to it, so make compiles only what
    differs. The folder of each hierarchical block is treated the same way. Makefiles keep
    their new stamps, because the hierarchical makefile verilates again whatever is older
    than its sources.
    """
    kept = 0
    for path in build_dir.iterdir():
        twin = base / path.name
        if path.is_dir() and twin.is_dir():
            kept += reuse_objects(twin, path)
        elif path.suffix in (".cpp", ".h") and twin.is_file():
            if filecmp.cmp(path, twin, shallow=False):
                stamp = twin.stat()
                os.utime(path, ns=(stamp.st_atime_ns, stamp.st_mtime_ns))
                kept += path.suffix == ".cpp"
    for twin in base.iterdir():
        if twin.suffix in (".o", ".d", ".gch", ".a") and not (build_dir / twin.name).exists():
            shutil.copy2(twin, build_dir / twin.name)

    # an object whose dependency list names a file this build no longer has is dropped with
    # its list, or make stops on the missing header instead of compiling it again
    for listing in list(build_dir.glob("*.d")):
        words = listing.read_text(errors="replace").replace("\\\n", " ").split()
        needed = [w for w in words if not w.endswith(":") and w.endswith((".h", ".cpp"))]
        if any(not (build_dir / w).exists() and not pathlib.Path(w).exists() for w in needed):
            listing.unlink()
            for product in (listing.with_suffix(".o"), listing.with_suffix(".gch")):
                product.unlink(missing_ok=True)
    return kept


def verilate(unit, build_dir, jobs, define=None, optimise=None, reuse=None, coverage=False):
    """Verilate a testbench into a fresh build_dir; return what compile() needs."""
    level = optimise or OPTIMISE.get(unit, "-O1")

    # Verilator's gate optimisation is left off: it took 320 of the 552 s of the top-level
    # verilation and made the slice testbench's simulation no faster
    options = ["--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-O2",
               "-fno-gate", "-j", str(jobs), "+incdir+rtl/include", "--x-assign", "unique",
               "--x-initial", "unique", "--output-groups", "0"]
    if coverage:
        options += COVERAGE_FLAGS
    sources = ["-f", "rtl/wbl.f"]
    if define:
        sources.append(f"+define+{define}")
        if define == "WBL_ASAP7_MACROS":
            sources += ["-f", "rtl/lib/asap7.f"]

    # each block is verilated on its own with its checkers, and the testbench sees its wrapper
    blocks = BLOCKS.get(unit, {})
    commands = []
    for module, listing in blocks.items():
        commands.append(["verilator", "--cc", *options, *sources, "-f", listing,
                         "--prefix", f"V{module}", "--mod-prefix", f"V{module}",
                         "--top-module-encoded", module, "--lib-create", module,
                         "--hierarchical-child", "1", "--hierarchical-block", f"{module},{module}",
                         "-Mdir", str(build_dir / f"V{module}")])
    wrappers = [str(build_dir / f"V{module}" / f"{module}.sv") for module in blocks]
    marks = [word for module in blocks for word in ("--hierarchical-block", f"{module},{module}")]
    main = ["--main"]
    if coverage:
        main = ["--cc", str(COVERAGE_MAIN), "-CFLAGS", f"-DWBL_MODEL=Vtb_{unit}"]
    commands.append(["verilator", *main, "--exe", *options, *wrappers, *sources,
                     "-f", f"dv/{unit}/files.f", *marks, "--top-module", f"tb_{unit}",
                     "-Mdir", str(build_dir)])
    make_flags = [f"OPT_FAST={level}", "OPT_SLOW=-O0", f"OPT_GLOBAL={level}"]
    log = build_dir.parent / f"{build_dir.name}_build.log"
    build_dir.parent.mkdir(parents=True, exist_ok=True)
    stamp = signature(commands, make_flags, build_dir)

    # an earlier build of the same signature lends its objects
    previous = build_dir.parent / f"{build_dir.name}.previous"
    shutil.rmtree(previous, ignore_errors=True)
    if build_dir.exists():
        build_dir.rename(previous)
    candidates = [d for d in (reuse, previous) if d]
    base = next((d for d in candidates if (d / "wbl_build.json").is_file()
                 and (d / "wbl_build.json").read_text() == stamp), None)

    build_dir.mkdir()
    code, wall, cpu = 0, 0.0, 0.0
    open(log, "w").close()
    for cmd in commands:
        if code == 0:
            code, step_wall, step_cpu = timed(cmd, log, append=True)
            wall += step_wall
            cpu += step_cpu
    if code == 0 and blocks:
        write_block_rules(unit, build_dir, blocks)
    return {"unit": unit, "code": code, "log": log, "times": {"verilate": (wall, cpu)},
            "base": base, "stamp": stamp, "flags": make_flags, "previous": previous}


def compile_build(build_dir, jobs, state):
    """Compile a verilated testbench on jobs slots; return success, log and times."""
    unit, code, log, times = state["unit"], state["code"], state["log"], state["times"]
    base = state["base"]
    times["c++"] = (0.0, 0.0)
    if code == 0:
        kept = reuse_objects(base, build_dir) if base else 0

        largest_first(build_dir / f"Vtb_{unit}_classes.mk")
        make = ["make", "-C", str(build_dir), "-f", f"Vtb_{unit}.mk", "-j", str(jobs),
                *state["flags"], "-f", str(ROOT / "dv/common/testbench.mk"), f"Vtb_{unit}"]
        with open(log, "a") as out:
            out.write(f"reused {kept} compiled files of {base}\n" if base else "")
        code, make_wall, make_cpu = timed(make, log, append=True)
        times["c++"] = (make_wall, make_cpu)
    if code == 0:
        (build_dir / "wbl_build.json").write_text(state["stamp"])
    shutil.rmtree(state["previous"], ignore_errors=True)
    return code == 0, log, times


def largest_first(classes):
    """Sort the class lists of a verilated makefile by the size of their files, largest first.

    make starts the objects in the order of these lists, so no large file is left compiling
    alone at the end. Naming the largest objects as goals did not do this: make left the goals
    that waited for the precompiled header until every other object was built.
    """
    folder = classes.parent

    def size(name):
        path = folder / f"{name}.cpp"
        return path.stat().st_size if path.exists() else 0

    def sort_block(match):
        names = re.findall(r"^  (\S+) \\$", match.group(2), re.M)
        names.sort(key=lambda name: -size(name))
        return match.group(1) + "".join(f"  {name} \\\n" for name in names)

    text = re.sub(r"^(VM_CLASSES_\w+ \+= \\\n)((?:  \S+ \\\n)+)", sort_block,
                  classes.read_text(), flags=re.M)
    classes.write_text(text)


def write_block_rules(unit, build_dir, blocks):
    """The makefile that the testbench's makefile includes for its hierarchical blocks.

    Verilator writes it only when it runs the blocks itself, which it cannot do here because
    the blocks' checkers must stay out of the testbench's own verilation.
    """
    libraries = [f"V{module}/lib{module}.a" for module in blocks]
    lines = ["VM_HIER_LIBS := " + " ".join(libraries), "", ".PHONY: blocks_always"]
    for module, library in zip(blocks, libraries):
        lines += [f"{library}: blocks_always",
                  f"\t$(MAKE) -C V{module} -f V{module}.mk VM_PREFIX=V{module} lib{module}.a"]
    (build_dir / f"Vtb_{unit}_hier.mk").write_text("\n".join(lines) + "\n")


def prepare(unit, build_root):
    generator = ROOT / "dv" / unit / "gen_vectors.py"
    if unit == "top":
        generator = ROOT / "dv" / "amo" / "gen_vectors.py"
    if not generator.exists():
        return True
    result = subprocess.run([sys.executable, str(generator), str(build_root / f"{unit}_vectors")],
                            cwd=ROOT)
    return result.returncode == 0


def run_one(unit, build_dir, name, args, seed, seconds, coverage=False):
    exe = build_dir / f"Vtb_{unit}"
    args = [a.replace("{build}", str(build_dir.parent)) for a in args]
    cmd = [str(exe), f"+test={name}", f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
           *args]
    if coverage:
        data = build_dir.parent / "coverage" / f"{unit}_{name}.dat"
        data.parent.mkdir(exist_ok=True)
        data.unlink(missing_ok=True)
        cmd.append(f"+verilator+coverage+file+{data}")
    log = build_dir.parent / f"{unit}_{name}.log"
    code, wall, cpu = timed(cmd, log, seconds)
    text = log.read_text(errors="replace")
    passed = code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    figures = re.findall(r"^FIGURE\s+(\S+)\s+(\S+)", text, re.M)
    return passed, code, log, figures, wall, cpu


class Pool:
    """Run jobs of a given slot count on at most `slots` slots, in priority order."""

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
                # No job passes the first one, because a stream of one-slot tests would
                # otherwise keep a two-slot build waiting until they all end. A slot left free
                # for a wide job is taken again at the next end of a job.
                if self.queue and self.queue[0][2] <= self.free:
                    _, _, cost, work = self.queue.pop(0)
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
    parser.add_argument("--mutants", action="store_true",
                        help="also run the CI rows of the mutant table, each once its unit is built")
    parser.add_argument("--coverage", action="store_true",
                        default=os.environ.get("WBL_COVERAGE") == "1",
                        help="build with line and user coverage and report it after the tests")
    parser.add_argument("--dry-run", type=float, default=None, metavar="SCALE",
                        help="schedule every job with its time from the durations in place of "
                             "running it, each taking SCALE of its seconds, and print the wall "
                             "time the schedule would take")
    parser.add_argument("--times", default=None,
                        help="seconds of every job for the dry run, as in the durations files; "
                             "the durations that order the jobs by default")
    opts = parser.parse_args()

    # the mutant rows' runs inherit the coverage build, or they could not keep its objects
    if opts.coverage:
        os.environ["WBL_COVERAGE"] = "1"
    started = time.monotonic()
    dry = opts.dry_run

    known = read_known(ROOT / "dv" / "known_failures.txt")
    requested = opts.units.split(",")
    units = [u for u in UNITS if u in requested] + [u for u in requested if u not in UNITS]
    units = [u for u in units if (ROOT / "dv" / u / "tests.txt").exists()]
    if opts.only:
        units = [opts.only.split("/")[0]]
    missing = [u for u in requested if u not in units and not opts.only]
    build_root = ROOT / opts.build
    durations_path = build_root / "durations.json"
    durations = json.loads(SECONDS_PATH.read_text()) if SECONDS_PATH.exists() else {}
    if durations_path.exists():
        durations.update(json.loads(durations_path.read_text()))
    jobs = max(1, opts.jobs)

    lock = threading.Lock()
    pool = Pool(jobs)
    tally = {"passed": 0, "failed": 0, "known": 0, "killed": 0}
    problems = []
    passed = []
    figures = []
    test_cpu = [0.0]
    cpu_total = {"build": 0.0, "test": 0.0, "step": 0.0, "mutant": 0.0}
    mutant_rows = {}
    if opts.mutants:
        sys.path.insert(0, str(ROOT / "scripts"))
        import mutants
        for row in mutants.ci_rows():
            if row["test"].split("/")[0] in units:
                mutant_rows.setdefault(row["test"].split("/")[0], []).append(row)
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
                passed.append(key)
                note = " (listed as known failure: remove it from the list)" if key in known else ""
                print(f"PASS {key} {stamp}{note}", flush=True)
            elif key in known:
                tally["known"] += 1
                print(f"KNOWN-FAIL {key} (exit {code}, {log}) {stamp}: {known[key]}", flush=True)
            else:
                tally["failed"] += 1
                problems.append(key)
                print(f"FAIL {key} (exit {code}, see {log}) {stamp}", flush=True)

    def now():
        return (time.monotonic() - started) / (dry or 1.0)

    dry_times = json.loads(pathlib.Path(opts.times).read_text()) if opts.times else durations

    def pretend(key):
        seconds = dry_times.get(key, 0.0)
        time.sleep(seconds * dry)
        return seconds

    def build_unit(rank, unit, slots):
        build_dir = build_root / unit
        key = f"build/{unit}"
        if dry:
            ok, log, seconds = True, None, pretend(key)
            times = {"c++": (seconds, seconds * slots)}
        else:
            reuse = pathlib.Path(opts.reuse).resolve() / unit if opts.reuse else None
            state = verilate(unit, build_dir, slots, opts.define, opts.optimise, reuse,
                             opts.coverage)
            ok, log, times = compile_build(build_dir, slots, state)
            ok = ok and prepare(unit, build_root)
        tests = read_tests(unit)
        if opts.only:
            tests = [t for t in tests if f"{unit}/{t[0]}" == opts.only]
        wall = sum(w for w, _ in times.values())
        cpu = sum(c for _, c in times.values())
        parts = ", ".join(f"{name} {w:.0f} s" for name, (w, _) in times.items())
        with lock:
            cpu_total["build"] += cpu
            measured[key] = round(wall, 1)
            print(f"build {unit}: {wall:.0f} s ({parts}), cpu {cpu:.0f} s, "
                  f"done at {now():.0f} s", flush=True)
        rows = mutant_rows.get(unit, [])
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
                for row in rows:
                    tally["failed"] += 1
                    problems.append(f"mutant/{row['id']}")
                    print(f"mutant {row['id']} not run: build failed")
            return
        # longest known test first, so that it does not finish last
        for order, (name, args) in enumerate(tests):
            key = f"{unit}/{name}"
            priority = (-durations.get(key, 0.0), rank, order)

            def work(name=name, args=args, key=key):
                if dry:
                    seconds = pretend(key)
                    record(key, True, 0, None, [], seconds, seconds)
                    return
                record(key, *run_one(unit, build_dir, name, args, opts.seed, opts.timeout,
                                     opts.coverage))

            pool.submit(priority, 1, work)

        # a mutant row builds on the objects of its unit's build
        for row in rows:
            key = f"mutant/{row['id']}"
            priority = (-durations.get(key, 0.0), rank, len(tests))
            pool.submit(priority, 1, lambda row=row, key=key: run_mutant(row, key))

    def run_mutant(row, key):
        if dry:
            seconds = pretend(key)
            verdict, line, wall, cpu = "killed", None, seconds, seconds
        else:
            verdict, line, wall, cpu = mutants.run_row(row, "auto", mutants.ROW_SECONDS,
                                                       build_root)
        with lock:
            cpu_total["mutant"] += cpu
            measured[key] = round(wall, 1)
            where = f"{row['file']}:{line or row['line']}"
            print(f"mutant {row['id']} {where} {verdict} [{wall:.0f} s, cpu {cpu:.0f} s]", flush=True)
            if verdict == "killed":
                tally["killed"] += 1
            else:
                tally["failed"] += 1
                problems.append(key)

    def run_step(name, command, echo=False):
        log = build_root / f"step_{name}.log"
        build_root.mkdir(parents=True, exist_ok=True)
        if dry:
            wall = pretend(f"step/{name}")
            code, cpu = 0, wall
            log.write_text("")
        else:
            code, wall, cpu = timed(["bash", "-c", command], log)
        with lock:
            cpu_total["step"] += cpu
            measured[f"step/{name}"] = round(wall, 1)
            if echo:
                print(log.read_text(errors="replace"), end="", flush=True)
            if code == 0:
                print(f"step {name}: {wall:.0f} s, cpu {cpu:.0f} s", flush=True)
            elif name in known:
                tally["known"] += 1
                print(f"KNOWN-FAIL {name} (exit {code}, see {log}) [{wall:.0f} s]: {known[name]}",
                      flush=True)
            else:
                tally["failed"] += 1
                problems.append(name)
                tail = log.read_text(errors="replace").splitlines()[-20:]
                print("" if echo else "\n".join(tail))
                print(f"STEP FAILED {name} (exit {code}, see {log}) [{wall:.0f} s, cpu {cpu:.0f} s]",
                      flush=True)

    # Every job goes in order of the longest chain of work it starts: a build with its own time
    # and that of its longest test or mutant row after it, any other job with its own time. The
    # top-level build comes first, because its tests end the run.
    def chain(unit):
        after = [f"{unit}/{name}" for name, _ in read_tests(unit)]
        after += [f"mutant/{row['id']}" for row in mutant_rows.get(unit, [])]
        return durations.get(f"build/{unit}", 0.0) + max([durations.get(key, 0.0)
                                                         for key in after] or [0.0])

    for rank, unit in enumerate(units):
        slots = max(1, min(jobs // 2, BUILD_SLOTS.get(unit, 1)))
        first = (-float("inf"),) if unit == "top" else ()
        pool.submit((*first, -chain(unit), rank), slots,
                    lambda r=rank, u=unit, s=slots: build_unit(r, u, s))
    for order, spec in enumerate(opts.step):
        name, _, command = spec.partition("=")
        name, _, slots = name.partition(":")
        priority = (-durations.get(f"step/{name}", 0.0), len(units), order)
        pool.submit(priority, int(slots or 1), lambda n=name, c=command: run_step(n, c))
    if opts.coverage and not opts.only:
        shutil.rmtree(build_root / "coverage", ignore_errors=True)
    pool.wait()

    # coverage is merged once every test has written its data, and every passed test must have
    if opts.coverage and not opts.only:
        data = [str(build_root / "coverage" / (key.replace("/", "_") + ".dat")) for key in passed]
        run_step("coverage", " ".join([sys.executable, "scripts/coverage.py", *sorted(data)]), True)

    build_root.mkdir(parents=True, exist_ok=True)
    if dry:
        print(f"dry run: the schedule takes {now():.0f} s")
    elif not opts.only:
        durations.update(measured)
        durations_path.write_text(json.dumps(durations, indent=1, sort_keys=True) + "\n")
    with open(build_root / "figures.txt", "w") as out:
        for key, name, value in sorted(figures):
            out.write(f"{name} {value} {key}\n")
            print(f"FIGURE {name} {value} ({key})")
    for unit in missing:
        print(f"no testbench: {unit}")
    total = sum(cpu_total.values())
    print(f"tests: {now():.0f} s, test cpu {test_cpu[0]:.0f} s")
    print(f"cpu: builds {cpu_total['build']:.0f} s, tests {cpu_total['test']:.0f} s, "
          f"other steps {cpu_total['step']:.0f} s, mutants {cpu_total['mutant']:.0f} s, "
          f"total {total:.0f} s ({total / 2:.0f} s on two cores at best)")
    if mutant_rows:
        rows = sum(len(r) for r in mutant_rows.values())
        print(f"mutants: {tally['killed']} of {rows} killed")
    print(f"known failures: {tally['known']}")
    print(f"{tally['passed']} passed, {tally['failed']} failed")
    return 1 if tally["failed"] or tally["passed"] == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
