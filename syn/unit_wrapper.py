#!/usr/bin/env python3
"""Write a flat-port synthesis wrapper for one unit of scv_top."""

import argparse
import re
import sys
from pathlib import Path

DECLARATION = re.compile(r"^\s*((?:logic|scv_\w+_[te])\b[^;]*?)\s+(\w+)\s*;", re.M)
MODPORT = re.compile(r"\bmodport\s+(\w+)\s*\((.*?)\)\s*;", re.S)
INTERFACE = re.compile(r"^\s*interface\s+(\w+)\s*(?:#\s*\((.*?)\))?\s*;", re.M | re.S)
PARAMETER = re.compile(r"parameter\s+int\s+(\w+)\s*=\s*([^,]+?)\s*(?:,|$)", re.S)
INSTANCE = re.compile(r"^\s*(scv_\w+_if)\s*(?:#\s*\((.*?)\))?\s*(\w+)\s*\(\s*\)\s*;", re.M | re.S)
OVERRIDE = re.compile(r"\.(\w+)\s*\(([^()]*(?:\([^()]*\))?[^()]*)\)")
CONNECTION = re.compile(r"\.(\w+)\s*\(\s*([\w.]+)\s*\)")


def read_interfaces(folder):
    interfaces = {}
    for path in sorted(folder.glob("*_if.sv")):
        text = re.sub(r"//[^\n]*", "", path.read_text())
        match = INTERFACE.search(text)
        if not match:
            continue
        name, header = match.group(1), match.group(2) or ""
        body = text[match.end():]
        defaults = {p: v.strip() for p, v in PARAMETER.findall(header)}
        signals = {}
        for kind, signal in DECLARATION.findall(body.split("modport", 1)[0]):
            signals[signal] = kind.strip()
        modports = {}
        for modport, items in MODPORT.findall(body):
            direction = None
            members = []
            for word in re.split(r"[,\s]+", items.strip()):
                if word in ("input", "output"):
                    direction = word
                elif word:
                    members.append((direction, word))
            modports[modport] = members
        interfaces[name] = {"defaults": defaults, "signals": signals, "modports": modports}
    return interfaces


def split_top(text):
    head = re.search(r"module\s+scv_top\s*(#\s*\(.*?\))\s*\((.*?)\);", text, re.S)
    ports = {}
    for line in head.group(2).splitlines():
        line = line.strip().rstrip(",")
        match = re.match(r"(input|output)\s+(.*?)\s*(\w+)$", line)
        if match:
            ports[match.group(3)] = f"{match.group(1)} {match.group(2)}"
    return head.group(1), ports, text[head.end():]


def unit_instance(body, unit):
    match = re.search(
        rf"^\s*scv_{unit}\s*(#\s*\(.*?\)\s*)?u_{unit}\s*\((.*?)\);", body, re.M | re.S
    )
    if not match:
        sys.exit(f"scv_top has no instance u_{unit}")
    return match.group(0).strip("\n"), CONNECTION.findall(match.group(2))


def specialize(kind, defaults, overrides):
    values = dict(defaults)
    values.update(overrides)
    for name, value in values.items():
        kind = re.sub(rf"\b{name}\b", f"({value})", kind)
    return kind


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit")
    parser.add_argument("output", type=Path)
    parser.add_argument("--root", type=Path, default=Path("."))
    args = parser.parse_args()

    interfaces = read_interfaces(args.root / "rtl/common")
    top = (args.root / "rtl/scv_top.sv").read_text()
    parameters, top_ports, body = split_top(re.sub(r"//[^\n]*", "", top))
    instance, connections = unit_instance(body, args.unit)

    instances = {}
    for match in INSTANCE.finditer(body):
        kind, overrides, name = match.groups()
        instances[name] = (kind, dict(OVERRIDE.findall(overrides or "")), match.group(0).strip())

    ports = ["input logic clk"]
    assigns = []
    used = []
    for port, target in connections:
        if "." not in target:
            if target != "clk":
                ports.append(f"{top_ports[target]} {target}")
            continue
        name, modport = target.split(".")
        kind, overrides, _ = instances[name]
        interface = interfaces[kind]
        if name not in used:
            used.append(name)
        for direction, signal in interface["modports"][modport]:
            flat = f"{port}_{signal}"
            declared = specialize(interface["signals"][signal], interface["defaults"], overrides)
            ports.append(f"{direction} {declared} {flat}")
            if direction == "input":
                assigns.append(f"  assign {name}.{signal} = {flat};")
            else:
                assigns.append(f"  assign {flat} = {name}.{signal};")

    lines = ["`ifndef SCV_ADC_PAR", "`define SCV_ADC_PAR 128", "`endif", ""]
    lines.append(f"// Flat-port synthesis wrapper of scv_{args.unit}")
    lines.append(f"module scv_{args.unit}_syn")
    lines.append("  import scv_pkg::*;")
    lines.append(parameters + " (")
    lines.append(",\n".join(f"    {port}" for port in ports))
    lines.append(");")
    lines.append("")
    for name in used:
        lines.append("  " + instances[name][2])
    lines.append("")
    lines.extend(assigns)
    lines.append("")
    lines.append("  " + instance.strip())
    lines.append("")
    lines.append("endmodule")
    args.output.parent.mkdir(parents=True, exist_ok=True)
    args.output.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
