#!/usr/bin/env python3
"""Write a mutant row's file with the fault applied and the module renamed to <name>_mutant."""

import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "scripts"))
import mutants  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--id", required=True)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()
    rows = [r for r in mutants.read_table() if r["id"] == opts.id]
    if not rows:
        print(f"mutant_copy: no row {opts.id}")
        return 1
    row = rows[0]
    lines = (ROOT / row["file"]).read_text().splitlines()
    index, problem = mutants.place(lines, row)
    if index is None:
        print(f"mutant_copy: row {opts.id} in {row['file']}: {problem}")
        return 1
    lines[index] = lines[index].replace(row["old"], row["new"])
    name = pathlib.Path(row["file"]).stem
    text = re.sub(rf"^module {name}\b", f"module {name}_mutant", "\n".join(lines) + "\n", flags=re.M)
    out = pathlib.Path(opts.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(text)
    print(f"mutant_copy: row {opts.id} at {row['file']}:{index + 1} -> {out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
