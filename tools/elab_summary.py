#!/usr/bin/env python3
import argparse
import json
import re
import sys
from collections import Counter
from pathlib import Path

SHOWN = re.compile(r"^Warning: \[([A-Z]+-\d+)\]")
FOLDED = re.compile(r"^Note: \[([A-Z]+-\d+)\] (\d+) more like these$")


def fail(reason):
    print(f"elab: FAILED, {reason}")
    sys.exit(1)


def read_record(path, status):
    try:
        record = json.loads(Path(path).read_text())
        end = record["end"]
        exit_code = record["exit_code"]
        total = record["counts"]["warnings"]
        by_code = record["counts"]["warnings_by_code"]
    except (OSError, ValueError, KeyError, TypeError) as error:
        fail(f"no warning count in the run record {path} ({error})")
    if exit_code != status or end != "pass":
        fail(f"the run record says {end} with exit status {exit_code}")
    if not isinstance(total, int) or not isinstance(by_code, dict) or \
            sum(by_code.values()) != total:
        fail(f"the warning counts of the run record {path} do not add up")
    return total, by_code


# The log shows at most 20 warnings of one code and folds the rest into a note
def log_counts(path):
    shown = Counter()
    folded = Counter()
    for line in Path(path).read_text().splitlines():
        match = SHOWN.match(line)
        if match:
            shown[match.group(1)] += 1
        match = FOLDED.match(line)
        if match:
            folded[match.group(1)] += int(match.group(2))
    return {code: shown[code] + folded[code] for code in shown}


# A latch is allowed only as the enable latch of a declared clock-gate cell
def stray_latches(prefix):
    try:
        gates = Path(prefix + "gates.txt").read_text().split()
        latches = Path(prefix + "latch.txt").read_text().split()
    except OSError as error:
        fail(f"no latch list ({error})")
    return [latch for latch in latches if latch.removesuffix(".open") not in gates]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log", required=True)
    parser.add_argument("--record", required=True)
    parser.add_argument("--lists", required=True, help="prefix of the lint lists")
    parser.add_argument("--status", type=int, required=True)
    args = parser.parse_args()

    total, by_code = read_record(args.record, args.status)
    logged = log_counts(args.log)
    if logged != by_code:
        fail(f"the log counts warnings {logged}, the run record {by_code}")

    stray = stray_latches(args.lists)
    if stray:
        fail("latches outside the clock gates: " + " ".join(stray))

    kinds = ", ".join(f"{code} {count}" for code, count in sorted(by_code.items()))
    print(f"elab: passed with {total} warnings" + (f" ({kinds})" if kinds else ""))


if __name__ == "__main__":
    main()
