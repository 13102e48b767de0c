#!/usr/bin/env python3
import argparse
import collections
import os
import re
import sys

TARGET = 90.0


# COVERAGE FILE

def parse_point(text):
    fields = {}
    for item in text.split("\x01"):
        if "\x02" in item:
            key, value = item.split("\x02", 1)
            fields[key] = value
    return fields


def read_points(path):
    points = collections.defaultdict(int)
    spans = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        for raw in handle:
            match = pattern.match(raw.rstrip("\n"))
            if not match:
                continue
            fields = parse_point(match.group(1))
            kind = fields.get("page", "").split("/")[0]
            key = (os.path.normpath(fields.get("f", "")), int(fields.get("l", 0)),
                   int(fields.get("n", 0)), kind, fields.get("o", ""))
            points[key] += int(match.group(2))
            spans[key] = fields.get("S", fields.get("l", "0"))
    return points, spans


def holds_points(path):
    if not os.path.exists(path):
        return False
    with open(path, encoding="latin-1") as handle:
        return any(raw.startswith("C '") for raw in handle)


def span_lines(span):
    lines = set()
    for part in span.split(","):
        part = part.strip()
        if not part:
            continue
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines


# EXCLUSIONS

class Exclusion:
    def __init__(self, number, file_name, anchor, kind, reason):
        self.number = number
        self.file_name = file_name
        self.anchor = anchor
        self.kind = kind
        self.reason = reason
        self.lines = set()
        self.points = 0
        self.hit = []

    def takes(self, line, comment):
        return line in self.lines and self.kind in ("all", comment)


def read_exclusions(path):
    exclusions = []
    errors = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 4 or not all(fields):
                errors.append(f"{path}:{number}: expected 'file | anchor | points | reason'")
                continue
            exclusions.append(Exclusion(number, *fields))
    return exclusions, errors


def resolve_exclusions(exclusions, sources):
    # An anchor 'first .. last' spans from each line holding first to the next line holding last
    for exclusion in exclusions:
        text = sources.get(exclusion.file_name, [])
        first, _, last = (part.strip() for part in exclusion.anchor.partition(" .. "))
        index = 0
        while index < len(text):
            if first in text[index]:
                end = index
                if last:
                    while end < len(text) and last not in text[end]:
                        end += 1
                    if end == len(text):
                        end = index
                exclusion.lines.update(range(index + 1, end + 2))
                index = end
            index += 1


# COVER POINTS

def read_cover_points(path):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            name, pattern, meaning = [field.strip() for field in line.split("|")]
            rows.append((name, re.compile(pattern), meaning))
    return rows


def count_cover_points(rows, logs):
    totals = {name: 0 for name, _, _ in rows}
    for log in logs:
        with open(log, encoding="latin-1") as handle:
            text = handle.read()
        for name, pattern, _ in rows:
            for match in pattern.finditer(text):
                totals[name] += int(match.group(1))
    return totals


