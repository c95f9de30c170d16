#!/usr/bin/env python3
"""Run a unit's own cocotb bench against the netlist of its bench wrapper, one case at a time."""

import argparse
import json
import os
import pathlib
import re
import shlex
import subprocess
import sys
import time
import xml.etree.ElementTree as ET

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv/sim"))
import run_cocotb  # noqa: E402

CLOCK = "clk"
REPORTED_MISMATCHES = 8


# Ports of the netlist's top

def read_ports(netlist, top):
    text = pathlib.Path(netlist).read_text()
    header = re.search(rf"^module\s+\\?{re.escape(top)}\s*\(", text, re.M)
    if not header:
        raise SystemExit(f"no module {top} in {netlist}")
    end = text.index("endmodule", header.end())
    body = text[header.end():end]
    order = [name.strip() for name in body[:body.index(";")].rstrip(")").split(",")]
    ports = {}
    for match in re.finditer(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?(\w+)\s*;", body, re.M):
        direction, high, low, name = match.groups()
        width = int(high) - int(low) + 1 if high is not None else 1
        ports[name] = (direction, width)
    missing = [name for name in order if name not in ports]
    if missing:
        raise SystemExit(f"ports of {top} without a declaration: {missing}")
    return [(name, ports[name][0], ports[name][1]) for name in order]


def constant_ports(netlist, top, outputs):
    """Output ports whose every bit comes from a tie cell, through buffers and inverters. The replay
    drives these as constants, because the bench can read them before the first evaluation."""
    text = pathlib.Path(netlist).read_text()
    header = re.search(rf"^module\s+\\?{re.escape(top)}\s*\(", text, re.M)
    body = text[header.end():text.index("endmodule", header.end())]
    drivers = {}
    for match in re.finditer(r"^\s*(\w+)\s+\\?\S+\s*\((.*?)\);", body, re.M | re.S):
        cell, pins = match.groups()
        connections = dict(re.findall(r"\.(\w+)\(([^()]*)\)", pins))
        for pin in ("Y", "L", "H"):
            if pin in connections:
                drivers[connections[pin].strip()] = (cell, pin, connections.get("A", "").strip())
    for match in re.finditer(r"^\s*assign\s+(\S+)\s*=\s*(\S+?)\s*;", body, re.M):
        drivers[match.group(1)] = ("assign", "", match.group(2))

    def value(net, depth=0):
        if net in ("1'b0", "1'h0"):
            return 0
        if net in ("1'b1", "1'h1"):
            return 1
        if depth > 8 or net not in drivers:
            return None
        cell, pin, source = drivers[net]
        if cell.startswith("TIELO") and pin == "L":
            return 0
        if cell.startswith("TIEHI") and pin == "H":
            return 1
        if cell.startswith("BUF") or cell == "assign":
            return value(source, depth + 1)
        if cell.startswith("INV"):
            bit = value(source, depth + 1)
            return None if bit is None else 1 - bit
        return None

    constants = {}
    for name, _, width in outputs:
        bits = [value(f"{name}[{index}]" if width > 1 else name) for index in range(width)]
        if all(bit is not None for bit in bits):
            constants[name] = sum(bit << index for index, bit in enumerate(bits))
    return constants


def declare(width):
    return f"[{width - 1}:0] " if width > 1 else ""


def bus(ports):
    return "{" + ", ".join(name for name, _, _ in ports) + "}"


def total(ports):
    return sum(width for _, _, width in ports)


# Generated benches

def write_recorder(folder, top, inputs, outputs):
    lines = ["module scv_gate_recorder ("]
    lines += [f"    input logic {declare(width)}{name}," for name, _, width in inputs + outputs]
    lines += [f"    input logic {CLOCK}", ");", "", "  integer file;", "",
              "  initial begin",
              "    string path;",
              '    if (!$value$plusargs("gate_record=%s", path)) path = "record.hex";',
              '    file = $fopen(path, "w");',
              "  end", "",
              f"  always @(posedge {CLOCK}) $fwrite(file, \"%h %h\\n\", {bus(inputs)}, {bus(outputs)});", "",
              "  final $fclose(file);", "", "endmodule", "",
              f"bind {top} scv_gate_recorder u_gate_recorder ("]
    lines += [f"    .{name}({name})," for name, _, _ in inputs + outputs]
    lines += [f"    .{CLOCK}({CLOCK})", ");", ""]
    (folder / "recorder.sv").write_text("\n".join(lines))


def write_netlist_bench(folder, top, inputs, outputs, probes):
    width_in, width_out = total(inputs), total(outputs)
    lines = ["`timescale 1ns / 1ps", "", "module tb_gate_unit;", "",
             f"  logic {CLOCK} = 1'b0;", f"  logic [{width_in - 1}:0] gate_stimulus = '0;",
             f"  logic [{width_in - 1}:0] gate_next_stimulus;",
             f"  logic [{width_in + total(outputs) - 1}:0] gate_ignored;"]
    lines += [f"  wire {declare(width)}{name};" for name, _, width in outputs]
    lines += [f"  wire {declare(width)}{name};" for name, _, width in inputs]
    lines += [f"  assign {bus(inputs)} = gate_stimulus;", ""]
    probe_bits = []
    for name, cells in probes:
        lines.append(f"  wire [{len(cells) - 1}:0] probe_{name.replace('.', '_')};")
        for index, cell in enumerate(cells):
            lines.append(f"  assign probe_{name.replace('.', '_')}[{index}] = ~dut.\\{cell} .QN;")
        probe_bits.append(f"probe_{name.replace('.', '_')}")
    observed = bus(outputs) if not probe_bits else "{" + ", ".join([bus(outputs)[1:-1]] + probe_bits) + "}"
    lines += ["", f"  {top} dut ("]
    lines += [f"      .{name}({name})," for name, _, _ in inputs + outputs]
    lines += [f"      .{CLOCK}({CLOCK})", "  );", "",
              "  integer gate_inputs_file, gate_outputs_file, gate_cycle;",
              f"  logic [{width_out + sum(len(c) for _, c in probes) - 1}:0] gate_before_edge;", "",
              "  initial begin",
              "    string gate_inputs_path, gate_outputs_path;",
              '    if (!$value$plusargs("gate_inputs=%s", gate_inputs_path)) $fatal(1, "no +gate_inputs");',
              '    if (!$value$plusargs("gate_outputs=%s", gate_outputs_path)) $fatal(1, "no +gate_outputs");',
              '    gate_inputs_file = $fopen(gate_inputs_path, "r");',
              '    gate_outputs_file = $fopen(gate_outputs_path, "w");',
              "    gate_cycle = 0;",
              "    #1;",
              '    while ($fscanf(gate_inputs_file, "%h %h\\n", gate_next_stimulus, gate_ignored) == 2) begin',
              "      gate_stimulus = gate_next_stimulus;",
              "      #2;",
              f"      gate_before_edge = {observed};",
              f"      #1 {CLOCK} = 1'b1;",
              "      #0.5;",
              f'      $fwrite(gate_outputs_file, "%b %b\\n", gate_before_edge, {observed});',
              "      #1.5;",
              f"      {CLOCK} = 1'b0;",
              "      gate_cycle = gate_cycle + 1;",
              "    end",
              "    $fclose(gate_outputs_file);",
              '    $display("gate unit bench: %0d cycles", gate_cycle);',
              "    $finish;",
              "  end", "", "endmodule", ""]
    (folder / "tb_gate_unit.sv").write_text("\n".join(lines))


def write_replay(folder, top, parameters, inputs, outputs, probes, constants):
    width_in, width_out = total(inputs), total(outputs)
    width_probe = sum(len(cells) for _, cells in probes)
    width_all = width_out + width_probe
    header = f"module {top}"
    if parameters:
        header += " #(\n" + ",\n".join(f"    parameter int {item.split('=')[0]} = {item.split('=')[1]}"
                                       for item in parameters) + "\n)"
    lines = [header + " ("]
    lines += [f"    input logic {declare(width)}{name}," for name, _, width in inputs]
    lines += [f"    output logic {declare(width)}{name}," for name, _, width in outputs]
    lines += [f"    input logic {CLOCK}", ");", ""]
    lines += [f"  logic [{width_in - 1}:0] gate_inputs_now;", f"  logic [{width_in - 1}:0] gate_inputs_next;",
              f"  logic [{width_all - 1}:0] gate_before_next, gate_after_now, gate_after_last, gate_shown;",
              f"  logic [{width_in - 1}:0] gate_line_inputs;", f"  logic [{width_all - 1}:0] gate_line_before, gate_line_after;",
              "  integer gate_inputs_file, gate_outputs_file;",
              "  integer gate_cycles = 0, gate_recorded = 0, gate_mismatches = -1, gate_extra = 0;",
              "  logic gate_ended = 1'b1;", "",
              f"  assign gate_inputs_now = {bus(inputs)};", "",
              "  function automatic logic gate_read_line();",
              "    integer gate_got_inputs, gate_got_outputs;",
              f"    logic [{width_out - 1}:0] gate_ignored;",
              '    gate_got_inputs = $fscanf(gate_inputs_file, "%h %h\\n", gate_line_inputs, gate_ignored);',
              '    gate_got_outputs = $fscanf(gate_outputs_file, "%h %h\\n", gate_line_before, gate_line_after);',
              "    return gate_got_inputs == 2 && gate_got_outputs == 2;",
              "  endfunction", "",
              "  initial begin",
              "    string gate_inputs_path, gate_outputs_path;",
              '    if (!$value$plusargs("replay_inputs=%s", gate_inputs_path)) $fatal(1, "no +replay_inputs");',
              '    if (!$value$plusargs("replay_outputs=%s", gate_outputs_path)) $fatal(1, "no +replay_outputs");',
              '    gate_inputs_file = $fopen(gate_inputs_path, "r");',
              '    gate_outputs_file = $fopen(gate_outputs_path, "r");',
              "    gate_cycles = 0;", "    gate_recorded = 0;", "    gate_mismatches = 0;", "    gate_extra = 0;",
              "    gate_ended = !gate_read_line();",
              "    if (!gate_ended) gate_recorded = 1;",
              "    gate_inputs_next = gate_line_inputs;", "    gate_before_next = gate_line_before;",
              "    gate_after_now = gate_line_after;", "    gate_after_last = gate_line_before;",
              "  end", "",
              "  // An output that follows an input within the cycle shows its value after the edge until",
              "  // the bench drives the next recorded inputs, and keeps it after the last edge.",
              "  assign gate_shown = !gate_ended && gate_inputs_now == gate_inputs_next ? gate_before_next : gate_after_last;",
              ""]
    high = width_all - 1
    for name, _, width in outputs:
        if name in constants:
            lines.append(f"  assign {name} = {width}'h{constants[name]:x};")
        else:
            lines.append(f"  assign {name} = gate_shown[{high}:{high - width + 1}];")
        high -= width
    lines.append("")
    offset = width_probe
    for name, cells in probes:
        offset -= len(cells)
        parts = name.split(".")
        lines.append(f"  logic [{len(cells) - 1}:0] probe_{'_'.join(parts)};")
        lines.append(f"  assign probe_{'_'.join(parts)} = gate_shown[{offset + len(cells) - 1}:{offset}];")
    lines += ["", f"  always @(posedge {CLOCK}) begin",
              "    gate_cycles <= gate_cycles + 1;",
              "    if (gate_ended) begin",
              "      gate_extra <= gate_extra + 1;",
              "    end else begin",
              "      if (gate_inputs_now !== gate_inputs_next) begin",
              "        gate_mismatches <= gate_mismatches + 1;",
              f"        if (gate_mismatches < {REPORTED_MISMATCHES})",
              '          $display("replay: inputs differ from the recording at edge %0d: %h, recorded %h",',
              "                   gate_cycles, gate_inputs_now, gate_inputs_next);",
              "      end",
              "      gate_after_last <= gate_after_now;",
              "      if (gate_read_line()) begin",
              "        gate_recorded <= gate_recorded + 1;",
              "        gate_inputs_next <= gate_line_inputs;",
              "        gate_before_next <= gate_line_before;",
              "        gate_after_now <= gate_line_after;",
              "      end else begin",
              "        gate_ended <= 1'b1;",
              "      end",
              "    end",
              "  end", ""]
    # Internal signals that the bench reads, as sub-scopes of the replay module
    scopes = {}
    for name, cells in probes:
        scope, signal = name.split(".")
        scopes.setdefault(scope, []).append((signal, len(cells), "probe_" + name.replace(".", "_")))
    for scope, signals in scopes.items():
        lines.append(f"  scv_gate_probe_{scope} {scope} (")
        lines.append(",\n".join(f"      .{signal}_in({source})" for signal, _, source in signals))
        lines.append("  );")
    lines += ["",
              "  final begin",
              "    integer gate_summary;",
              "    string gate_path;",
              '    if (!$value$plusargs("replay_summary=%s", gate_path)) gate_path = "replay.txt";',
              '    gate_summary = $fopen(gate_path, "w");',
              '    $fwrite(gate_summary, "cycles %0d\\nrecorded %0d\\nmismatches %0d\\nextra %0d\\n", gate_cycles, gate_recorded,',
              "            gate_mismatches, gate_extra);",
              "    $fclose(gate_summary);",
              "  end", "", "endmodule", ""]
    for scope, signals in scopes.items():
        lines.append(f"module scv_gate_probe_{scope} (")
        lines.append(",\n".join(f"    input logic [{width - 1}:0] {signal}_in" for signal, width, _ in signals))
        lines.append(");")
        for signal, width, _ in signals:
            lines.append(f"  logic [{width - 1}:0] {signal};")
            lines.append(f"  assign {signal} = {signal}_in;")
        lines += ["endmodule", ""]
    (folder / "replay.sv").write_text("\n".join(lines))


def find_probes(netlist, specs):
    """Register cells of each probed signal, bit 0 first. The platform's flip-flops have only the
    inverted output, so the netlist bench reads each probe as ~QN."""
    text = pathlib.Path(netlist).read_text()
    probes = []
    for spec in specs:
        name, width = spec.split(":")
        width = int(width)
        cells = []
        for bit in range(width):
            pattern = re.escape(name) + (rf"\[{bit}\]" if width > 1 else "") + r"\$_\w+"
            found = re.findall(r"\\(" + pattern + r")\s", text)
            if len(found) != 1:
                raise SystemExit(f"probe {name} bit {bit}: {len(found)} register cells in the netlist")
            cells.append(found[0])
        probes.append((name, cells))
    return probes


# Runs

def cocotb_run(args, build_dir, toplevel, sources, parameters, testcase, plusargs, results, defines=None):
    import cocotb_tools.runner
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ.get("SCV_BUILD_JOBS", "2"))
    runner = cocotb_tools.runner.get_runner("verilator")
    build_args = ["-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique", "--x-initial", "unique",
                  "-O2", "--output-split", "20000"]
    os.environ.setdefault("CFLAGS", "-O2")
    values = {}
    for item in parameters:
        name, _, value = item.partition("=")
        values[name] = int(value) if value.lstrip("-").isdigit() else value
    runner.build(sources=sources[0], hdl_toplevel=toplevel, build_dir=build_dir, build_args=build_args,
                 defines=defines or {}, includes=sources[1], parameters=values, always=False,
                 verbose=False, waves=False)
    results.unlink(missing_ok=True)
    if str(ROOT / args.test_dir) not in sys.path:
        sys.path.insert(0, str(ROOT / args.test_dir))
    extra_env = {"COCOTB_RANDOM_SEED": str(args.seed), "SCV_ROOT": str(ROOT), "SCV_COVERAGE": "0"}
    try:
        runner.test(hdl_toplevel=toplevel, test_module=args.module, test_dir=str(results.parent),
                    build_dir=build_dir, results_xml=str(results), seed=args.seed, extra_env=extra_env,
                    plusargs=[f"+verilator+seed+{args.seed}", "+verilator+rand+reset+2"] + plusargs,
                    testcase=testcase, log_file=str(results.with_suffix(".log")))
    except Exception as error:  # an assertion stop or a crash of the simulator
        print(f"{args.module}: simulation ended without results ({error})")
    return read_results(results)


