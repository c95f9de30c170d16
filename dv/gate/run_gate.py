#!/usr/bin/env python3
"""Build a netlist with its cell models under Verilator and run a cocotb test module on it."""

import argparse
import os
import pathlib
import re
import subprocess
import sys
import time
import xml.etree.ElementTree as ET

ROOT = pathlib.Path(__file__).resolve().parents[2]


def read_list(path):
    """Files of a list, one a line, relative to the repository unless absolute."""
    files = []
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.startswith("-f "):
            files += read_list(ROOT / line[3:].strip())
        elif line:
            files.append(str(ROOT / line))
    return files


def restore_parameters(netlist, top, parameters, build_dir):
    """Copy of the netlist with the top's parameters declared again, as synthesis drops them."""
    text = pathlib.Path(netlist).read_text()
    header = re.search(rf"^module\s+\\?{re.escape(top)}\b[^;]*;", text, re.M)
    if not header:
        raise SystemExit(f"no module {top} in {netlist}")
    lines = "".join(f"\n  parameter {item.split('=')[0]} = {item.split('=')[1]};" for item in parameters)
    copy = build_dir / pathlib.Path(netlist).name
    copy.write_text(text[:header.end()] + lines + text[header.end():])
    return str(copy)


def build(args, build_dir):
    import cocotb_tools.config as config

    # Only the top's ports are opened to cocotb. Opening every net of the cells, as the cocotb
    # runner does, keeps Verilator from inlining them and made the build several times larger.
    control = build_dir / "ports.vlt"
    control.write_text(f'`verilator_config\npublic_flat_rw -module "{args.toplevel}" -var "*"\n')
    sources = []
    for filelist in args.filelist:
        sources += read_list(filelist)
    netlists = [str(ROOT / source) for source in args.source]
    if args.parameter:
        netlists[-1] = restore_parameters(netlists[-1], args.toplevel, args.parameter, build_dir)
    sources += netlists

    command = [
        "verilator", "-cc", "--exe", "-Mdir", str(build_dir), "--top-module", args.toplevel, "--vpi",
        "--prefix", "Vtop", "-o", args.toplevel,
        "-LDFLAGS", f"-Wl,-rpath,{config.libs_dir} -L{config.libs_dir} -lcocotbvpi_verilator",
        "-O2", "--x-assign", "unique", "--x-initial", "unique", "--no-timing", "-Wno-fatal", "-Wno-lint",
        "-Wno-style", "--threads", str(args.threads), "--output-split", "20000", "--timescale", "1ns/1ps",
    ]
    command += [str(control), str(config.share_dir / "lib" / "verilator" / "verilator.cpp")] + sources
    with open(build_dir / "build.log", "w") as log:
        if subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode:
            return False
        # A netlist gives far more C++ than the RTL, so the model is compiled at -O1 to keep the
        # build short.
        environment = dict(os.environ, CFLAGS=os.environ.get("CFLAGS", "-O1"))
        make = ["make", "-j", str(args.jobs), "-C", str(build_dir), "-f", "Vtop.mk", "VM_TRACE=0",
                "OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]
        return subprocess.run(make, stdout=log, stderr=subprocess.STDOUT, env=environment).returncode == 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--toplevel", required=True)
    parser.add_argument("--module", required=True)
    parser.add_argument("--test-dir", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("-f", "--filelist", action="append", default=[])
    parser.add_argument("--source", action="append", default=[])
    parser.add_argument("--parameter", action="append", default=[], help="NAME=VALUE the bench reads from its top")
    parser.add_argument("--testcase", default=None)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--threads", type=int, default=4)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout-cycles", default=None)
    parser.add_argument("--rebuild", action="store_true")
    parser.add_argument("--build-only", action="store_true")
    parser.add_argument("--netlist-only", action="store_true", help="write the netlist with its parameters and stop")
    args = parser.parse_args()

    from cocotb_tools.runner import get_runner

    build_dir = pathlib.Path(args.build).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    if args.netlist_only:
        print(restore_parameters(ROOT / args.source[-1], args.toplevel, args.parameter, build_dir))
        return 0
    binary = build_dir / args.toplevel
    start = time.monotonic()
    if args.rebuild or not binary.exists():
        if not build(args, build_dir):
            print(f"{args.module}: netlist build failed (see {build_dir / 'build.log'})")
            return 1
    built = time.monotonic()
    if args.build_only:
        print(f"{args.module}: netlist built in {built - start:.0f} s")
        return 0

    results = build_dir / f"results_{args.module}.xml"
    results.unlink(missing_ok=True)
    extra_env = {"COCOTB_RANDOM_SEED": str(args.seed), "SCV_ROOT": str(ROOT), "SCV_COVERAGE": "0"}
    if args.timeout_cycles:
        extra_env["SCV_TIMEOUT_CYCLES"] = str(args.timeout_cycles)
    runner = get_runner("verilator")
    try:
        runner.test(hdl_toplevel=args.toplevel, hdl_toplevel_lang="verilog", test_module=args.module,
                    test_dir=str(ROOT / args.test_dir), build_dir=build_dir, results_xml=str(results),
                    seed=args.seed, extra_env=extra_env,
                    plusargs=[f"+verilator+seed+{args.seed}", "+verilator+rand+reset+2"],
                    testcase=args.testcase)
    except Exception as error:  # an assertion stop or a crash of the simulator
        print(f"{args.module}: simulation ended without results ({error})")
    finished = time.monotonic()
    print(f"{args.module}: build {built - start:.0f} s, run {finished - built:.0f} s")

    if not results.exists():
        print(f"{args.module}: no results file, counted as failed")
        return 1
    passed = failed = 0
    for case in ET.parse(results).iter("testcase"):
        bad = [tag for tag in ("failure", "error", "skipped") if case.find(tag) is not None]
        properties = {item.get("name"): item.get("value") for item in case.iter("property")}
        print(f"{args.module}.{case.get('name')}: {'failed' if bad else 'passed'}, "
              f"{properties.get('sim_time_duration', '?')} {properties.get('sim_time_unit', '')} simulated "
              f"in {case.get('time', '?')} s")
        failed += bool(bad)
        passed += not bad
    print(f"{args.module} on the netlist: {passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
