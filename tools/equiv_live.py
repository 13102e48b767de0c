#!/usr/bin/env python3
import argparse
import os
import re
import sys

OUTPUT_PINS = {"Y", "Q", "QN", "CON", "SN", "GCLK", "H", "L"}
BUFFER = re.compile(r"^(BUFx|HB\dx)")
INVERTER = re.compile(r"^(INVx|CKINVDCx)")
TIES = {"TIEHIx": ("H", "1'b1"), "TIELOx": ("L", "1'b0")}
KEYWORDS = {"module", "input", "output", "inout", "wire", "assign"}

MODULE = re.compile(r"^\s*module\s+([^\s(;]+)")
DECL = re.compile(r"^\s*(input|output|inout|wire)\s+(?:\[\s*(-?\d+)\s*:\s*(-?\d+)\s*\]\s+)?(\\\S+|[^\s;,]+)\s*;")
INSTANCE = re.compile(r"^\s*([^\s.()]+)\s+(\\\S+|[^\s()]+)\s*\(")
PIN = re.compile(r"\.(\\\S+|[^\s(]+)\s*\(((?:[^()])*)\)")
TOKEN = re.compile(
    r"(\d*)'([bBhHdDoO])([0-9a-fA-FxXzZ_?]+)"
    r"|(\\\S+|[A-Za-z_][\w$]*)(?:\s*\[\s*(\d+)\s*(?::\s*(\d+)\s*)?\])?"
    r"|(\d+)")


# NETS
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


# NETLIST
class Module:
    def __init__(self):
        self.ports = []
        self.inputs = set()
        self.widths = {}
        self.read = set()
        self.buffers = {}
        self.instances = []
        self.text = []
        self.cells = []


def read_netlist(path, top=None, whole=None, detailed=(), text=()):
    """Ports of every module. Modules of whole (every one when None) and the top also get the
    input bits they read, those of detailed and the top their buffers, the top its instances.
    Modules of text keep their lines and the cell of each instance line."""
    modules = {}
    current = None
    with open(path) as handle:
        for line in handle:
            if current is None:
                match = MODULE.match(line)
                if match:
                    name = match.group(1)
                    current = modules[name] = Module()
                    statement = ""
                    parse = whole is None or name == top or name in whole
                    keep = name in text
                    if keep:
                        current.text.append(line)
                continue
            if keep:
                current.text.append(line)
                match = INSTANCE.match(line)
                if match and match.group(1) not in KEYWORDS:
                    current.cells.append(match.group(1))
            if line.lstrip().startswith("endmodule"):
                current = None
                continue
            if not parse and not DECL.match(line):
                continue
            statement += line
            if not statement.rstrip().endswith(";"):
                continue
            match = DECL.match(statement)
            if match:
                way, left, right, net = match.groups()
                if left is not None:
                    current.widths[net] = (left, right)
                if way != "wire":
                    current.ports.append((way, net, left, right))
                if way in ("input", "inout"):
                    current.inputs.add(net)
            else:
                record_statement(current, statement, name == top, name == top or name in detailed)
            statement = ""
    return modules


def record_statement(module, text, is_top, detailed):
    if text.lstrip().startswith("assign"):
        left, right = text.strip().rstrip(";")[len("assign"):].split("=", 1)
        targets = expand(left, module.widths)
        sources = expand(right, module.widths)
        if detailed and len(targets) == len(sources):
            module.buffers.update((target, (source, False)) for target, source in zip(targets, sources))
        if is_top:
            module.instances.append(("assign", None, {"A": sources, "Y": targets}))
        read = sources
    else:
        match = INSTANCE.match(text)
        if not match or match.group(1) == "wire":
            return
        cell = match.group(1)
        pins = {pin: expand(nets, module.widths) for pin, nets in PIN.findall(text, match.end())}
        if is_top:
            module.instances.append((cell, match.group(2), pins))
        if detailed:
            record_buffer(module, cell, pins)
        read = [net for pin, nets in pins.items() if pin not in OUTPUT_PINS for net in nets]
    if not is_top:
        module.read.update(net for net in read if net.split("[", 1)[0] in module.inputs)


