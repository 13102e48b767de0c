#!/usr/bin/env python3
"""Wrap one unit of a hierarchical netlist for its proof against the RTL, or check the ports of
the units that the top proof boxes.

unit: output bits of the unit that nothing outside it reads are left out of the proof. Ports that
the layout added to the unit are matched in the netlist's wrapper: a new input is tied to the
original input that the same top-level net reaches, and a new output is left open. The reference
gets a wrapper of its own with the RTL's ports only.

boxes: a boxed unit whose netlist module has ports that its RTL lacks is refused.

repair-top: an input bit of a boxed unit that sits on a net with no source in the top is tied to
the source that the synthesized netlist gives the same bit, provided that the unit does not read
the bit and nothing else reads the net."""
import argparse
import os
import re
import sys

OUTPUT_PINS = {"Y", "Q", "QN", "CON", "SN", "GCLK", "H", "L"}
BUFFER = re.compile(r"^(BUFx|HB\dx)")
INVERTER = re.compile(r"^(INVx|CKINVDCx)")
TIES = {"TIEHIx": ("H", "1'b1"), "TIELOx": ("L", "1'b0")}

MODULE = re.compile(r"^\s*module\s+([^\s(;]+)")
DECL = re.compile(r"^\s*(input|output|inout|wire)\s+(?:\[\s*(-?\d+)\s*:\s*(-?\d+)\s*\]\s+)?(\\\S+|[^\s;,]+)\s*;")
INSTANCE = re.compile(r"^\s*([^\s.()]+)\s+(\\\S+|[^\s()]+)\s*\(")
PIN = re.compile(r"\.(\\\S+|[^\s(]+)\s*\(((?:[^()])*)\)")
TOKEN = re.compile(
    r"(\d*)'([bBhHdDoO])([0-9a-fA-FxXzZ_?]+)"
    r"|(\\\S+|[A-Za-z_][\w$]*)(?:\s*\[\s*(\d+)\s*(?::\s*(\d+)\s*)?\])?"
    r"|(\d+)")


def bits(name, left, right):
    if left is None:
        return [name]
    left, right = int(left), int(right)
    step = -1 if left >= right else 1
    return [f"{name}[{i}]" for i in range(left, right + step, step)]


def verilog_name(name):
    return name + " " if name.startswith("\\") else name


def constant_bits(width, base, digits):
    digits = digits.replace("_", "").lower()
    if base in "hH":
        text = "".join(c * 4 if c in "xz?" else format(int(c, 16), "04b") for c in digits)
    elif base in "oO":
        text = "".join(c * 3 if c in "xz?" else format(int(c, 8), "03b") for c in digits)
    elif base in "dD":
        text = format(int(digits), "b")
    else:
        text = digits
    width = int(width) if width else len(text)
    text = text.rjust(width, "0" if text[0] in "01" else text[0])[-width:]
    return ["1'bx" if c not in "01" else f"1'b{c}" for c in text]


def expand(expression, widths):
    """Bits of a net expression, most significant first."""
    result = []
    for match in TOKEN.finditer(expression):
        width, base, digits, name, left, right, number = match.groups()
        if base:
            result += constant_bits(width, base, digits)
        elif name:
            if left is not None:
                result += bits(name, left, right if right is not None else left)
            elif name in widths:
                result += bits(name, *widths[name])
            else:
                result.append(name)
        elif number:
            result += constant_bits(32, "d", number)
    return result


class Module:
    def __init__(self):
        self.ports = []
        self.inputs = set()
        self.widths = {}
        self.read = set()
        self.buffers = {}
        self.instances = []