def read_results(results):
    outcome = {}
    if not results.exists():
        return outcome
    for case in ET.parse(results).iter("testcase"):
        outcome[case.get("name")] = not run_cocotb.case_failed(case)
    return outcome


def rtl_sources(args):
    sources, defines, includes = [], {}, []
    words = shlex.split(args.sources)
    while words:
        word = words.pop(0)
        if word == "-f":
            run_cocotb.read_filelist(ROOT / words.pop(0), sources, defines, includes)
        else:
            sources.append(str(ROOT / word))
    return sources, includes, defines


def resolve_unknown(line, fill):
    """Netlist outputs, written bit by bit, in hexadecimal with unknown bits set to one value, and
    the count of such bits."""
    count = len(re.findall(r"[xXzZ]", line))
    words = [int(re.sub(r"[xXzZ]", fill, word), 2) for word in line.split()]
    return " ".join(f"{word:x}" for word in words) + "\n", count


def first_difference(rtl_record, netlist_outputs, outputs):
    """First edge where an output port of the netlist differs from the RTL's after the two have
    agreed on that port, as a diagnostic. The two start from different random states, and a port
    with unknown bits is passed over."""
    width = total(outputs)
    agreed = set()
    with open(rtl_record) as rtl, open(netlist_outputs) as gate:
        for cycle, (rtl_line, gate_line) in enumerate(zip(rtl, gate)):
            expected = f"{int(rtl_line.split()[1], 16):0{width}b}"
            seen = gate_line.split()[0][:width]
            names = []
            offset = 0
            for name, _, port_width in outputs:
                want, got = expected[offset:offset + port_width], seen[offset:offset + port_width].lower()
                offset += port_width
                if any(bit in "xz" for bit in got):
                    continue
                if got == want:
                    agreed.add(name)
                elif name in agreed:
                    names.append(f"{name} rtl {int(want, 2):#x} netlist {int(got, 2):#x}")
            if names:
                return cycle, names
    return None