def record_buffer(module, cell, pins):
    for prefix, (pin, value) in TIES.items():
        if cell.startswith(prefix) and pin in pins and len(pins[pin]) == 1:
            module.buffers[pins[pin][0]] = (value, False)
            return
    inverting = bool(INVERTER.match(cell))
    if (inverting or BUFFER.match(cell)) and set(pins) == {"A", "Y"}:
        if len(pins["A"]) == 1 and len(pins["Y"]) == 1:
            module.buffers[pins["Y"][0]] = (pins["A"][0], inverting)


def port_nets(module, pins, instance, cell):
    """Direction, port bit and top-level net of each port bit of an instance, None where open."""
    for way, name, left, right in module.ports:
        port_bits = bits(name, left, right)
        nets = pins.get(name, [])
        if nets and len(nets) != len(port_bits):
            sys.exit(f"equiv_live: {instance} ({cell}) has {len(nets)} nets on port {name}, "
                     f"which has {len(port_bits)} bits")
        yield from ((way, bit, net) for bit, net in zip(port_bits, nets or [None] * len(port_bits)))


def root(module, net):
    """Net and polarity that net copies through buffers and inverters, or a constant."""
    inverted = False
    seen = set()
    while net in module.buffers and net not in seen:
        seen.add(net)
        net, inverting = module.buffers[net]
        inverted ^= inverting
    if net.startswith("1'b"):
        return None if net == "1'bx" else (f"1'b{int(net[-1]) ^ inverted}", False)
    return net, inverted


def compare_ports(unit, reference, netlist):
    """Ports that the netlist adds, and each disagreement."""
    def describe(way, left, right):
        return f"{way} [{left}:{right}]" if left is not None else way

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
    return [port for port in netlist if port[1] not in rtl], problems


# PROOF PART
def write_part(args):
    modules = read_netlist(args.netlist, whole=set(), text=set(args.modules))
    boxes = set(args.boxes)
    failed = False
    cells = 0
    for name in args.modules:
        if name not in modules:
            print(f"equiv: module {name} is not in the netlist", file=sys.stderr)
            failed = True
    with open(args.out, "w") as handle:
        for name in (name for name in modules if name in args.modules):
            handle.writelines(modules[name].text)
            for cell in modules[name].cells:
                if cell in modules and cell not in args.modules and cell not in boxes:
                    print(f"equiv: {cell} is instantiated but neither proved here nor boxed", file=sys.stderr)
                    failed = True
                cells += cell not in modules and cell not in boxes
    with open(args.cells, "w") as handle:
        handle.write(f"{cells}\n")
    return 1 if failed else 0


# UNIT WRAPPER
def read_outside(modules, top):
    """Top-level nets that a cell or port of the top, or an input bit read inside a unit, takes."""
    nets = set()
    for way, name, left, right in top.ports:
        if way != "input":
            nets.update(bits(name, left, right))
    for cell, instance, pins in top.instances:
        if cell in modules:
            nets.update(net for way, bit, net in port_nets(modules[cell], pins, instance, cell)
                        if way != "output" and bit in modules[cell].read)
        else:
            nets.update(net for pin, pin_nets in pins.items() if pin not in OUTPUT_PINS for net in pin_nets)
    nets.discard(None)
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
    reference = read_netlist(args.reference, whole=set()).get(args.unit)
    if reference is None or not reference.ports:
        sys.exit(f"equiv_live: {args.unit} has no ports in {args.reference}")
    reference = reference.ports
    modules = read_netlist(args.netlist, top=args.top, detailed={args.unit})
    if args.unit not in modules or args.top not in modules:
        sys.exit(f"equiv_live: {args.unit} or {args.top} is not in {args.netlist}")
    unit = modules[args.unit]
    top = modules[args.top]
    added, problems = compare_ports(args.unit, reference, unit.ports)
    if problems:
        sys.exit("\n".join(f"equiv_live: {problem}" for problem in problems))

    # Top-level net of each port bit
    places = [(instance, pins) for cell, instance, pins in top.instances if cell == args.unit]
    if len(places) != 1:
        sys.exit(f"equiv_live: {args.top} places {args.unit} {len(places)} times, not once")
    outside = {bit: net for _way, bit, net in port_nets(unit, places[0][1], places[0][0], args.unit)
               if net is not None}
    read = read_outside(modules, top)

    # New inputs
    # A new input is tied only where its top-level source also reaches an original input with
    # the same polarity, or is a constant.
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
            if source is not None and source[0].startswith("1'b"):
                tied.append(source[0])
            elif source is not None and source in sources:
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

    # Dropped outputs
    # An output whose readers the layout moved to a new output, a buffered copy of it inside the
    # unit, stays in the proof, because the wrapper leaves the new output open.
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
    if dropped or added:
        write_wrapper(args.reference_wrapper, args.unit, reference, set(dropped), [])
        write_wrapper(args.netlist_wrapper, args.unit, reference, set(dropped), ties)
    return 0


