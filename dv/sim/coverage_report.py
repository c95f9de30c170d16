#!/usr/bin/env python3
"""Line and branch coverage per RTL unit from one or more simulator coverage files."""

import argparse
import collections
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TARGET = 90.0
HEADER = "# SystemC::Coverage"


def find_files(paths):
    files = []
    for path in map(pathlib.Path, paths):
        if path.is_dir():
            files += sorted(path.rglob("coverage.dat"))
        elif path.exists():
            files.append(path)
    return files


def readable(path):
    try:
        with open(path, errors="replace") as handle:
            return handle.readline().startswith(HEADER)
    except OSError:
        return False


def stale_source(path):
    """The first RTL file of this tree that changed after the coverage file was written, if any."""
    written = path.stat().st_mtime
    with open(path, errors="replace") as handle:
        sources = set(re.findall("\x01f\x02([^\x01']*)", handle.read()))
    for source in sorted(sources):
        file = pathlib.Path(source)
        if unit_of(source) is not None and file.exists() and file.stat().st_mtime > written:
            return source
    return None


def unit_of(source):
    """rtl/<unit>/... of this work tree gives the unit, rtl/<file> the top. Everything else, the testbench
    and copies of the RTL elsewhere (mutants), is left out."""
    try:
        parts = pathlib.Path(source).resolve().relative_to(ROOT / "rtl").parts
    except ValueError:
        return None
    return parts[0] if len(parts) > 1 else "top"


def parse_lines(text):
    """Per unit, {(file, line): hit} from the lcov form of the merged file."""
    lines = collections.defaultdict(dict)
    unit = source = None
    for row in text.splitlines():
        if row.startswith("SF:"):
            source = row[3:]
            unit = unit_of(source)
        elif unit is not None and row.startswith("DA:"):
            line, count = row[3:].split(",")[:2]
            key = (source, int(line))
            lines[unit][key] = lines[unit].get(key, False) or int(count) > 0
    return lines


def parse_branches(path):
    """Per unit, {(file, line, column, arm): hit} from the merged file itself.

    The hierarchy is left out of the key, so one branch arm counts once however many testbenches or
    instances reached it. The lcov form numbers the arms of each instance apart and would count them again.
    """
    branches = collections.defaultdict(dict)
    with open(path, errors="replace") as handle:
        for row in handle:
            if not row.startswith("C '"):
                continue
            key, _, count = row.rstrip().rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in key[3:].split("\x01") if "\x02" in item)
            if fields.get("t") != "branch":
                continue
            unit = unit_of(fields.get("f", ""))
            if unit is None:
                continue
            arm = (fields["f"], int(fields.get("l", 0)), fields.get("n"), fields.get("o"))
            branches[unit][arm] = branches[unit].get(arm, False) or int(count) > 0
    return branches


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def share(hit, total):
    figure = f"{percent(hit, total):6.1f}%" if total else "      -"
    return f"{hit:>8} of {total:<6}{figure}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("paths", nargs="*", default=[str(ROOT / "build")],
                        help="coverage files, or folders searched for coverage.dat (the build folder by default)")
    parser.add_argument("--merge", help="also write the merged coverage file here")
    args = parser.parse_args()

    files = find_files(args.paths)
    good = []
    for path in files:
        if not readable(path):
            print(f"skipped unreadable coverage file {path}")
            continue
        # a file from an older RTL counts lines that have moved since
        changed = stale_source(path)
        if changed:
            print(f"skipped coverage file {path}, older than {pathlib.Path(changed).relative_to(ROOT)}")
            continue
        good.append(path)
    if not good:
        print("no coverage file could be read")
        return 1

    with tempfile.TemporaryDirectory() as scratch:
        merged = pathlib.Path(args.merge) if args.merge else pathlib.Path(scratch) / "merged.dat"
        merged.parent.mkdir(parents=True, exist_ok=True)
        info = pathlib.Path(scratch) / "merged.info"
        inputs = [str(path) for path in good if path.resolve() != merged.resolve()]
        if not inputs:
            print("no coverage file could be read")
            return 1
        run = subprocess.run(["verilator_coverage", "--write", str(merged), *inputs], capture_output=True, text=True)
        if run.returncode == 0:
            run = subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)],
                                 capture_output=True, text=True)
        if run.returncode != 0:
            print(run.stdout + run.stderr)
            print("no coverage file could be read")
            return 1
        lines = parse_lines(info.read_text())
        branches = parse_branches(merged)

    print(f"{'unit':<18}{'lines':>20}{'branches':>22}")
    totals = [0, 0, 0, 0]
    for unit in sorted(set(lines) | set(branches)):
        line_hit, line_total = sum(lines[unit].values()), len(lines[unit])
        branch_hit, branch_total = sum(branches[unit].values()), len(branches[unit])
        totals = [a + b for a, b in zip(totals, (line_hit, line_total, branch_hit, branch_total))]
        print(f"rtl/{unit:<14}{share(line_hit, line_total)}{share(branch_hit, branch_total)}")
    print(f"all rtl from {len(inputs)} coverage files: lines {totals[0]} of {totals[1]} "
          f"({percent(totals[0], totals[1]):.1f}%), branches {totals[2]} of {totals[3]} "
          f"({percent(totals[2], totals[3]):.1f}%), target {TARGET:.0f}%")
    return 0


if __name__ == "__main__":
    sys.exit(main())