# REPORT

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("coverage")
    parser.add_argument("--rtl", required=True, help="folder of the measured RTL")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points")
    parser.add_argument("--log", action="append", default=[], help="top-level run log")
    parser.add_argument("--unit-log", action="append", default=[], help="unit run log")
    parser.add_argument("--known", action="append", default=[],
                        help="run listed as a known issue, which may fail its checks")
    parser.add_argument("--reference", action="store_true", help="print figures only")
    parser.add_argument("--uncovered", help="write every uncovered point here")
    args = parser.parse_args()

    rtl = os.path.normpath(os.path.abspath(args.rtl))
    files = sorted(name for name in os.listdir(rtl) if name.endswith(".sv"))
    sources = {}
    for name in files:
        with open(os.path.join(rtl, name), encoding="utf-8") as handle:
            sources[name] = handle.read().split("\n")

    exclusions, errors = read_exclusions(args.exclusions)
    for exclusion in exclusions:
        if exclusion.file_name not in sources:
            errors.append(f"exclusion line {exclusion.number}: no file {exclusion.file_name}")
    resolve_exclusions(exclusions, sources)
    for exclusion in exclusions:
        if exclusion.file_name in sources and not exclusion.lines:
            errors.append(f"exclusion line {exclusion.number}: '{exclusion.anchor}' "
                          f"is not found in {exclusion.file_name}")

    points, spans = read_points(args.coverage)

    # Per file figures
    # A point is excluded by its first line, so a block that starts outside an
    # exclusion keeps every line it spans.
    lines_all = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    by_file = collections.defaultdict(list)
    for exclusion in exclusions:
        by_file[exclusion.file_name].append(exclusion)

    for key, count in points.items():
        path, line, column, kind, comment = key
        if os.path.basename(os.path.dirname(path)) != "rtl":
            continue
        name = os.path.basename(path)
        if name not in sources or kind not in ("v_line", "v_branch"):
            continue
        owner = next((e for e in by_file[name] if e.takes(line, comment)), None)
        if owner:
            owner.points += 1
            if count:
                owner.hit.append(f"{name}:{line} {comment}")
            continue
        if kind == "v_branch":
            point = (line, column, comment)
            branches[name][point] = branches[name].get(point, 0) + count
        else:
            for covered_line in span_lines(spans[key]):
                lines_all[name][covered_line] = lines_all[name].get(covered_line, 0) + count

    for exclusion in exclusions:
        if exclusion.lines and not exclusion.points:
            errors.append(f"exclusion line {exclusion.number}: '{exclusion.anchor}' in "
                          f"{exclusion.file_name} holds no coverage point")
        if exclusion.hit:
            errors.append(f"exclusion line {exclusion.number}: excluded code was reached at "
                          + ", ".join(sorted(set(exclusion.hit))))

    print(f"{'file':24} {'lines':>13} {'line %':>7} {'branches':>13} {'branch %':>8}")
    line_hit = line_total = branch_hit = branch_total = 0
    uncovered = []
    for name in files:
        file_lines = lines_all.get(name, {})
        file_branches = branches.get(name, {})
        covered_lines = sum(1 for count in file_lines.values() if count)
        covered_branches = sum(1 for count in file_branches.values() if count)
        line_hit += covered_lines
        line_total += len(file_lines)
        branch_hit += covered_branches
        branch_total += len(file_branches)
        if not file_lines and not file_branches:
            print(f"{name:24} {'no points':>13}")
            continue
        print(f"{name:24} {covered_lines:>6}/{len(file_lines):<6} "
              f"{percent(covered_lines, len(file_lines)):>7.1f} "
              f"{covered_branches:>6}/{len(file_branches):<6} "
              f"{percent(covered_branches, len(file_branches)):>8.1f}")
        for line in sorted(line for line, count in file_lines.items() if not count):
            uncovered.append(f"{name}:{line}: line: {sources[name][line - 1].strip()}")
        for (line, column, comment), count in sorted(file_branches.items()):
            if not count:
                uncovered.append(f"{name}:{line}: branch {comment}: "
                                 f"{sources[name][line - 1].strip()}")

    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    print(f"{'total':24} {line_hit:>6}/{line_total:<6} {line_percent:>7.1f} "
          f"{branch_hit:>6}/{branch_total:<6} {branch_percent:>8.1f}")
    print(f"excluded: {len(exclusions)} entries, {sum(e.points for e in exclusions)} points")

    print(f"uncovered: {len(uncovered)} points")
    for point in uncovered:
        print(f"  {point}")
    if args.uncovered:
        with open(args.uncovered, "w", encoding="utf-8") as handle:
            handle.write("\n".join(uncovered) + ("\n" if uncovered else ""))

    # Run results
    # A run passes when it exits 0 and its last count line shows no failure.
    count_line = re.compile(r"^(\d+) passed, (\d+) failed", re.M)
    if args.log or args.unit_log:
        print(f"{'run':28} {'exit':>4}  result")
    empty_runs = []
    for log in args.log + args.unit_log:
        name = os.path.splitext(os.path.basename(log))[0]
        data = os.path.splitext(log)[0] + ".dat"
        if name == "run":
            name = "unit " + os.path.basename(os.path.dirname(log))
            data = os.path.join(os.path.dirname(log), "coverage.dat")
        status = "missing"
        rc_path = os.path.splitext(log)[0] + ".rc"
        if os.path.exists(rc_path):
            with open(rc_path, encoding="utf-8") as handle:
                status = handle.read().strip()
        text = ""
        if os.path.exists(log):
            with open(log, encoding="latin-1") as handle:
                text = handle.read()
        counts = count_line.findall(text)
        result = f"{counts[-1][0]} passed, {counts[-1][1]} failed" if counts else "no count line"
        # A known issue may fail its checks, but it must still run to its count line
        known = name in args.known and counts and status != "missing"
        print(f"{name:28} {status:>4}  {result}{'  (known issue)' if known else ''}")

        if not holds_points(data):
            if not text:
                why = "no run log"
            elif "is not in the list of commit" in text:
                why = "not in the test list of the measured commit"
            elif counts and counts[-1][1] != "0":
                failed = int(counts[-1][1])
                why = f"ended with exit {status} after {failed} failed check{'s' if failed > 1 else ''}"
            elif status != "0":
                why = f"stopped before its count line with exit {status}"
            else:
                why = "passed, but the simulator wrote no data"
                errors.append(f"run {name} wrote no coverage data")
            empty_runs.append((name, why + (", known issue" if known else "")))

        if known:
            continue
        if status != "0" or not counts or counts[-1][1] != "0":
            errors.append(f"run {name} did not pass")

    # Runs without data
    # The simulator writes coverage only at a clean finish, so a run that ends on a failed check
    # adds nothing to the figures above.
    if args.log or args.unit_log:
        print(f"runs without coverage data: {len(empty_runs)}")
        for name, why in empty_runs:
            print(f"  {name}: {why}")

    # Cover points of the top-level runs
    if args.cover_points:
        rows = read_cover_points(args.cover_points)
        if not args.log:
            errors.append("cover points requested without any run log")
        totals = count_cover_points(rows, args.log)
        print(f"{'cover point':28} {'count':>10}")
        for name, _, meaning in rows:
            print(f"{name:28} {totals[name]:>10}  {meaning}")
            if not totals[name]:
                errors.append(f"cover point {name} was never reached")

    if args.reference:
        return 0

    for error in errors:
        print(f"error: {error}")

    passed = failed = 0
    for label, value, total in (("line", line_percent, line_total),
                                ("branch", branch_percent, branch_total)):
        if not total:
            failed += 1
            print(f"error: no {label} points were measured")
        elif value < TARGET:
            failed += 1
            print(f"error: {label} coverage {value:.1f}% is below {TARGET:.0f}%")
        else:
            passed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or errors else 0


if __name__ == "__main__":
    sys.exit(main())
