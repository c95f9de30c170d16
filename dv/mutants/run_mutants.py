#!/usr/bin/env python3
"""Apply each planted fault of the mutant table to a copy of the repository and run its test.

A mutant is killed only when its test fails (a failed check or the testbench's cycle watchdog).
A build error or a wall-clock time-out is no kill and is reported as such. Rows whose unit is
not listed in dv/mutants/enabled_units.txt are not run and are reported as waiting. The sby
proofs that a waiver rests on (dv/mutants/equivalence/<id>_*.sby) run alongside, and a proof that
fails, times out or cannot start fails the target.
"""

import argparse
import concurrent.futures
import os
import re
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv/mutants"))
from draw_mutants import read_table  # noqa: E402

WORK = ROOT / "build/mutants"
EQUIVALENCE = ROOT / "dv/mutants/equivalence"


def enabled_units():
    path = ROOT / "dv/mutants/enabled_units.txt"
    units = set()
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            units.add(line)
    return units


def make_copy(row):
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return None
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return copy


def run_one(row, timeout):
    copy = make_copy(row)
    if copy is None:
        return row["id"], "line-gone", ""
    try:
        result = subprocess.run(["make", "-C", str(copy), row["test"], "SCV_COVERAGE=0"], capture_output=True,
                                text=True, timeout=timeout, env={**os.environ, "SCV_COVERAGE": "0"})
    except subprocess.TimeoutExpired:
        return row["id"], "timeout-no-kill", ""
    log = result.stdout + result.stderr
    (WORK / f"{row['id']}.log").write_text(log)
    if result.returncode == 0:
        return row["id"], "survived", ""
    if "build failed" in log:
        return row["id"], "build-error-no-kill", ""
    # A kill needs a failed test, an assertion or the cycle watchdog inside the simulation
    failed_counts = [int(count) for count in re.findall(r"(\d+) failed", log)]
    if any(failed_counts) or "simulation ended without results" in log:
        return row["id"], "killed", ""
    return row["id"], "no-result", ""


def waiver_proofs(rows):
    return [(row["id"], script) for row in rows if row["status"] == "waived"
            for script in sorted(EQUIVALENCE.glob(f"{row['id']}_*.sby"))]


def run_proof(mutant, script, timeout):
    if shutil.which("sby") is None:
        return mutant, script.name, "cannot run, sby not found"
    workdir = WORK / "proofs" / script.stem
    try:
        result = subprocess.run(["sby", "-f", "-d", str(workdir), str(script)], cwd=ROOT,
                                capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return mutant, script.name, f"no answer within {timeout} s"
    (WORK / f"{script.stem}.log").write_text(result.stdout + result.stderr)
    # sby leaves a PASS file only when every task of the script passed
    if result.returncode == 0 and (workdir / "PASS").exists():
        return mutant, script.name, "PASS"
    status = [name for name in ("FAIL", "UNKNOWN", "TIMEOUT", "ERROR") if (workdir / name).exists()]
    return mutant, script.name, status[0] if status else f"no result, exit {result.returncode}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--proof-timeout", type=int, default=2400)
    args = parser.parse_args()

    WORK.mkdir(parents=True, exist_ok=True)
    units = enabled_units()
    rows = read_table()
    active = [row for row in rows if row["unit"] in units and row["status"] not in ("waived", "equivalent")]
    waiting = [row for row in rows if row["unit"] not in units]
    proofs = waiver_proofs(rows)
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # The proofs are the longest jobs, so they start first
        proof_jobs = [pool.submit(run_proof, mutant, script, args.proof_timeout) for mutant, script in proofs]
        for mutant, outcome, _ in pool.map(lambda row: run_one(row, args.timeout), active):
            results[mutant] = outcome
        proof_results = [job.result() for job in proof_jobs]

    killed = sum(outcome == "killed" for outcome in results.values())
    for row in rows:
        outcome = results.get(row["id"], "waiting" if row in waiting else row["status"])
        print(f"{row['id']}\t{row['unit']}\t{row['kind']}\t{outcome}")
    failed = len(results) - killed
    proof_failed = 0
    for mutant, name, outcome in proof_results:
        print(f"{name}, behind the waiver of {mutant}: {outcome}")
        proof_failed += outcome != "PASS"
    print(f"mutants: {killed} passed, {failed} failed; waiver proofs: {len(proof_results) - proof_failed} passed, "
          f"{proof_failed} failed")
    sys.exit(1 if failed or proof_failed else 0)


if __name__ == "__main__":
    main()