def failure_message(results):
    """First line of the bench's failure message."""
    if not results.exists():
        return "no results"
    for case in ET.parse(results).iter("testcase"):
        for tag in ("failure", "error"):
            item = case.find(tag)
            if item is not None:
                return (item.get("message") or item.text or "").strip().splitlines()[0][:160]
    return ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--module", required=True)
    parser.add_argument("--test-dir", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--folder", required=True)
    parser.add_argument("--sources", required=True, help="the bench's RTL, files and -f LIST")
    parser.add_argument("--parameter", action="append", default=[])
    parser.add_argument("--probe", action="append", default=[], help="SCOPE.SIGNAL:WIDTH the bench reads")
    parser.add_argument("--testcase", action="append", default=[])
    parser.add_argument("--simulate", required=True,
                        help="gate-level command, with {bench}, {inputs}, {outputs} and {log}")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    folder = (ROOT / args.folder).resolve()
    folder.mkdir(parents=True, exist_ok=True)
    ports = [port for port in read_ports(args.netlist, args.top) if port[0] != CLOCK]
    inputs = [port for port in ports if port[1] == "input"]
    outputs = [port for port in ports if port[1] == "output"]
    probes = find_probes(args.netlist, args.probe)
    write_recorder(folder, args.top, inputs, outputs)
    write_netlist_bench(folder, args.top, inputs, outputs, probes)
    constants = constant_ports(args.netlist, args.top, outputs)
    write_replay(folder, args.top, args.parameter, inputs, outputs, probes, constants)
    (folder / "ports.json").write_text(json.dumps({"inputs": inputs, "outputs": outputs}, indent=1))

    sources, includes, defines = rtl_sources(args)
    rtl_build = folder / "rtl"
    replay_build = folder / "replay"
    known = run_cocotb.known_failures()

    # Case list from one run of the whole bench on the RTL
    cases_dir = folder / "cases"
    cases_dir.mkdir(exist_ok=True)
    start = time.monotonic()
    if args.testcase:
        cases = args.testcase
    else:
        listing = cocotb_run(args, rtl_build, args.top, (sources + [str(folder / "recorder.sv")], includes),
                             args.parameter, None, [f"+gate_record={cases_dir / 'all.hex'}"],
                             cases_dir / "all.xml", defines)
        cases = list(listing)
        (cases_dir / "all.hex").unlink(missing_ok=True)
        if not cases:
            print(f"{args.module}: the bench ran no case on the RTL")
            return 1

    rows = []
    for case in cases:
        case_dir = cases_dir / case
        case_dir.mkdir(exist_ok=True)
        record = case_dir / "record.hex"
        gate_outputs = case_dir / "netlist.hex"
        replay_outputs = case_dir / "replay.hex"
        summary = case_dir / "replay.txt"
        for path in (record, gate_outputs, replay_outputs, summary):
            path.unlink(missing_ok=True)

        # RTL run with the recorder
        outcome = cocotb_run(args, rtl_build, args.top, (sources + [str(folder / "recorder.sv")], includes),
                             args.parameter, case, [f"+gate_record={record}"], case_dir / "rtl.xml", defines)
        if not outcome.get(case, False):
            rtl_results = case_dir / "rtl.xml"
            if rtl_results.exists() and run_cocotb.outcomes(rtl_results, args.module, known).get(case) == "known":
                rows.append((case, "known", 0, 0.0, "fails on the RTL, a known failure, not run on the netlist"))
            else:
                rows.append((case, "failed", 0, 0.0, "fails on the RTL, not run on the netlist"))
            continue
        cycles = sum(1 for _ in open(record))

        # Netlist run
        started = time.monotonic()
        command = args.simulate.format(bench=folder / "tb_gate_unit.sv", inputs=record, outputs=gate_outputs,
                                       log=case_dir / "netlist.log")
        status = subprocess.run(command, shell=True, cwd=case_dir).returncode
        seconds = time.monotonic() - started
        written = sum(1 for _ in open(gate_outputs)) if gate_outputs.exists() else 0
        if status or written != cycles:
            rows.append((case, "failed", cycles, seconds,
                         f"netlist run ended with status {status} after {written} of {cycles} cycles"))
            continue

        # Replay, once with unknown bits at 0 and, where there are any, again at 1
        verdicts = []
        unknown = 0
        for fill in ("0", "1"):
            with open(gate_outputs) as source, open(replay_outputs, "w") as target:
                for line in source:
                    resolved, count = resolve_unknown(line, fill)
                    unknown += count if fill == "0" else 0
                    target.write(resolved)
            summary.unlink(missing_ok=True)
            outcome = cocotb_run(args, replay_build, args.top, ([str(folder / "replay.sv")], []), args.parameter,
                                 case, [f"+replay_inputs={record}", f"+replay_outputs={replay_outputs}",
                                        f"+replay_summary={summary}"], case_dir / f"replay_{fill}.xml")
            figures = {}
            if summary.exists():
                for line in summary.read_text().splitlines():
                    key, value = line.split()
                    figures[key] = int(value)
            good = (outcome.get(case, False) and figures.get("mismatches", 1) == 0
                    and figures.get("extra", 1) == 0 and figures.get("recorded", -1) == cycles
                    and figures.get("cycles", -1) == cycles)
            verdicts.append((good, outcome.get(case, False), figures, case_dir / f"replay_{fill}.xml"))
            if not unknown:
                break
        failing = [verdict for verdict in verdicts if not verdict[0]]
        good = not failing
        note = ""
        if failing:
            _, bench, figures, results = failing[0]
            note = (f"bench {'passed' if bench else 'failed'}, inputs differing at {figures.get('mismatches', '?')} "
                    f"edges, {figures.get('cycles', '?')} of {cycles} cycles run")
            if not bench:
                note += f" ({failure_message(results)})"
            difference = first_difference(record, gate_outputs, outputs)
            if difference:
                note += f"; first output difference from the RTL at edge {difference[0]}: " + \
                        ", ".join(difference[1][:4])
        if unknown:
            note = (note + "; " if note else "") + f"{unknown} unknown output bits"
        rows.append((case, "passed" if good else "failed", cycles, seconds, note))
        print(f"{args.module}.{case}: {rows[-1][1]}, {cycles} cycles, {seconds:.0f} s on the netlist {note}",
              flush=True)

    # Summary table
    lines = [f"{args.module} on the netlist of {args.top}, seed {args.seed}",
             f"{'case':40s} {'result':9s} {'cycles':>8s} {'seconds':>8s} {'cycles/s':>9s}  note"]
    for case, result, cycles, seconds, note in rows:
        rate = f"{cycles / seconds:.0f}" if seconds else "-"
        lines.append(f"{case:40s} {result:9s} {cycles:8d} {seconds:8.1f} {rate:>9s}  {note}")
    passed = sum(row[1] == "passed" for row in rows)
    failed = sum(row[1] == "failed" for row in rows)
    lines.append(f"{args.module} on the netlist: {passed} passed, {failed} failed, "
                 f"{len(rows) - passed - failed} known failing on the RTL, {time.monotonic() - start:.0f} s in all")
    (folder / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
