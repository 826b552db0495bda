#!/usr/bin/env python3
"""Run every proof of dv/formal in parallel, each in its own folder, and summarize."""

import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
DONE = re.compile(r"\[(\S+)\] DONE \((\w+), rc=(\d+)\)")


def prove(script, out):
    folder = out / script.stem
    folder.mkdir(parents=True, exist_ok=True)
    log = folder / "sby.log"
    start = time.monotonic()
    with open(log, "w") as handle:
        code = subprocess.run(["sby", "-f", script.name, "--prefix", str(folder / script.stem)],
                              cwd=HERE, stdout=handle, stderr=subprocess.STDOUT).returncode
    return script.stem, code, log, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("names", nargs="*", help="proofs to run, all by default")
    opts = parser.parse_args()
    scripts = sorted(HERE.glob("*.sby"))
    if opts.names:
        scripts = [s for s in scripts if s.stem in opts.names]
    if not scripts:
        print("formal: no proofs found")
        return 1
    out = pathlib.Path(opts.out).resolve()
    failed = []
    with concurrent.futures.ThreadPoolExecutor(opts.jobs) as pool:
        jobs = [pool.submit(prove, script, out) for script in scripts]
        for job in concurrent.futures.as_completed(jobs):
            name, code, log, wall = job.result()
            text = log.read_text(errors="replace")
            tasks = DONE.findall(text)

            # an undecided or errored task fails even where sby was told to expect it
            bad = [t for t in tasks if t[1] in ("UNKNOWN", "ERROR", "TIMEOUT") or t[2] != "0"]
            for task, status, rc in tasks:
                print(f"formal {task.split('/')[-1]}: {status}{'' if rc == '0' else f' rc={rc}'}")
            if code != 0 or bad or not tasks:
                failed.append(name)
                print("\n".join(text.splitlines()[-15:]))
                print(f"formal {name}: FAILED (exit {code}, see {log}) [{wall:.0f} s]", flush=True)
            else:
                print(f"formal {name}: passed [{wall:.0f} s]", flush=True)
    print(f"formal: {len(scripts) - len(failed)} of {len(scripts)} proofs passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
