#!/usr/bin/env python3
"""Accuracy and tagged write rate of the trace tests in a test build folder."""

import argparse
import re
import sys
from pathlib import Path

COLUMNS = re.compile(r"^ref: \d+ tagged writes, (\d+) columns, (\d+) trained conditional branches")


def read_log(path):
    metrics = {}
    variants = []
    columns = branches = None
    for line in path.read_text(errors="replace").splitlines():
        fields = line.split()
        if len(fields) >= 3 and fields[0] == "METRIC":
            metrics.setdefault(fields[1], fields[2:])
            if fields[1] == "mpki_model_variant":
                variants.append(float(fields[3]))
        match = COLUMNS.match(line)
        if match:
            columns, branches = int(match.group(1)), int(match.group(2))
    return metrics, variants, columns, branches


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", help="folder that holds one folder per test with its sim.log")
    options = parser.parse_args()

    rows = []
    for log in sorted(Path(options.build).glob("*/sim.log")):
        metrics, variants, columns, branches = read_log(log)
        if "trace" not in metrics:
            continue
        needed = ["insns_committed", "cond_mispredicts", "cond_mispredicts_model", "mpki_ratio"]
        missing = [name for name in needed if name not in metrics]
        if missing or columns is None:
            sys.exit(f"{log}: no {' '.join(missing) or 'tagged write line'}")
        rows.append({
            "test": log.parent.name,
            "insns": int(metrics["insns_committed"][0]),
            "unit": int(metrics["cond_mispredicts"][0]),
            "model": int(metrics["cond_mispredicts_model"][0]),
            "ratio": float(metrics["mpki_ratio"][0]),
            "columns": columns,
            "branches": branches,
            "variants": variants,
        })
    if not rows:
        sys.exit(f"no trace test logs below {options.build}")

    print(f"{'test':24} {'insns':>8} {'MPKI':>7} {'model':>7} {'ratio':>6} {'columns/branch':>15}"
          "  model over allocation variants")
    for row in rows:
        spread = ""
        if row["variants"]:
            spread = f"  {min(row['variants']):.2f} to {max(row['variants']):.2f}"
        print(f"{row['test']:24} {row['insns']:8} {1000 * row['unit'] / row['insns']:7.2f} "
              f"{1000 * row['model'] / row['insns']:7.2f} {row['ratio']:6.3f} "
              f"{row['columns'] / max(row['branches'], 1):15.3f}{spread}")
    insns = sum(row["insns"] for row in rows)
    unit = sum(row["unit"] for row in rows)
    model = sum(row["model"] for row in rows)
    columns = sum(row["columns"] for row in rows)
    branches = sum(row["branches"] for row in rows)
    print(f"{'suite':24} {insns:8} {1000 * unit / insns:7.2f} {1000 * model / insns:7.2f} "
          f"{unit / max(model, 1):6.3f} {columns / max(branches, 1):15.3f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
