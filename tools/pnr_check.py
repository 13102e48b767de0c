#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

SECTION = re.compile(r"^== (.+)$")
NUMBER = r"(-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?)"
SLACK_HEADER = re.compile(r"^Group\s+Slack$")
RULE = re.compile(r"^-+$")
SLACK = re.compile(r"^(\S+)\s+" + NUMBER + r"$")
COUNT = re.compile(r"^(nets|open) (\d+)$")
DIE = re.compile(r"^die " + NUMBER + " x " + NUMBER + " um$")
CELL_AREA = re.compile(r"^cells " + NUMBER + " um2$")
UTILIZATION = re.compile(r"^utilization " + NUMBER + " %$")
USAGE_HEADER = re.compile(r"^Cell type report:\s+Count\s+Area$")
USAGE = re.compile(r"^\s+(\S.*?)\s+(\d+)\s+" + NUMBER + "$")

# Cells that carry no logic and are not counted as cells
PHYSICAL = ("Fill cell", "Tap cell", "Endcap cell")


def fail(reason):
    print(f"pnr-check: FAILED, {reason}")
    sys.exit(1)


def read_sections(path):
    try:
        lines = Path(path).read_text().splitlines()
    except OSError as error:
        fail(f"cannot read {path} ({error})")
    sections = {}
    name = None
    for number, line in enumerate(lines, 1):
        match = SECTION.match(line)
        if match:
            name = match.group(1)
            if name in sections:
                fail(f"{path}:{number}: section '{name}' appears twice")
            sections[name] = []
        elif name is None:
            if line.strip():
                fail(f"{path}:{number}: line before the first section: {line!r}")
        else:
            sections[name].append((number, line))
    return sections


def section(sections, path, name):
    if name not in sections:
        fail(f"{path}: section '{name}' is missing")
    return sections[name]


def unparsed(path, number, line):
    fail(f"{path}:{number}: unparsed line: {line!r}")


def read_slacks(path, lines):
    slacks = {}
    for number, line in lines:
        if not line.strip() or SLACK_HEADER.match(line) or RULE.match(line):
            continue
        match = SLACK.match(line)
        if not match:
            unparsed(path, number, line)
        slacks[match.group(1)] = float(match.group(2))
    return slacks


def read_routing(path, lines):
    counts = {}
    for number, line in lines:
        match = COUNT.match(line)
        if not match:
            unparsed(path, number, line)
        counts[match.group(1)] = int(match.group(2))
    if set(counts) != {"nets", "open"}:
        fail(f"{path}: the routing section lacks the net or open count")
    return counts


def read_area(path, lines):
    area = {}
    for number, line in lines:
        if match := DIE.match(line):
            area["die"] = float(match.group(1)) * float(match.group(2))
        elif match := CELL_AREA.match(line):
            area["cells"] = float(match.group(1))
        elif match := UTILIZATION.match(line):
            area["utilization"] = float(match.group(1))
        else:
            unparsed(path, number, line)
    if set(area) != {"die", "cells", "utilization"}:
        fail(f"{path}: the area section lacks the die, cell area or utilization")
    return area


def read_usage(path, lines):
    usage = {}
    header = False
    for number, line in lines:
        if not line.strip():
            continue
        if USAGE_HEADER.match(line):
            header = True
            continue
        match = USAGE.match(line)
        if not header or not match:
            unparsed(path, number, line)
        usage[match.group(1)] = int(match.group(2))
    if "Total" not in usage:
        fail(f"{path}: the cell usage has no total")
    return usage


def read_drc(path):
    try:
        lines = Path(path).read_text().splitlines()
    except OSError as error:
        fail(f"cannot read the router's DRC report ({error})")
    violations = sum(1 for line in lines if line.startswith("violation type:"))
    if violations == 0 and any(line.strip() for line in lines):
        fail(f"{path}: the DRC report has lines but no violation in the known form")
    return violations


def read_new_ports(folder):
    """Lines of the stage logs in which a step gave a kept unit a new port"""
    logs = sorted(Path(folder).glob("*.log"))
    if not logs:
        fail(f"no stage log in {folder}")
    return [f"{log.name}: {line.strip()}" for log in logs
            for line in log.read_text(errors="replace").splitlines() if "LPN-0191" in line]


