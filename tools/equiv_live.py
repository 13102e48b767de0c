#!/usr/bin/env python3
"""Wrap one unit of a hierarchical netlist so that its proof leaves out the output bits
that the netlist leaves without a source and that nothing outside the unit reads."""
import argparse
import re
import sys

OUTPUT_PINS = {"Y", "Q", "QN", "CON", "SN", "GCLK", "H", "L"}
DECL = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?([^\s;]+)\s*;")
MODULE = re.compile(r"^module\s+([^\s(]+)")
INSTANCE = re.compile(r"^\s*([^\s.()]+)\s+([^\s()]+)\s*\(")
PIN = re.compile(r"\.([^\s(]+)\s*\(([^()]*)\)")


def bits(name, high, low):
    if high is None:
        return [name]
    high, low = int(high), int(low)
    return [f"{name}[{i}]" for i in range(min(high, low), max(high, low) + 1)]


def split_nets(text):
    text = text.strip()
    if text.startswith("{"):
        return [part.strip() for part in text[1:-1].split(",")]
    return [text] if text else []


def read_modules(path):
    """Ports, driven nets, read nets and instances of every module of the netlist."""
    modules = {}
    current = None
    statement = ""
    with open(path) as handle:
        for line in handle:
            match = MODULE.match(line)
            if match:
                current = {"ports": [], "driven": set(), "read": set(), "instances": []}
                modules[match.group(1)] = current
                statement = ""
                continue
            if current is None:
                continue
            if line.startswith("endmodule"):
                current = None
                continue
            match = DECL.match(line)
            if match:
                current["ports"].append((match.group(1), match.group(4), match.group(2), match.group(3)))
                continue
            statement += line
            if not statement.rstrip().endswith(";"):
                continue
            match = INSTANCE.match(statement)
            if match and match.group(1) not in ("wire", "assign"):
                pins = [(pin, split_nets(nets)) for pin, nets in PIN.findall(statement)]
                current["instances"].append((match.group(1), match.group(2), pins))
                for pin, nets in pins:
                    target = current["driven"] if pin in OUTPUT_PINS else current["read"]
                    target.update(nets)
            elif statement.lstrip().startswith("assign"):
                left, right = statement.split("=", 1)
                current["driven"].update(split_nets(left.replace("assign", "")))
                current["read"].update(re.findall(r"[^\s{},;]+", right))
            statement = ""
    return modules


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("unit")
    parser.add_argument("top")
    parser.add_argument("--wrapper", required=True, help="Verilog of the wrapper, written when bits are left out")
    parser.add_argument("--dropped", required=True, help="list of the bits left out")
    args = parser.parse_args()

    modules = read_modules(args.netlist)
    if args.unit not in modules or args.top not in modules:
        sys.exit(f"equiv_live: {args.unit} or {args.top} is not in {args.netlist}")
    unit = modules[args.unit]
    top = modules[args.top]

    # Top-level nets read by a cell of the top, a port of the top, or an input bit of a unit
    # that the unit reads inside
    read_outside = set()
    for module, _name, pins in top["instances"]:
        if module not in modules:
            for pin, nets in pins:
                if pin not in OUTPUT_PINS:
                    read_outside.update(nets)
    for direction, name, high, low in top["ports"]:
        if direction == "output":
            read_outside.update(bits(name, high, low))
    places = [inst for inst in top["instances"] if inst[0] in modules]
    for module, _name, pins in top["instances"]:
        if module not in modules:
            continue
        for pin, nets in pins:
            for direction, name, high, low in modules[module]["ports"]:
                if name == pin and direction == "input":
                    for bit, net in zip(reversed(bits(name, high, low)), nets):
                        if bit in modules[module]["read"]:
                            read_outside.add(net)
    unit_places = [inst for inst in places if inst[0] == args.unit]
    if len(unit_places) != 1:
        sys.exit(f"equiv_live: {args.top} places {args.unit} {len(unit_places)} times, not once")
    connected = {}
    for pin, nets in unit_places[0][2]:
        connected[pin] = nets

    dropped = []
    for direction, name, high, low in unit["ports"]:
        if direction != "output":
            continue
        nets = connected.get(name, [])
        port_bits = bits(name, high, low)
        outside = dict(zip(reversed(port_bits), nets))
        for bit in port_bits:
            if bit in unit["driven"]:
                continue
            if outside.get(bit) in read_outside:
                continue
            dropped.append(bit)

    with open(args.dropped, "w") as handle:
        handle.write("".join(f"{bit}\n" for bit in dropped))
    if not dropped:
        return

    # The wrapper has the unit's ports but the dropped bits, and places the unit inside
    lines = [f"module {args.unit}_live ("]
    declarations = []
    connections = []
    outputs = []
    for direction, name, high, low in unit["ports"]:
        port_bits = bits(name, high, low)
        if direction == "input":
            width = f"[{high}:{low}] " if high is not None else ""
            declarations.append(f"  input {width}{name};")
            connections.append(f"    .{name}({name})")
            continue
        width = f"[{high}:{low}] " if high is not None else ""
        declarations.append(f"  wire {width}{name};")
        connections.append(f"    .{name}({name})")
        for bit in port_bits:
            if bit not in dropped:
                live = re.sub(r"[\[\]]", "_", bit).rstrip("_") + "_live"
                declarations.append(f"  output {live};")
                outputs.append(f"  assign {live} = {bit};")
    ports = [line.split()[-1].rstrip(";") for line in declarations if not line.lstrip().startswith("wire")]
    lines[0] = f"module {args.unit}_live ({', '.join(ports)});"
    lines += declarations
    lines.append(f"  {args.unit} u_unit (")
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines += outputs
    lines.append("endmodule")
    with open(args.wrapper, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
