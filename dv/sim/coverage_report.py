#!/usr/bin/env python3
"""Line and branch coverage per RTL unit and the test plan's cover points from simulator coverage files."""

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
COVER_FILES = ROOT / "dv/checkers"
COVER_EXCLUSIONS = ROOT / "dv/checkers/cover_exclusions.txt"
LINE_EXCLUSIONS = ROOT / "dv/sim/line_exclusions.txt"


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


def read_exclusions(path):
    """{key: reason} from a file of 'key  # reason' lines. A key without a reason is an error."""
    exclusions, errors = {}, []
    if not path.exists():
        return exclusions, errors
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        key, _, reason = raw.partition("#")
        if not reason.strip():
            errors.append(f"{path.relative_to(ROOT)}:{number}: exclusion of {key.strip()} gives no reason")
        exclusions[key.strip()] = reason.strip()
    return exclusions, errors


def expected_cover_points():
    """[(module, name)] of every named cover property in the cover files of dv/checkers."""
    points = []
    for path in sorted(COVER_FILES.glob("*_cover.sv")):
        module = None
        for row in path.read_text().splitlines():
            found = re.match(r"\s*module\s+(\w+)", row)
            if found:
                module = found.group(1)
            found = re.match(r"\s*(\w+)\s*:\s*cover\s+property", row)
            if found and module:
                points.append((module, found.group(1)))
    return points


def parse_cover_points(path):
    """{(module, name): hits} of the user cover points in the merged file, summed over instances."""
    hits = collections.Counter()
    with open(path, errors="replace") as handle:
        for row in handle:
            if not row.startswith("C '"):
                continue
            key, _, count = row.rstrip().rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in key[3:].split("\x01") if "\x02" in item)
            if fields.get("t") != "user" or not fields.get("page", "").startswith("v_user/"):
                continue
            # A parameterized module's page carries its parameters after a double underscore
            module = fields["page"][len("v_user/"):].split("__")[0]
            hits[(module, fields.get("o"))] += int(count)
    return hits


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


def apply_line_exclusions(lines, branches, exclusions):
    """Drop excluded lines, and the branch arms on them, from the counts. Returns the keys used."""
    used = set()
    for table in (lines, branches):
        for unit in table:
            for key in list(table[unit]):
                name = f"{pathlib.Path(key[0]).resolve().relative_to(ROOT)}:{key[1]}"
                if name in exclusions:
                    used.add(name)
                    del table[unit][key]
    return used


def report_cover_points(hits, exclusions):
    """Print every cover point and return how many are missed without an exclusion."""
    missed = 0
    points = expected_cover_points()
    print(f"{'cover point':<58}{'hits':>8}  outcome")
    for module, name in points:
        key = f"{module}.{name}"
        count = hits.get((module, name), 0)
        if count:
            outcome = "hit" + (" (also listed as excluded)" if key in exclusions else "")
        elif key in exclusions:
            outcome = f"excluded: {exclusions[key]}"
        else:
            outcome = "MISSED"
            missed += 1
        print(f"{key:<58}{count:>8}  {outcome}")
    known = {f"{module}.{name}" for module, name in points}
    for key in sorted(set(exclusions) - known):
        print(f"{key}: excluded, but no cover file declares it")
        missed += 1
    hit = sum(1 for point in points if hits.get(point, 0))
    print(f"cover points: {hit} of {len(points)} hit, {sum(1 for m, n in points if not hits.get((m, n), 0) and f'{m}.{n}' in exclusions)} "
          f"excluded with a reason, {missed} missed")
    return missed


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
        hits = parse_cover_points(merged)

    cover_exclusions, errors = read_exclusions(COVER_EXCLUSIONS)
    line_exclusions, line_errors = read_exclusions(LINE_EXCLUSIONS)
    errors += line_errors
    used = apply_line_exclusions(lines, branches, line_exclusions)
    for key in sorted(set(line_exclusions) - used):
        errors.append(f"line exclusion {key} matches no measured line")

    print(f"{'unit':<18}{'lines':>20}{'branches':>22}")
    totals = [0, 0, 0, 0]
    below = []
    for unit in sorted(set(lines) | set(branches)):
        line_hit, line_total = sum(lines[unit].values()), len(lines[unit])
        branch_hit, branch_total = sum(branches[unit].values()), len(branches[unit])
        totals = [a + b for a, b in zip(totals, (line_hit, line_total, branch_hit, branch_total))]
        print(f"rtl/{unit:<14}{share(line_hit, line_total)}{share(branch_hit, branch_total)}")
        if percent(line_hit, line_total) < TARGET or percent(branch_hit, branch_total) < TARGET:
            below.append(f"rtl/{unit}")
    print(f"all rtl from {len(inputs)} coverage files: lines {totals[0]} of {totals[1]} "
          f"({percent(totals[0], totals[1]):.1f}%), branches {totals[2]} of {totals[3]} "
          f"({percent(totals[2], totals[3]):.1f}%), target {TARGET:.0f}%, {len(used)} lines excluded")
    print()
    missed = report_cover_points(hits, cover_exclusions)

    failures = list(errors)
    if below:
        failures.append(f"below {TARGET:.0f}% of lines or branches: {', '.join(below)}")
    if missed:
        failures.append(f"{missed} cover points missed without an exclusion")
    for failure in failures:
        print(f"coverage: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