def read_seconds(path):
    try:
        return int(Path(path).read_text().strip())
    except (OSError, ValueError) as error:
        fail(f"no run time in {path} ({error})")


def main():
    parser = argparse.ArgumentParser(description="Check the layout's reports.")
    parser.add_argument("--corners", required=True, help="corner report of the final stage")
    parser.add_argument("--drc", required=True, help="the router's DRC report")
    parser.add_argument("--corner-names", nargs="+", default=["WC", "BC"])
    parser.add_argument("--macros", type=int, required=True,
                        help="macros in the synthesized netlist")
    parser.add_argument("--logs", required=True, help="folder of the stage logs")
    parser.add_argument("--layout-seconds", required=True, help="wall time of the flow")
    parser.add_argument("--total-seconds", help="wall time of synthesis and layout")
    options = parser.parse_args()

    sections = read_sections(options.corners)
    expected = {f"{check} {corner}" for corner in options.corner_names
                for check in ("setup", "hold")} | {"routing", "area", "cell usage"}
    extra = set(sections) - expected
    if extra:
        fail(f"{options.corners}: unknown sections {', '.join(sorted(extra))}")

    problems = []
    worst = {}
    for corner in options.corner_names:
        for check in ("setup", "hold"):
            name = f"{check} {corner}"
            slacks = read_slacks(options.corners, section(sections, options.corners, name))
            if not slacks:
                fail(f"{options.corners}: section '{name}' holds no timed path")
            group, slack = min(slacks.items(), key=lambda item: item[1])
            worst[name] = (slack, group)
            if slack < 0:
                problems.append(f"negative {check} slack {slack:.2f} ps at {corner} ({group})")

    routing = read_routing(options.corners, section(sections, options.corners, "routing"))
    if routing["nets"] == 0:
        fail(f"{options.corners}: no signal net counted")
    if routing["open"]:
        problems.append(f"{routing['open']} of {routing['nets']} nets not routed")

    violations = read_drc(options.drc)
    if violations:
        problems.append(f"{violations} router DRC violations")

    area = read_area(options.corners, section(sections, options.corners, "area"))
    usage = read_usage(options.corners, section(sections, options.corners, "cell usage"))
    macros = usage.get("Macro", 0)
    cells = usage["Total"] - macros - sum(usage.get(kind, 0) for kind in PHYSICAL)
    if macros != options.macros:
        problems.append(f"{macros} macros placed, {options.macros} in the netlist")

    new_ports = read_new_ports(options.logs)
    for line in new_ports:
        print(f"pnr-check: {line}")
    if new_ports:
        problems.append(f"{len(new_ports)} log lines of new unit ports, which the unit proofs refuse")

    layout_seconds = read_seconds(options.layout_seconds)
    total_seconds = read_seconds(options.total_seconds) if options.total_seconds else None

    print(f"pnr-check: die area {area['die']:.0f} um2, cells and macros {area['cells']:.0f} um2 "
          f"({area['utilization']:.1f} % of the core), fillers left out")
    print(f"pnr-check: {cells} cells, {macros} macros, {usage['Total']} instances in all")
    for corner in options.corner_names:
        setup, setup_group = worst[f"setup {corner}"]
        hold, hold_group = worst[f"hold {corner}"]
        print(f"pnr-check: {corner} worst setup slack {setup:.2f} ps ({setup_group}), "
              f"worst hold slack {hold:.2f} ps ({hold_group})")
    print(f"pnr-check: {routing['nets']} nets, {routing['open']} open, "
          f"{violations} router DRC violations")
    timing = f"pnr-check: layout {layout_seconds / 60:.1f} min"
    if total_seconds is not None:
        timing += f", synthesis and layout {total_seconds / 60:.1f} min"
    print(timing)
    if problems:
        if any("slack" in problem for problem in problems):
            failing = Path(options.corners).with_name("6_failing_paths.rpt")
            print(f"pnr-check: start, end and slack of the failing paths in {failing}")
        fail("; ".join(problems))
    print("pnr-check: passed")


if __name__ == "__main__":
    main()