# BOXES
def check_boxes(args):
    reference = read_netlist(args.reference, whole=set())
    netlist = read_netlist(args.netlist, whole=set())
    failed = False
    for unit in args.units:
        if unit not in reference or unit not in netlist:
            print(f"equiv_live: boxed unit {unit} is missing from "
                  f"{args.reference if unit not in reference else args.netlist}")
            failed = True
            continue
        added, problems = compare_ports(unit, reference[unit].ports, netlist[unit].ports)
        if added:
            print(f"equiv_live: refused: new ports on boxed unit {unit}: {', '.join(port[1] for port in added)}")
        for problem in problems:
            print(f"equiv_live: refused: {problem}")
        failed |= bool(added or problems)
    return 1 if failed else 0


# TOP REPAIR
def top_sources(modules, top):
    sources = {}
    for way, name, left, right in top.ports:
        if way != "output":
            sources.update((bit, ("input", bit)) for bit in bits(name, left, right))
    for cell, instance, pins in top.instances:
        if cell == "assign":
            targets, values = pins["Y"], pins["A"]
            if len(values) != len(targets):
                values = [None] * len(targets)
            sources.update((target, ("assign", value)) for target, value in zip(targets, values))
        elif cell in modules:
            sources.update((net, ("unit", instance, bit))
                           for way, bit, net in port_nets(modules[cell], pins, instance, cell)
                           if way == "output" and net is not None)
        else:
            sources.update((net, ("cell", f"{cell} {instance}", pins))
                           for pin, nets in pins.items() if pin in OUTPUT_PINS for net in nets)
    return sources


def synthesized_source(modules, places, sources, instance, cell, bit):
    """Unit output bit, top input bit or constant that drives an input bit of an instance in the
    synthesized top through assigns, buffers and inverters, with the cells passed and whether
    their inverters are odd in number."""
    if places.get(instance, (None,))[0] != cell:
        return None, f"the synthesized top has no {cell} {instance}"
    nets = {port_bit: net for _way, port_bit, net in port_nets(modules[cell], places[instance][1], instance, cell)}
    net = nets.get(bit)
    chain = []
    inverted = False
    seen = set()
    while net is not None and net not in seen:
        seen.add(net)
        if net.startswith("1'b"):
            if net == "1'bx":
                return None, "x in the synthesized top"
            return (("constant", net), chain, inverted), None
        source = sources.get(net)
        if source is None:
            return None, f"net {net} of the synthesized top has no source"
        if source[0] == "cell":
            name, pins = source[1], source[2]
            cell_name = name.split(" ", 1)[0]
            constant = next((value for prefix, (pin, value) in TIES.items()
                             if cell_name.startswith(prefix) and pins.get(pin) == [net]), None)
            if constant is not None:
                chain.append(name)
                return (("constant", constant), chain, inverted), None
            inverting = bool(INVERTER.match(cell_name))
            single = set(pins) == {"A", "Y"} and len(pins["A"]) == 1 and len(pins["Y"]) == 1
            if not single or not (inverting or BUFFER.match(cell_name)):
                return None, f"cell {name} of the synthesized top"
            chain.append(name)
            inverted ^= inverting
            net = pins["A"][0]
            continue
        if source[0] != "assign":
            return (source, chain, inverted), None
        net = source[1]
    return None, "no single source in the synthesized top"


def verilog_bit(bit, widths):
    match = re.match(r"^(\\\S+)\[(\d+)\]$", bit)
    if match and match.group(1) in widths:
        return f"{match.group(1)} [{match.group(2)}]"
    return verilog_name(bit)


