#!/usr/bin/env python3
"""Fail a finished layout on any violation, missing report or unreadable line."""

import argparse
import re
import sys
from pathlib import Path

NUMBER = r"(-?\d+(?:\.\d+)?(?:e[+-]?\d+)?)"
CORNER = re.compile(
    rf"^corner (\w+) setup_wns {NUMBER} setup_tns {NUMBER} hold_wns {NUMBER} hold_tns {NUMBER}$"
)
COUNT = re.compile(r"^(signal_nets|unrouted_nets|cells) (\d+)$")
AREA = re.compile(rf"^design_area_um2 {NUMBER}$")
UNROUTED = re.compile(r"^unrouted \S+$")
DRC_LINE = re.compile(r"^\s*(violation type:|srcs:|congestion information:|bbox =|comment:)")
ROUTE_VIOLATIONS = re.compile(r"Number of violations = (\d+)\.")
FINISH_COUNTS = {
    "max_slew_violation_count": re.compile(r"^max slew violation count (\d+)$"),
    "max_cap_violation_count": re.compile(r"^max cap violation count (\d+)$"),
    "max_fanout_violation_count": re.compile(r"^max fanout violation count (\d+)$"),
    "setup_violation_count": re.compile(r"^setup violation count (\d+)$"),
    "hold_violation_count": re.compile(r"^hold violation count (\d+)$"),
}
SYNTHESIS = re.compile(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+)")


class Check:
    def __init__(self):
        self.faults = []
        self.figures = {}

    def fail(self, text):
        self.faults.append(text)

    def read(self, path):
        if not path.is_file():
            self.fail(f"missing report {path}")
            return None
        return path.read_text(errors="replace")


def check_signoff(check, path, corners):
    text = check.read(path)
    if text is None:
        return
    seen = {}
    for number, line in enumerate(text.splitlines(), 1):
        if not line.strip():
            continue
        if match := CORNER.match(line):
            corner = match.group(1)
            setup_wns, setup_tns, hold_wns, hold_tns = map(float, match.groups()[1:])
            seen[corner] = (setup_wns, hold_wns)
            if setup_wns < 0 or setup_tns < 0:
                check.fail(f"corner {corner}: setup slack {setup_wns} ps, total {setup_tns} ps")
            if hold_wns < 0 or hold_tns < 0:
                check.fail(f"corner {corner}: hold slack {hold_wns} ps, total {hold_tns} ps")
        elif match := COUNT.match(line):
            check.figures[match.group(1)] = int(match.group(2))
        elif match := AREA.match(line):
            check.figures["area_um2"] = float(match.group(1))
        elif UNROUTED.match(line):
            continue
        else:
            check.fail(f"{path.name}:{number}: cannot parse '{line}'")
    for corner in corners:
        if corner not in seen:
            check.fail(f"{path.name}: no slack of corner {corner}")
        else:
            check.figures[f"{corner}_setup_ps"] = seen[corner][0]
            check.figures[f"{corner}_hold_ps"] = seen[corner][1]
    for key in ("signal_nets", "unrouted_nets", "cells", "area_um2"):
        if key not in check.figures:
            check.fail(f"{path.name}: no {key} line")
    if check.figures.get("unrouted_nets", 0) > 0:
        check.fail(f"{check.figures['unrouted_nets']} nets not routed")


def check_drc(check, report, log):
    text = check.read(report)
    if text is not None:
        count = 0
        for number, line in enumerate(text.splitlines(), 1):
            if not line.strip():
                continue
            if not DRC_LINE.match(line):
                check.fail(f"{report.name}:{number}: cannot parse '{line.strip()}'")
            elif line.strip().startswith("violation type:"):
                count += 1
        check.figures["drc"] = count
        if count:
            check.fail(f"{count} router DRC violations in {report.name}")

    # The router's own last count must agree.
    text = check.read(log)
    if text is not None:
        counts = ROUTE_VIOLATIONS.findall(text)
        if "Complete detail routing" not in text or not counts:
            check.fail(f"{log.name}: detailed routing did not complete")
        elif int(counts[-1]) != 0:
            check.fail(f"{log.name}: router ends with {counts[-1]} violations")


def check_finish(check, path):
    text = check.read(path)
    if text is None:
        return
    lines = text.splitlines()
    for section, pattern in FINISH_COUNTS.items():
        heading = f"finish {section}"
        if heading not in lines:
            check.fail(f"{path.name}: no section '{heading}'")
            continue
        body = [line for line in lines[lines.index(heading) + 1:][:4] if line.strip() and not line.startswith("-")]
        match = pattern.match(body[0]) if body else None
        if not match:
            check.fail(f"{path.name}: cannot parse section '{heading}'")
            continue
        check.figures[section] = int(match.group(1))
        if int(match.group(1)):
            check.fail(f"{section} is {match.group(1)}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--flow", type=Path, required=True, help="the flow's WORK_HOME")
    parser.add_argument("--corners", nargs="+", required=True)
    parser.add_argument("--synthesis-log", type=Path)
    parser.add_argument("--time", type=Path, help="file with the flow's run time")
    parser.add_argument("--summary", type=Path)
    parser.add_argument("--variant", default="asap7/scv/base")
    args = parser.parse_args()

    check = Check()
    reports = args.flow / "reports" / args.variant
    logs = args.flow / "logs" / args.variant
    check_signoff(check, reports / "6_signoff.rpt", args.corners)
    check_drc(check, reports / "5_route_drc.rpt", logs / "5_2_route.log")
    check_finish(check, reports / "6_finish.rpt")
    if not (args.flow / "results" / args.variant / "6_final.v").is_file():
        check.fail("no routed netlist 6_final.v")

    if args.synthesis_log:
        text = check.read(args.synthesis_log)
        match = SYNTHESIS.search(text or "")
        if match:
            check.figures["synthesis_cells"] = int(match.group(1))
            check.figures["synthesis_area_um2"] = float(match.group(3))
        elif text is not None:
            check.fail(f"{args.synthesis_log.name}: no cell count")
    if args.time:
        text = check.read(args.time)
        match = re.match(r"flow_seconds (\d+)", text or "")
        if match:
            check.figures["flow_seconds"] = int(match.group(1))
        elif text is not None:
            check.fail(f"{args.time.name}: no run time")

    lines = [f"{key} {value}" for key, value in check.figures.items()]
    lines.append("result " + ("fail" if check.faults else "pass"))
    lines.extend(f"fault {fault}" for fault in check.faults)
    if args.summary:
        args.summary.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if check.faults else 0


if __name__ == "__main__":
    sys.exit(main())
