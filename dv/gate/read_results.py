#!/usr/bin/env python3
"""Fail unless the cocotb results file holds the named test and it passed."""

import sys
import xml.etree.ElementTree as ET
from pathlib import Path


def main():
    path, name = Path(sys.argv[1]), sys.argv[2]
    if not path.is_file():
        print(f"{name}: no results file, counted as failed")
        return 1
    module, _, test = name.rpartition(".")
    for case in ET.parse(path).iter("testcase"):
        if case.get("name") == test and case.get("classname", module).endswith(module):
            bad = [tag for tag in ("failure", "error", "skipped") if case.find(tag) is not None]
            properties = {item.get("name"): item.get("value") for item in case.iter("property")}
            simulated = float(properties.get("sim_time_duration", "nan"))
            print(f"{name}: {'failed (' + ', '.join(bad) + ')' if bad else 'passed'}, "
                  f"{simulated:.1f} {properties.get('sim_time_unit', '')} simulated in {case.get('time', '?')} s")
            return 1 if bad else 0
    print(f"{name}: not in {path}, counted as failed")
    return 1


if __name__ == "__main__":
    sys.exit(main())
