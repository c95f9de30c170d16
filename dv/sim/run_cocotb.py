#!/usr/bin/env python3
"""Build and run one cocotb testbench under Verilator and fail on any failed, errored or missing test."""

import argparse
import functools
import os
import pathlib
import re
import sys
import xml.etree.ElementTree as ET

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILD_FAILED = 3
KNOWN_FAILURES = ROOT / "dv/known_failures.txt"
TAG = re.compile(r"[a-z][a-z0-9]*(-[a-z0-9]+)*")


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


@functools.cache
def cocotb_tests(module):
    """Names of the cocotb tests that the test module of that name under dv/ defines."""
    names = set()
    for path in sorted((ROOT / "dv").rglob(f"{module}.py")):
        names.update(re.findall(r"^@cocotb\.test\b.*\n(?:@.*\n)*(?:async )?def (\w+)\(", path.read_text(), re.M))
    return names


def make_goals():
    """Targets of the Makefile and its .mk fragments."""
    paths = [ROOT / "Makefile"]
    for folder, subfolders, files in os.walk(ROOT):
        subfolders[:] = [name for name in subfolders if name not in ("build", ".git")]
        paths += [pathlib.Path(folder) / name for name in files if name.endswith(".mk")]
    goals = set()
    for path in paths:
        for line in path.read_text(errors="replace").splitlines():
            match = re.match(r"([^\s#=:][^#=:]*):(?![:=])", line)
            if match:
                goals.update(match.group(1).split())
    return goals


def read_known_failures(path=KNOWN_FAILURES):
    """Listed cocotb tests with their reason tags, and the faults of the list itself."""
    tests, problems = {}, []
    goals = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        entry, hash_sign, reason = line.partition("#")
        fields = entry.split()
        if not fields:
            continue
        where = f"{path.name} line {number}"
        if not hash_sign or not reason.strip():
            problems.append(f"{where}: no reason given")

        # make run outside cocotb
        if fields[0] == "make":
            goals = make_goals() if goals is None else goals
            missing = [goal for goal in fields[1:] if "=" not in goal and goal not in goals]
            if len(fields) < 2 or missing:
                problems.append(f"{where}: no make target {' '.join(missing) or 'named'}")
            continue

        # cocotb test and its tags
        if len(fields) != 2 or not re.fullmatch(r"\w+\.\w+", fields[0]):
            problems.append(f"{where}: expected module.test and its reason tags, got {entry.strip()!r}")
            continue
        name, tags = fields[0], fields[1].split(",")
        module, test = name.split(".")
        bad = [tag for tag in tags if not TAG.fullmatch(tag)]
        if bad:
            problems.append(f"{where}: {name} has malformed reason tags {bad}")
        if name in tests:
            problems.append(f"{where}: {name} is listed twice")
        if test not in cocotb_tests(module):
            problems.append(f"{where}: {name} names no cocotb test")
        tests[name] = frozenset(tags)
    return tests, problems


def known_failures():
    """Listed cocotb tests, {module.test: reason tags}."""
    return read_known_failures()[0]


def case_failed(case):
    """Whether a testcase element of a cocotb results file failed, errored or was skipped."""
    return any(case.find(tag) is not None for tag in ("failure", "error", "skipped"))


def failure_lines(case):
    """Lines of the failure message of a testcase element, less the explanation that pytest adds to an assert.
    A stop of the simulator, such as a checker's $error, reads as the one line simulation-stop."""
    failure = case.find("failure")
    if failure.get("type") == "SimFailure":
        return ["simulation-stop: the simulator stopped during or before the test"]
    message = failure.get("message", "")
    return [line for line in message.splitlines()
            if line.strip() and not line[0].isspace() and not line.startswith("assert ")]


def outcome(case, module, known):
    """passed, failed or known for one testcase element. A listed test is known only when its failure message
    has at least one line and every line starts with one of the entry's tags and a colon."""
    if not case_failed(case):
        return "passed"
    tags = known.get(f"{module}.{case.get('name')}")
    if tags is None or case.find("error") is not None or case.find("skipped") is not None:
        return "failed"
    lines = failure_lines(case)
    if lines and all(line.split(":", 1)[0] in tags and ":" in line for line in lines):
        return "known"
    return "failed"


def outcomes(xml_path, module, known=None):
    """{test name: passed, failed or known} of a cocotb results file."""
    known = known_failures() if known is None else known
    return {case.get("name"): outcome(case, module, known) for case in ET.parse(xml_path).iter("testcase")}


def count_results(xml_path, module):
    known = known_failures()
    counts = {"passed": 0, "failed": 0, "known": 0}
    for case in ET.parse(xml_path).iter("testcase"):
        name = f"{module}.{case.get('name')}"
        result = outcome(case, module, known)
        counts[result] += 1
        if result == "known":
            print(f"{name}: failed for its listed reason ({', '.join(sorted(known[name]))}), a known issue")
        elif result == "failed" and name in known:
            others = [line for line in failure_lines(case) if line.split(":", 1)[0] not in known[name]] \
                if case.find("failure") is not None else []
            print(f"{name}: listed as a known issue for {', '.join(sorted(known[name]))}, but failed otherwise"
                  f"{': ' + others[0] if others else ''}")
        elif result == "passed" and name in known:
            print(f"{name}: passed, but is still listed as a known failure")
    return counts["passed"], counts["failed"], counts["known"]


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

    # A faulty known-failure list fails every run before the build, because it could hide a failure anywhere
    _, problems = read_known_failures()
    for problem in problems:
        print(problem)
    if problems:
        print(f"{args.module}: the known-failure list has {len(problems)} faults, counted as failed")
        sys.exit(1)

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
    # A checker's $error stops the simulator, which then exits with an error, but cocotb still writes the
    # results with the running test and every later one failed. Those results decide.
    try:
        runner.test(hdl_toplevel=args.toplevel, test_module=args.module, test_dir=str(ROOT / args.test_dir),
                    build_dir=build_dir, results_xml=str(results), seed=args.seed, extra_env=extra_env,
                    plusargs=plusargs, testcase=args.testcase)
    except (Exception, SystemExit) as error:
        print(f"{args.module}: the simulator stopped with an error ({error})")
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
