#!/usr/bin/env python3
"""Build and run one cocotb testbench under Verilator and fail on any failed, errored or missing test."""

import argparse
import os
import pathlib
import re
import sys
import xml.etree.ElementTree as ET

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILD_FAILED = 3


def read_filelist(path, sources, defines, includes):
    base = ROOT
    for raw in pathlib.Path(path).read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("+define+"):
            for item in line[len("+define+"):].split("+"):
                name, _, value = item.partition("=")
                defines[name] = value if value else 1
        elif line.startswith("+incdir+"):
            includes.append(str(base / line[len("+incdir+"):]))
        elif line.startswith("-f ") or line.startswith("-F "):
            read_filelist(base / line[3:].strip(), sources, defines, includes)
        else:
            sources.append(str(base / line))


def cover_sources(sources):
    """Every cover module of dv/checkers whose bind targets are all defined in the build's sources."""
    text = ""
    for source in sources:
        path = pathlib.Path(source)
        if path.suffix in (".sv", ".v") and path.exists():
            text += path.read_text(errors="replace")
    defined = set(re.findall(r"^\s*module\s+(\w+)", text, re.M))
    present = {pathlib.Path(source).resolve() for source in sources}
    extra = []
    for bind in sorted((ROOT / "dv/checkers").glob("*_cover_bind.sv")):
        targets = set(re.findall(r"^\s*bind\s+(\w+)", bind.read_text(), re.M))
        cover = bind.with_name(bind.name.replace("_cover_bind.sv", "_cover.sv"))
        if targets and targets <= defined and cover.exists():
            extra += [str(path) for path in (cover, bind) if path.resolve() not in present]
    return extra


def known_failures():
    """Tests listed as known issues: they run and are reported, but do not fail the target."""
    known = set()
    path = ROOT / "dv/known_failures.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            name = line.split("#", 1)[0].strip()
            if name:
                known.add(name.split()[0])
    return known


def case_failed(case):
    """Whether a testcase element of a cocotb results file failed, errored or was skipped."""
    return any(case.find(tag) is not None for tag in ("failure", "error", "skipped"))


def count_results(xml_path, module):
    tree = ET.parse(xml_path)
    known = known_failures()
    passed = failed = known_failed = 0
    for case in tree.iter("testcase"):
        name = f"{module}.{case.get('name')}"
        bad = case_failed(case)
        if bad and name in known:
            known_failed += 1
            print(f"{name}: failed, listed as a known issue")
        elif bad:
            failed += 1
        else:
            passed += 1
            if name in known:
                print(f"{name}: passed, but is still listed as a known failure")
    return passed, failed, known_failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--toplevel", required=True)
    parser.add_argument("--module", required=True, help="cocotb test module (python file name without .py)")
    parser.add_argument("--test-dir", required=True, help="folder of the test module")
    parser.add_argument("--build", required=True, help="build folder")
    parser.add_argument("-f", "--filelist", action="append", default=[])
    parser.add_argument("--source", action="append", default=[])
    parser.add_argument("-D", "--define", action="append", default=[])
    parser.add_argument("-G", "--param", action="append", default=[])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--testcase", default=None)
    parser.add_argument("--timeout-cycles", default=None)
    parser.add_argument("--extra-arg", action="append", default=[])
    args = parser.parse_args()

    import cocotb_tools.runner
    from cocotb_tools.runner import get_runner

    # Compile jobs of each build, so that a parallel make on a shared machine can be held to its share
    if os.environ.get("SCV_BUILD_JOBS"):
        cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ["SCV_BUILD_JOBS"])

    sources, defines, includes = [], {}, []
    for filelist in args.filelist:
        read_filelist(ROOT / filelist, sources, defines, includes)
    sources += [str(ROOT / s) for s in args.source]
    # The cover points of dv/checkers join every build that holds the modules they bind to
    sources += cover_sources(sources)
    for item in args.define:
        name, _, value = item.partition("=")
        defines[name] = value if value else 1
    parameters = {}
    for item in args.param:
        name, _, value = item.partition("=")
        parameters[name] = int(value) if value.lstrip("-").isdigit() else value

    # Line and branch coverage is on for every run unless SCV_COVERAGE=0
    if os.environ.get("SCV_COVERAGE", "1") != "0":
        args.coverage = True
    build_dir = pathlib.Path(args.build).resolve()
    build_args = ["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique",
                  "--x-initial", "unique", "-O2", "--output-split", "20000"]
    if args.coverage:
        build_args += ["--coverage-line", "--coverage-user"]
    build_args += args.extra_arg
    os.environ.setdefault("CFLAGS", "-O2")
    runner = get_runner("verilator")
    try:
        runner.build(sources=sources, hdl_toplevel=args.toplevel, build_dir=build_dir, build_args=build_args,
                     defines=defines, includes=includes, parameters=parameters, always=False,
                     verbose=False, waves=False)
    except Exception as error:  # the runner raises on a failed compile
        print(f"{args.module}: build failed ({error})")
        sys.exit(BUILD_FAILED)

    results = build_dir / f"results_{args.module}.xml"
    if results.exists():
        results.unlink()
    extra_env = {"COCOTB_RANDOM_SEED": str(args.seed), "SCV_ROOT": str(ROOT)}
    if args.timeout_cycles:
        extra_env["SCV_TIMEOUT_CYCLES"] = str(args.timeout_cycles)
    plusargs = [f"+verilator+seed+{args.seed}", "+verilator+rand+reset+2"]
    if args.coverage:
        plusargs.append(f"+verilator+coverage+file+{build_dir / 'coverage.dat'}")
    try:
        runner.test(hdl_toplevel=args.toplevel, test_module=args.module, test_dir=str(ROOT / args.test_dir),
                    build_dir=build_dir, results_xml=str(results), seed=args.seed, extra_env=extra_env,
                    plusargs=plusargs, testcase=args.testcase)
    except Exception as error:  # an assertion stop or a crash of the simulator
        print(f"{args.module}: simulation ended without results ({error}), counted as failed")
        sys.exit(1)
    if not results.exists():
        print(f"{args.module}: simulation ended without results, counted as failed")
        sys.exit(1)
    passed, failed, known_failed = count_results(results, args.module)
    print(f"{args.module}: {passed} passed, {failed} failed, {known_failed} known failing")
    # A module that ran nothing fails; one whose only tests are listed known failures ran them
    if passed + known_failed == 0 or failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