def read_modules(path, top, detailed, parsed=None):
    """Ports and read bits of every module, with the buffers of the modules in detailed and the
    instances of the top. Outside the top only bits of input ports are kept as read. With parsed,
    only the top and the modules named there are read beyond their ports."""
    modules = {}
    current = None
    name = None
    statement = ""
    with open(path) as handle:
        for line in handle:
            if current is None:
                match = MODULE.match(line)
                if match:
                    name = match.group(1)
                    current = modules[name] = Module()
                    statement = ""
                    whole = parsed is None or name == top or name in parsed
                continue
            if line.lstrip().startswith("endmodule"):
                current = None
                continue
            if not whole and not DECL.match(line):
                continue
            statement += line
            if not statement.rstrip().endswith(";"):
                continue
            text, statement = statement, ""
            match = DECL.match(text)
            if match:
                way, left, right, net = match.groups()
                if left is not None:
                    current.widths[net] = (left, right)
                if way != "wire":
                    current.ports.append((way, net, left, right))
                if way in ("input", "inout"):
                    current.inputs.add(net)
                continue
            if name == top:
                record_top_statement(current, text)
            else:
                record_statement(current, text, name in detailed)
    return modules


def keep_read(module, nets):
    for net in nets:
        if net.split("[", 1)[0] in module.inputs:
            module.read.add(net)


def record_buffer(module, cell, pins):
    for prefix, (pin, value) in TIES.items():
        if cell.startswith(prefix) and pin in pins and len(pins[pin]) == 1:
            module.buffers[pins[pin][0]] = (value, False)
            return
    inverting = bool(INVERTER.match(cell))
    if (inverting or BUFFER.match(cell)) and set(pins) == {"A", "Y"}:
        if len(pins["A"]) == 1 and len(pins["Y"]) == 1:
            module.buffers[pins["Y"][0]] = (pins["A"][0], inverting)


def record_assign(module, text, detailed):
    left, right = text.strip().rstrip(";")[len("assign"):].split("=", 1)
    targets = expand(left, module.widths)
    sources = expand(right, module.widths)
    if detailed and len(targets) == len(sources):
        for target, source in zip(targets, sources):
            module.buffers[target] = (source, False)
    return sources


def record_statement(module, text, detailed):
    if text.lstrip().startswith("assign"):
        keep_read(module, record_assign(module, text, detailed))
        return
    match = INSTANCE.match(text)
    if not match or match.group(1) == "wire":
        return
    pins = {pin: expand(nets, module.widths) for pin, nets in PIN.findall(text, match.end())}
    for pin, nets in pins.items():
        if pin not in OUTPUT_PINS:
            keep_read(module, nets)
    if detailed:
        record_buffer(module, match.group(1), pins)


def record_top_statement(module, text):
    if text.lstrip().startswith("assign"):
        targets = expand(text.strip()[len("assign"):].split("=", 1)[0], module.widths)
        module.instances.append(("assign", None, {"A": record_assign(module, text, True), "Y": targets}))
        return
    match = INSTANCE.match(text)
    if not match or match.group(1) == "wire":
        return
    pins = {pin: expand(nets, module.widths) for pin, nets in PIN.findall(text, match.end())}
    module.instances.append((match.group(1), match.group(2), pins))
    record_buffer(module, match.group(1), pins)


def read_ports(path, names):
    """Ports of the named modules of a Verilog file, as declared."""
    ports = {}
    current = None
    with open(path) as handle:
        for line in handle:
            match = MODULE.match(line)
            if match:
                current = ports.setdefault(match.group(1), []) if match.group(1) in names else None
                continue
            if current is None:
                continue
            if line.lstrip().startswith("endmodule"):
                current = None
                continue
            match = DECL.match(line)
            if match and match.group(1) != "wire":
                way, left, right, net = match.groups()
                current.append((way, net, left, right))
    return ports


def root(module, net):
    """Net and polarity that net copies through buffers and inverters, or a constant."""
    inverted = False
    seen = set()
    while net in module.buffers and net not in seen:
        seen.add(net)
        net, inverting = module.buffers[net]
        inverted ^= inverting
    if net.startswith("1'b"):
        if net == "1'bx":
            return None
        return f"1'b{int(net[-1]) ^ inverted}", False
    return net, inverted


def describe(way, left, right):
    return f"{way} [{left}:{right}]" if left is not None else f"{way}"


