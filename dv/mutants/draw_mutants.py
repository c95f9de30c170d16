#!/usr/bin/env python3
"""Draw RTL lines for planted faults and add them to the mutant table.

Lines are drawn with shuf from a fixed random source, half from control logic and half from
datapath logic, across the units. Each line's fault comes from the fixed operator list below.
Existing rows are kept; a new draw only adds rows.
"""

import argparse
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
UNITS = ["ingest", "rate_adapter", "timing_recovery", "pol_demux", "freq_est", "cpe", "frame_pilot",
         "demapper", "monitor", "supervisor", "regs"]
HEADER = ["id", "unit", "file", "line", "kind", "old", "new", "test", "status"]
TITLE = "# Deliberate test bugs: each row is a one-line fault applied to a copy of the RTL, never to the product."

# Fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-gt", r"(?<=\s)<(?=\s)", ">"),
    ("gt-to-lt", r"(?<=\s)>(?=\s)", "<"),
    ("ge-to-gt", r"(?<=\s)>=(?=\s)", ">"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("drop-invert", r"~(?=[A-Za-z_(])", ""),
    ("bitand-to-bitor", r"(?<=\s)&(?=\s)", "|"),
    ("xor-to-or", r"(?<=\s)\^(?=\s)", "|"),
]

CONTROL_WORDS = re.compile(
    r"\b\w*(state|valid|count|enable|hold|run|lock|fill|pointer|tag|commit|pending|start|timeout|"
    r"flag|mode|select|ready|done|event|search|miss|slip|erase|strobe|req|ack|err|wait|rst_n|reset)\w*\b",
    re.IGNORECASE)
SKIP_START = re.compile(
    r"^\s*(//|logic\b|localparam\b|parameter\b|input\b|output\b|typedef\b|import\b|module\b|"
    r"endmodule\b|assert\b|assume\b|cover\b|`|\.|\)|function\b|endfunction\b|return\b|for\b|"
    r"genvar\b|generate\b)")


def strip_comment(text):
    return text.split("//", 1)[0]


def candidate_lines(unit):
    rows = []
    for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = strip_comment(text)
            if not code.strip() or SKIP_START.match(code):
                continue
            if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                continue
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            rows.append((unit, str(path.relative_to(ROOT)), number, kind, text))
    return rows


def shuffled(items, salt):
    """shuf with a fixed random source, so a draw can be repeated."""
    source = ROOT / "build/mutants" / f"random_source_{salt}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((f"scutum-dsp-{salt}-" * 4096).encode())
    keys = [str(index) for index in range(len(items))]
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(keys) + "\n",
                            capture_output=True, text=True, check=True)
    return [items[int(key)] for key in result.stdout.split()]


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or not line.strip() or line.startswith("id\t"):
            continue
        rows.append(dict(zip(HEADER, line.split("\t"))))
    return rows


def write_table(rows):
    lines = [TITLE, "\t".join(HEADER)]
    for row in rows:
        lines.append("\t".join(str(row[key]) for key in HEADER))
    TABLE.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--control", type=int, default=None, help="control rows, the rest datapath")
    parser.add_argument("--salt", default="draw1")
    args = parser.parse_args()

    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    control, data = [], []
    for unit in UNITS:
        for candidate in candidate_lines(unit):
            if (candidate[1], str(candidate[2])) in taken:
                continue
            (control if candidate[3] == "control" else data).append(candidate)

    # Round-robin over units within each kind so that every unit gets a share
    def spread(pool, count, salt):
        by_unit = {}
        for item in shuffled(pool, salt):
            by_unit.setdefault(item[0], []).append(item)
        picked = []
        while len(picked) < count and any(by_unit.values()):
            for unit in UNITS:
                if by_unit.get(unit) and len(picked) < count:
                    picked.append(by_unit[unit].pop(0))
        return picked

    half = args.count // 2 if args.control is None else args.control
    drawn = spread(control, half, args.salt + "-control") + spread(data, args.count - half, args.salt + "-data")
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    for unit, file, number, kind, text in drawn:
        choices = [(name, pattern, new) for name, pattern, new in OPERATORS
                   if re.search(pattern, strip_comment(text))]
        name, pattern, new = shuffled(choices, f"{args.salt}-{file}-{number}")[0]
        code = strip_comment(text)
        match = re.search(pattern, code)
        mutated = code[:match.start()] + new + code[match.end():] + text[len(code):]
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": file, "line": number, "kind": kind,
                     "old": text.strip(), "new": mutated.strip(), "test": f"test-{unit}",
                     "status": "pending"})
        next_id += 1
    write_table(rows)
    print(f"{len(drawn)} rows added, {len(rows)} in the table")


if __name__ == "__main__":
    main()