def detach_pins(lines, widths, detached):
    """Rewrite the instance statements of lines so that each bit of detached, keyed by instance,
    port and bit position, takes its own net."""
    done = 0
    index = 0
    while index < len(lines):
        match = INSTANCE.match(lines[index])
        if not match or match.group(2) not in detached:
            index += 1
            continue
        last = index
        while not lines[last].rstrip().endswith(";"):
            last += 1
        instance = match.group(2)
        ports = detached[instance]

        def connect(pin_match):
            nonlocal done
            pin = pin_match.group(1)
            if pin not in ports:
                return pin_match.group(0)
            nets = expand(pin_match.group(2), widths)
            for position, net in ports[pin].items():
                nets[position] = net
                done += 1
            return f".{verilog_name(pin)}({{{', '.join(verilog_bit(net, widths) for net in nets)}}})"

        statement = "".join(lines[index:last + 1])
        head = match.end()
        lines[index:last + 1] = [statement[:head] + PIN.sub(connect, statement[head:])]
        index += 1
    return done


def repair_top(args):
    units = set(args.units)
    modules = read_netlist(args.netlist, top=args.top, whole=units)
    if args.top not in modules:
        sys.exit(f"equiv_live: {args.top} is not in {args.netlist}")
    top = modules[args.top]
    sources = top_sources(modules, top)

    # Unread box inputs
    # A net without a source is tied where it lies. A driven net keeps its other readers, so the
    # unread pin is moved to a net of its own.
    unread = []
    for cell, instance, pins in top.instances:
        if cell in units:
            unread += [(instance, cell, bit, net, "undriven" if net not in sources else "driven")
                       for way, bit, net in port_nets(modules[cell], pins, instance, cell)
                       if way == "input" and net is not None and not net.startswith("1'b")
                       and (net not in sources or bit not in modules[cell].read)]
    open(args.ties, "w").close()
    if not unread:
        print(f"equiv_live: every input bit of the boxed units of {args.top} is read and has a source")
        return 0

    # Readers of the undriven nets
    # Every reader must be a unit input bit that the unit does not read.
    nets = {net for _instance, _cell, _bit, net, kind in unread if kind == "undriven"}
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
    whole = {reader[2] for net in nets for reader in readers[net] if reader[0] == "unit"} - units
    if whole:
        inside = read_netlist(args.netlist, top=args.top, whole=whole)
        for cell in whole:
            modules[cell].read = inside[cell].read
    failures = []
    for net in sorted(nets):
        for reader in readers[net]:
            if reader[0] != "unit":
                failures.append(f"undriven net {net} is read by {reader[0]} {reader[1]}")
            elif reader[3] in modules[reader[2]].read:
                failures.append(f"{reader[1]} ({reader[2]}) reads input {reader[3]}, "
                                f"which sits on net {net} that has no source")
    if failures:
        print("\n".join(f"equiv_live: {failure}" for failure in failures))
        return 1

    # Synthesized sources
    if os.path.samefile(args.synthesized, args.netlist):
        synthesized = modules
    else:
        synthesized = read_netlist(args.synthesized, top=args.top, whole=units | whole)
    if args.top not in synthesized:
        sys.exit(f"equiv_live: {args.top} is not in {args.synthesized}")
    synthesized_sources = top_sources(synthesized, synthesized[args.top])
    places = {name: (cell, pins) for cell, name, pins in synthesized[args.top].instances if cell in synthesized}
    outputs = {(instance, bit): net
               for cell, instance, pins in top.instances if cell in modules
               for way, bit, net in port_nets(modules[cell], pins, instance, cell) if way == "output"}
    inputs = {bit for way, name, left, right in top.ports if way != "output" for bit in bits(name, left, right)}
    ports = {cell: {bit: (name, position) for way, name, left, right in modules[cell].ports
                    for position, bit in enumerate(bits(name, left, right))} for cell in units if cell in modules}
    ties = {}
    detached = {}
    lines = []
    kept = []
    pending = [(instance, cell, bit, net, "undriven") for net in sorted(nets)
               for _reader, instance, cell, bit in readers[net]]
    pending += [pin for pin in unread if pin[4] == "driven"]
    for instance, cell, bit, net, kind in pending:
        if cell in synthesized and bit in synthesized[cell].read and bit not in modules[cell].read:
            failures.append(f"{instance} ({cell}) reads input {bit} in {args.synthesized} "
                            f"but not in {args.netlist}, so the layout changed the unit")
            continue
        found, problem = synthesized_source(synthesized, places, synthesized_sources, instance, cell, bit)
        if found is None and kind == "driven":
            kept.append(f"{instance}.{bit} on {net}: {problem}")
            continue
        if found is None:
            failures.append(f"{instance} ({cell}) input {bit} on undriven net {net} has no unit "
                            f"output, top input or constant as source: {problem}")
            continue
        source, chain, inverted = found
        if source[0] == "constant":
            value = name = f"1'b{int(source[1][-1]) ^ inverted}"
        elif source[0] == "input":
            value, name = (source[1] if source[1] in inputs else None), source[1]
        else:
            value, name = outputs.get((source[1], source[2])), f"{source[1]}.{source[2]}"
        if value is None and kind == "driven":
            kept.append(f"{instance}.{bit} on {net}: its synthesized source {name} is not connected")
            continue
        if value is None:
            failures.append(f"{instance} ({cell}) input {bit} on undriven net {net}: its synthesized "
                            f"source {name} is not connected in {args.netlist}")
            continue
        if inverted and source[0] != "constant":
            value = f"~{verilog_name(value)}"
        through = f"through {', '.join(chain) if chain else 'no cell'}, parity {'odd' if inverted else 'even'}"
        if kind == "undriven":
            if ties.setdefault(net, value) != value:
                failures.append(f"undriven net {net} would be tied to both {ties[net]} and {value}")
                continue
            lines.append(f"{instance}.{bit} <- {name} (undriven net {net} = {value}) {through}")
            continue
        own = f"equiv_tie_{len(lines)}"
        port, position = ports[cell][bit]
        detached.setdefault(instance, {}).setdefault(port, {})[position] = own
        ties[own] = value
        lines.append(f"{instance}.{bit} <- {name} (driven net {net} detached, {own} = {value}) {through}")
    if failures:
        print("\n".join(f"equiv_live: {failure}" for failure in failures))
        return 1

    # Ties in the top
    with open(args.part) as handle:
        part = handle.readlines()
    start = next((i for i, line in enumerate(part)
                  if MODULE.match(line) and MODULE.match(line).group(1) == args.top), None)
    end = next((i for i in range(start, len(part)) if part[i].lstrip().startswith("endmodule")), None) \
        if start is not None else None
    if end is None:
        sys.exit(f"equiv_live: {args.top} is not in {args.part}")
    body = part[start:end]
    header = next(i for i, line in enumerate(body) if line.rstrip().endswith(";")) + 1
    wanted = sum(len(port) for pins in detached.values() for port in pins.values())
    done = detach_pins(body, top.widths, detached)
    if done != wanted:
        sys.exit(f"equiv_live: {done} of {wanted} detached pins were found in {args.part}")
    body[header:header] = [f"  wire {own};\n" for pins in detached.values()
                           for port in pins.values() for own in port.values()]
    body += [f"  assign {verilog_name(net)} = {value if value.startswith('~') else verilog_name(value)};\n"
             for net, value in ties.items()]
    part[start:end] = body
    with open(args.part + ".tied", "w") as handle:
        handle.writelines(part)
    os.replace(args.part + ".tied", args.part)
    with open(args.ties, "w") as handle:
        handle.write("".join(f"{line}\n" for line in lines))
    for line in kept:
        print(f"equiv_live: kept compared, {line}")
    undriven = sum(" (undriven net " in line for line in lines)
    print(f"equiv_live: {undriven} unread input bits of boxed units on undriven nets and "
          f"{len(lines) - undriven} on driven nets are tied to their synthesized sources, "
          f"and {len(kept)} unread bits on driven nets stay compared")
    return 0


def main():
    parser = argparse.ArgumentParser(description="netlist steps of the unit-by-unit equivalence proofs")
    steps = parser.add_subparsers(dest="step", required=True)
    part = steps.add_parser("part", help="copy the proved modules out of the netlist and count their cells")
    part.add_argument("netlist")
    part.add_argument("modules", nargs="+")
    part.add_argument("--boxes", nargs="*", default=[])
    part.add_argument("--out", required=True)
    part.add_argument("--cells", required=True)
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
    steps = {"part": write_part, "unit": prove_unit, "boxes": check_boxes, "repair-top": repair_top}
    return steps[args.step](args)


if __name__ == "__main__":
    sys.exit(main())