def compare_ports(unit, reference, netlist):
    """Ports that the netlist adds, and a description of each disagreement."""
    rtl = {name: (way, left, right) for way, name, left, right in reference}
    net = {name: (way, left, right) for way, name, left, right in netlist}
    problems = []
    missing = [name for name in rtl if name not in net]
    if missing:
        problems.append(f"the netlist's {unit} lacks ports of its RTL: {', '.join(missing)}")
    for name in rtl:
        if name in net and net[name] != rtl[name]:
            problems.append(f"port {name} of {unit} is {describe(*net[name])} in the netlist "
                            f"and {describe(*rtl[name])} in the RTL")
    added = [port for port in netlist if port[1] not in rtl]
    return added, problems


def read_outside(modules, top):
    """Top-level nets that a cell of the top, a port of the top or an input bit that a
    module reads inside takes. A unit's output that comes back to its own input counts."""
    nets = set()
    for way, name, left, right in top.ports:
        if way != "input":
            nets.update(bits(name, left, right))
    for cell, _name, pins in top.instances:
        if cell in modules:
            for way, name, left, right in modules[cell].ports:
                if way != "output" and name in pins:
                    for bit, net in zip(bits(name, left, right), pins[name]):
                        if bit in modules[cell].read:
                            nets.add(net)
            continue
        for pin, pin_nets in pins.items():
            if pin not in OUTPUT_PINS:
                nets.update(pin_nets)
    return nets


