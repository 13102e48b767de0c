#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

TRACES = ["nested_loops", "outer_history", "recursion", "dispatch", "random_branches"]
CAUSES = ["ubtb", "btb", "override", "stalled", "other"]
REASONS = ["tage_vs_bimodal", "tage_vs_s1_table", "tage_vs_ubtb_keep", "tage_vs_veto", "corrector",
           "indirect", "other"]
VETOES = ["ubtb_vetoes", "ubtb_vetoes_confirmed", "ubtb_vetoes_overturned",
          "ubtb_vetoes_taken_elsewhere", "ubtb_vetoes_withheld_unstable",
          "ubtb_vetoes_withheld_after_redirect"]
NEEDED = (["taken_blocks", "bubbles", "bubbles_taken_only", "mpki_rtl", "mpki_model",
           "mpki_ratio", "tage_columns", "tage_cond_trained", "s2_override_blocks",
           "s2_override_to_taken", "s2_override_to_not_taken"]
          + [f"bubbles_{cause}" for cause in CAUSES]
          + [f"s2_override_{reason}" for reason in REASONS]
          + [f"bubbles_s2_override_{reason}" for reason in REASONS]
          + VETOES)


class MissingFigure(Exception):
    pass


def read_metrics(log):
    if not log.is_file():
        raise MissingFigure(f"{log} is missing")
    metrics = {}
    for line in log.read_text(errors="replace").splitlines():
        words = line.split()
        if len(words) >= 3 and words[0] == "METRIC":
            metrics.setdefault(words[1], words[2:])
    return metrics


def figures(name, metrics):
    values = {}
    for key in NEEDED:
        if key not in metrics:
            raise MissingFigure(f"trace_{name}: no METRIC line for {key}")
        try:
            values[key] = float(metrics[key][0])
        except ValueError:
            raise MissingFigure(f"trace_{name}: METRIC {key} is not a number: "
                                f"{' '.join(metrics[key])}")
    for key in ["taken_blocks", "tage_cond_trained"]:
        if values[key] <= 0:
            raise MissingFigure(f"trace_{name}: {key} is {values[key]:.0f}, so no ratio can "
                                "be formed")
    return values


def ratio(numerator, denominator):
    return numerator / denominator


def main():
    parser = argparse.ArgumentParser(
        description="Print the trace suite's bubble, accuracy and tagged-write figures from the "
                    "METRIC lines of the trace tests' sim.log files.")
    parser.add_argument("folder", help="test build folder that holds trace_NAME/sim.log")
    options = parser.parse_args()
    folder = Path(options.folder)

    try:
        rows = {name: figures(name, read_metrics(folder / f"trace_{name}" / "sim.log"))
                for name in TRACES}
    except MissingFigure as error:
        print(f"suite_metrics: FAILED, {error}", file=sys.stderr)
        return 1

    total = {key: sum(rows[name][key] for name in TRACES) for key in NEEDED}
    taken = total["taken_blocks"]

    print(f"Trace suite figures from {folder}, pooled over {len(TRACES)} traces")
    print(f"  bubbles per taken branch, every bubble after any block: "
          f"{ratio(total['bubbles'], taken):.3f} ({total['bubbles']:.0f} bubbles, "
          f"{taken:.0f} taken blocks)")
    print(f"  bubbles per taken branch, bubbles after taken blocks only: "
          f"{ratio(total['bubbles_taken_only'], taken):.3f}")
    print(f"  tagged writes per trained conditional branch: "
          f"{ratio(total['tage_columns'], total['tage_cond_trained']):.3f} "
          f"({total['tage_columns']:.0f} columns, {total['tage_cond_trained']:.0f} branches)")
    print()

    print(f"{'trace':16} {'taken':>7} {'per taken':>9} {'taken only':>10} {'MPKI':>7} "
          f"{'model':>7} {'ratio':>6} {'tagged':>7}")
    for name in TRACES:
        row = rows[name]
        print(f"{name:16} {row['taken_blocks']:7.0f} "
              f"{ratio(row['bubbles'], row['taken_blocks']):9.3f} "
              f"{ratio(row['bubbles_taken_only'], row['taken_blocks']):10.3f} "
              f"{row['mpki_rtl']:7.2f} {row['mpki_model']:7.2f} {row['mpki_ratio']:6.3f} "
              f"{ratio(row['tage_columns'], row['tage_cond_trained']):7.3f}")
    print()

    print("Bubbles per taken branch by cause (bubbles after blocks of the cause, over all taken "
          "blocks)")
    print(f"{'trace':16} " + " ".join(f"{cause:>8}" for cause in CAUSES))
    for name in TRACES + ["suite"]:
        row = total if name == "suite" else rows[name]
        print(f"{name:16} " + " ".join(
            f"{ratio(row['bubbles_' + cause], row['taken_blocks']):8.3f}" for cause in CAUSES))
    print()

    print("S2 overrides of blocks followed without a stall, by reason: count (bubbles)")
    print(f"{'trace':16} " + " ".join(f"{reason:>18}" for reason in REASONS)
          + f" {'to taken':>9} {'to not taken':>12}")
    for name in TRACES + ["suite"]:
        row = total if name == "suite" else rows[name]
        cells = [f"{row['s2_override_' + reason]:.0f} ({row['bubbles_s2_override_' + reason]:.0f})"
                 for reason in REASONS]
        print(f"{name:16} " + " ".join(f"{cell:>18}" for cell in cells)
              + f" {row['s2_override_to_taken']:9.0f} {row['s2_override_to_not_taken']:12.0f}")
    print()

    print("Vetoed micro-BTB hits of the blocks whose reads the bubble check followed, which S2 "
          "confirmed (not taken), overturned (taken at the vetoed branch) or took at another "
          "branch, and the hits that an unstable entry or the cycle after a back-end redirect "
          "kept from a veto")
    print(f"{'trace':16} {'vetoes':>8} {'confirmed':>10} {'overturned':>10} {'elsewhere':>10} "
          f"{'unstable':>9} {'blind':>6}")
    for name in TRACES + ["suite"]:
        row = total if name == "suite" else rows[name]
        print(f"{name:16} " + " ".join(
            f"{row[key]:{width}.0f}" for key, width in zip(VETOES, [8, 10, 10, 10, 9, 6])))
    return 0


if __name__ == "__main__":
    sys.exit(main())
