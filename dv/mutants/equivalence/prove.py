#!/usr/bin/env python3
"""Prove a mutant equivalent to the original RTL: its invariant proofs with sby first, then eqy."""

import argparse
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
HERE = ROOT / "dv/mutants/equivalence"
sys.path.insert(0, str(ROOT / "dv/mutants"))
import run_mutants  # noqa: E402
from draw_mutants import read_table  # noqa: E402

# The eqy scripts read the mutated file from this copy
run_mutants.WORK = ROOT / "build/mutants_work"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mutant", help="row id in the mutant table, for example M27")
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_table()}
    row = rows[args.mutant]
    run_mutants.WORK.mkdir(parents=True, exist_ok=True)
    if run_mutants.make_copy(row) is None:
        sys.exit(f"{args.mutant}: line {row['line']} of {row['file']} no longer holds the old text")

    scripts = sorted(HERE.glob(f"{args.mutant}_*.sby")) + sorted(HERE.glob(f"{args.mutant}_*.eqy"))
    if not any(script.suffix == ".eqy" for script in scripts):
        sys.exit(f"{args.mutant}: no eqy script")

    # An assumption in an eqy script holds only if its sby proof passes, so a failure stops the run
    failed = 0
    for script in scripts:
        tool = ["sby"] if script.suffix == ".sby" else ["eqy", "-j", str(args.jobs)]
        workdir = run_mutants.WORK / args.mutant / f"{tool[0]}_{script.stem}"
        result = subprocess.run(tool + ["-f", "-d", str(workdir), str(script)], cwd=ROOT,
                                capture_output=True, text=True)
        passed = result.returncode == 0 and (workdir / "PASS").exists()
        print(f"{script.name}: {'PASS' if passed else 'FAIL'}")
        if not passed:
            failed += 1
            print(result.stdout[-4000:] + result.stderr[-2000:])
            break
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