def write_wrapper(path, unit, ports, dropped, extra):
    names = []
    declarations = []
    connections = []
    assigns = []
    for way, name, left, right in ports:
        width = f"[{left}:{right}] " if left is not None else ""
        port_bits = bits(name, left, right)
        connections.append(f"    .{verilog_name(name)}({verilog_name(name)})")
        if way != "output" or not dropped.intersection(port_bits):
            names.append(verilog_name(name))
            declarations.append(f"  {way} {width}{verilog_name(name)};")
            continue
        declarations.append(f"  wire {width}{verilog_name(name)};")
        for bit in port_bits:
            if bit not in dropped:
                live = re.sub(r"\W", "_", bit.lstrip("\\")).strip("_") + "_live"
                names.append(live)
                declarations.append(f"  output {live};")
                assigns.append(f"  assign {live} = {verilog_name(bit)};")
    connections += extra
    lines = [f"module {unit}_live({', '.join(names)});"] + declarations
    lines += [f"  {unit} u_unit (", ",\n".join(connections), "  );"] + assigns + ["endmodule"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def prove_unit(args):
    reference = read_ports(args.reference, {args.unit}).get(args.unit)
    if not reference:
        sys.exit(f"equiv_live: {args.unit} has no ports in {args.reference}")
    modules = read_modules(args.netlist, args.top, {args.unit})
    if args.unit not in modules or args.top not in modules:
        sys.exit(f"equiv_live: {args.unit} or {args.top} is not in {args.netlist}")
    unit = modules[args.unit]
    top = modules[args.top]
    added, problems = compare_ports(args.unit, reference, unit.ports)
    if problems:
        sys.exit("\n".join(f"equiv_live: {problem}" for problem in problems))

    # Top-level nets of each port bit
    places = [pins for cell, _name, pins in top.instances if cell == args.unit]
    if len(places) != 1:
        sys.exit(f"equiv_live: {args.top} places {args.unit} {len(places)} times, not once")
    outside = {}
    for way, name, left, right in unit.ports:
        port_bits = bits(name, left, right)
        nets = places[0].get(name, [])
        if nets and len(nets) != len(port_bits):
            sys.exit(f"equiv_live: {args.top} connects {len(nets)} nets to port {name} of {args.unit}, "
                     f"which has {len(port_bits)} bits")
        outside.update(zip(port_bits, nets))
    read = read_outside(modules, top)

    # New inputs follow the top-level net back to its source, which must also reach an
    # original input of the unit with the same polarity or be a constant
    sources = {}
    for way, name, left, right in reference:
        if way == "input":
            for bit in bits(name, left, right):
                source = root(top, outside[bit]) if bit in outside else None
                if source is not None:
                    sources.setdefault(source, bit)
    ties = []
    untraced = []
    for way, name, left, right in added:
        if way == "output":
            print(f"equiv_live: new output {name} of {args.unit} is left open in the netlist's wrapper")
            ties.append(f"    .{verilog_name(name)}()")
            continue
        tied = []
        for bit in bits(name, left, right):
            source = root(top, outside[bit]) if bit in outside else None
            if source is None:
                untraced.append(bit)
            elif source[0].startswith("1'b"):
                tied.append(source[0])
            elif source in sources:
                tied.append(verilog_name(sources[source]))
            else:
                untraced.append(bit)
        if len(tied) == len(bits(name, left, right)):
            value = tied[0] if len(tied) == 1 else "{" + ", ".join(tied) + "}"
            print(f"equiv_live: new input {name} of {args.unit} is tied to {value}")
            ties.append(f"    .{verilog_name(name)}({value})")
    if untraced:
        sys.exit(f"equiv_live: new inputs of {args.unit} that reach no original input through "
                 f"buffers and inverter pairs: {', '.join(untraced)}")

    # An original output whose readers the layout moved to a new output, inside the unit a
    # buffered copy of it, stays in the proof, because the wrapper leaves the new output open
    copied = {}
    for way, name, left, right in added:
        if way == "output":
            for bit in bits(name, left, right):
                source = root(unit, bit)
                if source is not None and outside.get(bit) in read:
                    copied[source] = name
    dropped = []
    for way, name, left, right in reference:
        if way != "output":
            continue
        for bit in bits(name, left, right):
            if outside.get(bit) in read:
                continue
            if root(unit, bit) in copied:
                print(f"equiv_live: {bit} is kept, because new output {copied[root(unit, bit)]} copies it")
                continue
            dropped.append(bit)

    with open(args.dropped, "w") as handle:
        handle.write("".join(f"{bit}\n" for bit in dropped))
    if not dropped and not added:
        return
    write_wrapper(args.reference_wrapper, args.unit, reference, set(dropped), [])
    write_wrapper(args.netlist_wrapper, args.unit, reference, set(dropped), ties)


def check_boxes(args):
    units = set(args.units)
    reference = read_ports(args.reference, units)
    netlist = read_ports(args.netlist, units)
    failed = False
    for unit in args.units:
        if unit not in reference or unit not in netlist:
            print(f"equiv_live: boxed unit {unit} is missing from "
                  f"{args.reference if unit not in reference else args.netlist}")
            failed = True
            continue
        added, problems = compare_ports(unit, reference[unit], netlist[unit])
        if added:
            print(f"equiv_live: refused: new ports on boxed unit {unit}: {', '.join(port[1] for port in added)}")
        for problem in problems:
            print(f"equiv_live: refused: {problem}")
        failed |= bool(added or problems)
    return 1 if failed else 0


def port_nets(module, pins, instance, cell):
    """Direction, port bit and top-level net of each port bit of a unit instance, the net None
    where the bit is left open."""
    for way, name, left, right in module.ports:
        port_bits = bits(name, left, right)
        nets = pins.get(name, [])
        if nets and len(nets) != len(port_bits):
            raise SystemExit(f"equiv_live: {instance} ({cell}) has {len(nets)} nets on port {name}, "
                             f"which has {len(port_bits)} bits")
        for bit, net in zip(port_bits, nets or [None] * len(port_bits)):
            yield way, bit, net


def top_sources(modules, top):
    """Source of each net of the top that something drives."""
    sources = {}
    for way, name, left, right in top.ports:
        if way != "output":
            for bit in bits(name, left, right):
                sources[bit] = ("input", bit)
    for cell, instance, pins in top.instances:
        if cell == "assign":
            targets, values = pins["Y"], pins["A"]
            if len(values) != len(targets):
                values = [None] * len(targets)
            for target, value in zip(targets, values):
                sources[target] = ("assign", value)
        elif cell in modules:
            for way, bit, net in port_nets(modules[cell], pins, instance, cell):
                if way == "output" and net is not None:
                    sources[net] = ("unit", instance, bit)
        else:
            for pin, nets in pins.items():
                if pin in OUTPUT_PINS:
                    for net in nets:
                        sources[net] = ("cell", f"{cell} {instance}")
    return sources


def synthesized_source(modules, places, sources, instance, cell, bit):
    """Unit output bit, top input bit or constant that drives an input bit of a unit instance in
    the synthesized top, following assigns."""
    if places.get(instance, (None,))[0] != cell:
        return None, f"the synthesized top has no {cell} {instance}"
    nets = {port_bit: net for _way, port_bit, net in port_nets(modules[cell], places[instance][1], instance, cell)}
    net = nets.get(bit)
    seen = set()
    while net is not None and net not in seen:
        seen.add(net)
        if net.startswith("1'b"):
            return (("constant", net), None) if net != "1'bx" else (None, "x in the synthesized top")
        source = sources.get(net)
        if source is None:
            return None, f"net {net} of the synthesized top has no source"
        if source[0] != "assign":
            return (source, None) if source[0] != "cell" else (None, f"cell {source[1]} of the synthesized top")
        net = source[1]
    return None, "no single source in the synthesized top"


def repair_top(args):
    """Tie the undriven input bits of the boxed units. Returns 1 on a bit that cannot be tied."""
    modules = read_modules(args.netlist, args.top, set(), parsed=set())
    if args.top not in modules:
        sys.exit(f"equiv_live: {args.top} is not in {args.netlist}")
    top = modules[args.top]
    sources = top_sources(modules, top)
    units = set(args.units)

    # Box inputs whose net nothing drives
    undriven = []
    for cell, instance, pins in top.instances:
        if cell not in units:
            continue
        for way, bit, net in port_nets(modules[cell], pins, instance, cell):
            if way == "input" and net is not None and not net.startswith("1'b") and net not in sources:
                undriven.append((instance, cell, bit, net))
    open(args.ties, "w").close()
    if not undriven:
        print(f"equiv_live: every input bit of the boxed units of {args.top} has a source")
        return 0

    # Every reader of such a net must be a unit input bit that the unit does not read
    nets = {net for _instance, _cell, _bit, net in undriven}
    readers = {net: [] for net in nets}
    for way, name, left, right in top.ports:
        if way != "input":
            for bit in bits(name, left, right):
                if bit in readers:
                    readers[bit].append(("port", bit))
    for cell, instance, pins in top.instances:
        if cell in modules:
            for way, bit, net in port_nets(modules[cell], pins, instance, cell):
                if way != "output" and net in readers:
                    readers[net].append(("unit", instance, cell, bit))
            continue
        for pin, pin_nets in pins.items():
            for net in pin_nets:
                if pin not in OUTPUT_PINS and net in readers:
                    readers[net].append(("cell", f"{cell} {instance} pin {pin}"))
    cells = {reader[2] for net in nets for reader in readers[net] if reader[0] == "unit"}
    inside = read_modules(args.netlist, args.top, set(), parsed=cells)
    failures = []
    for net in sorted(nets):
        for reader in readers[net]:
            if reader[0] != "unit":
                failures.append(f"undriven net {net} is read by {reader[0]} {reader[1]}")
            elif reader[3] in inside[reader[2]].read:
                failures.append(f"{reader[1]} ({reader[2]}) reads input {reader[3]}, "
                                f"which sits on net {net} that has no source")
    if failures:
        print("\n".join(f"equiv_live: {failure}" for failure in failures))
        return 1

    # Source of the same bit in the synthesized top, on the routed top's nets
    synthesized = read_modules(args.synthesized, args.top, set(), parsed=set())
    if args.top not in synthesized:
        sys.exit(f"equiv_live: {args.top} is not in {args.synthesized}")
    synthesized_sources = top_sources(synthesized, synthesized[args.top])
    places = {name: (cell, pins) for cell, name, pins in synthesized[args.top].instances if cell in synthesized}
    outputs = {}
    for cell, instance, pins in top.instances:
        if cell in modules:
            for way, bit, net in port_nets(modules[cell], pins, instance, cell):
                if way == "output":
                    outputs[(instance, bit)] = net
    inputs = {bit for way, name, left, right in top.ports if way != "output" for bit in bits(name, left, right)}
    ties = {}
    lines = []
    for net in sorted(nets):
        for reader in readers[net]:
            _kind, instance, cell, bit = reader
            source, problem = synthesized_source(synthesized, places, synthesized_sources, instance, cell, bit)
            if source is None:
                failures.append(f"{instance} ({cell}) input {bit} on undriven net {net} has no unit "
                                f"output, top input or constant as source: {problem}")
                continue
            if source[0] == "constant":
                value, name = source[1], source[1]
            elif source[0] == "input":
                value, name = (source[1], source[1]) if source[1] in inputs else (None, source[1])
            else:
                value, name = outputs.get((source[1], source[2])), f"{source[1]}.{source[2]}"
            if value is None:
                failures.append(f"{instance} ({cell}) input {bit} on undriven net {net}: its synthesized "
                                f"source {name} is not connected in {args.netlist}")
                continue
            if ties.setdefault(net, value) != value:
                failures.append(f"undriven net {net} would be tied to both {ties[net]} and {value}")
                continue
            lines.append(f"{instance}.{bit} <- {name} ({net} = {value})")
    if failures:
        print("\n".join(f"equiv_live: {failure}" for failure in failures))
        return 1

    # Ties before the top's endmodule
    with open(args.part) as handle:
        part = handle.readlines()
    start = next((i for i, line in enumerate(part)
                  if MODULE.match(line) and MODULE.match(line).group(1) == args.top), None)
    end = next((i for i in range(start, len(part)) if part[i].lstrip().startswith("endmodule")), None) \
        if start is not None else None
    if end is None:
        sys.exit(f"equiv_live: {args.top} is not in {args.part}")
    part[end:end] = [f"  assign {verilog_name(net)} = {verilog_name(value)};\n" for net, value in ties.items()]
    with open(args.part + ".tied", "w") as handle:
        handle.writelines(part)
    os.replace(args.part + ".tied", args.part)
    with open(args.ties, "w") as handle:
        handle.write("".join(f"{line}\n" for line in lines))
    print(f"equiv_live: {len(lines)} unread input bits of boxed units on {len(ties)} undriven nets "
          f"are tied to their synthesized sources")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    steps = parser.add_subparsers(dest="step", required=True)
    unit = steps.add_parser("unit", help="wrap a unit for its own proof")
    unit.add_argument("netlist")
    unit.add_argument("unit")
    unit.add_argument("top")
    unit.add_argument("--reference", required=True, help="reference of the unit, for the RTL's ports")
    unit.add_argument("--reference-wrapper", required=True)
    unit.add_argument("--netlist-wrapper", required=True)
    unit.add_argument("--dropped", required=True, help="list of the output bits left out")
    boxes = steps.add_parser("boxes", help="check the ports of the boxed units of the top proof")
    boxes.add_argument("netlist")
    boxes.add_argument("units", nargs="*")
    boxes.add_argument("--reference", required=True, help="box file of the top's reference")
    repair = steps.add_parser("repair-top", help="tie undriven input bits of the boxed units")
    repair.add_argument("netlist")
    repair.add_argument("top")
    repair.add_argument("units", nargs="*")
    repair.add_argument("--part", required=True, help="netlist part of the top proof, rewritten with the ties")
    repair.add_argument("--synthesized", required=True, help="synthesized netlist, for the sources")
    repair.add_argument("--ties", required=True, help="list of the tied bits")
    args = parser.parse_args()
    if args.step == "repair-top":
        return repair_top(args)
    if args.step == "unit":
        prove_unit(args)
        return 0
    return check_boxes(args)


if __name__ == "__main__":
    sys.exit(main())
