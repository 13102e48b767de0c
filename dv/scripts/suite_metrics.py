#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from run_tests import read_list  # noqa: E402

CAUSES = ["ubtb", "btb", "override", "stalled", "other"]
REASONS = ["tage_vs_bimodal", "tage_vs_s1_table", "tage_vs_ubtb_keep", "tage_vs_veto", "corrector",
           "indirect", "other"]
VETOES = ["ubtb_vetoes", "ubtb_vetoes_confirmed", "ubtb_vetoes_overturned",
          "ubtb_vetoes_taken_elsewhere", "ubtb_vetoes_withheld_unstable",
          "ubtb_vetoes_withheld_after_redirect"]
NEEDED = (["insns_committed", "cond_mispredicts", "cond_mispredicts_model", "taken_blocks",
           "bubbles", "bubbles_taken_only", "mpki_rtl", "mpki_model", "mpki_ratio", "tage_columns",
           "tage_cond_trained", "s2_override_blocks", "s2_override_to_taken",
           "s2_override_to_not_taken", "bubble_checked"]
          + [f"bubbles_{cause}" for cause in CAUSES]
          + [f"s2_override_{reason}" for reason in REASONS]
          + [f"bubbles_s2_override_{reason}" for reason in REASONS]
          + VETOES)
L2_RATES = {"l2_triggers": "triggers", "l2_loads": "loads", "l2_reads": "reads",
            "l2_yields": "yields", "l2_slot_blocks": "slots", "l2_moves": "moves",
            "l2_writes": "written", "l2_victims_lost": "lost", "l2_victims_dropped": "dropped"}
UNKNOWN = ["unknown_mispredicts_rtl", "unknown_mispredicts_model", "unknown_mispredicts_nol2"]
# Read as n/a while no run prints them, and needed from every run once one does
OPTIONAL = list(L2_RATES) + UNKNOWN + ["bubble_skipped"]
GOAL_TRACES = ("large_spread", "large_footprint")
GOAL_SHARE = 1 / 3


class MissingFigure(Exception):
    pass


def read_metrics(log):
    metrics = {}
    variants = []
    for line in log.read_text(errors="replace").splitlines():
        words = line.split()
        if len(words) >= 3 and words[0] == "METRIC":
            metrics.setdefault(words[1], words[2:])
            if words[1] == "mpki_model_variant" and len(words) >= 4:
                variants.append(float(words[3]))
    return metrics, variants


def number(name, metrics, key):
    try:
        return float(metrics[key][0])
    except ValueError:
        raise MissingFigure(f"{name}: METRIC {key} is not a number: {' '.join(metrics[key])}")


def figures(name, metrics, needed):
    missing = [key for key in needed if key not in metrics]
    if missing:
        raise MissingFigure(f"{name}: no METRIC line for {' '.join(missing)}")
    values = {key: number(name, metrics, key) for key in needed}
    for key in ["taken_blocks", "tage_cond_trained", "insns_committed"]:
        if key in values and values[key] <= 0:
            raise MissingFigure(f"{name}: {key} is {values[key]:.0f}, so no ratio can be formed")
    return values


def fmt(value, spec):
    return "n/a" if value is None else format(value, spec)


def ratio(numerator, denominator):
    if numerator is None or denominator is None or denominator == 0:
        return None
    return numerator / denominator


def share_removed(row):
    left = ratio(row["unknown_mispredicts_rtl"], row["unknown_mispredicts_nol2"])
    return None if left is None else 1 - left


def main():
    parser = argparse.ArgumentParser(
        description="Print the trace suite's figures from the METRIC lines of the listed tests' "
                    "sim.log files.")
    parser.add_argument("folder", help="test build folder that holds NAME/sim.log")
    parser.add_argument("--list", action="append", required=True, help="test list, may be repeated")
    options = parser.parse_args()
    folder = Path(options.folder)
    tests = [test for path in options.list for test in read_list(path)]
    runs = [test for test in tests if test["top"] == "tb_bpu"]
    traces = [test for test in runs if "+test=trace" in test["plusargs"]]
    if not traces:
        print("suite_metrics: no trace test in the lists")
        return 0

    # LOGS AND FIGURES
    logs = {}
    for test in runs:
        log = folder / test["name"] / "sim.log"
        if log.is_file():
            logs[test["name"]] = read_metrics(log)
    printed = {key for metrics, _ in logs.values() for key in metrics}
    optional = [key for key in OPTIONAL if key in printed]

    rows, skipped, errors = {}, [], []
    for test in runs:
        name = test["name"]
        needed = (NEEDED if test in traces else ["bubble_checked"]) + [
            key for key in optional if test in traces or key == "bubble_skipped"]
        try:
            if name not in logs:
                raise MissingFigure(f"{name}: {folder / name / 'sim.log'} is missing")
            rows[name] = figures(name, logs[name][0], needed)
            rows[name]["variants"] = logs[name][1]
            rows[name].update({key: None for key in OPTIONAL if key not in optional})
        except MissingFigure as error:
            # A known issue may end before its report, so it is left out and named
            (skipped if test["known"] else errors).append(str(error))
    if errors:
        for error in errors:
            print(f"suite_metrics: FAILED, {error}", file=sys.stderr)
        return 1

    shown = [test["name"] for test in traces if test["name"] in rows]
    pooled = [test["name"] for test in traces if test["name"] in rows and not test["known"]]
    known = [name for name in shown if name not in pooled]
    suite = {key: sum(rows[name][key] for name in pooled) for key in NEEDED + optional}
    suite.update({key: None for key in OPTIONAL if key not in optional}, variants=[])
    table = [(name + (" (known)" if name in known else ""), rows[name]) for name in shown]
    if pooled:
        table.append(("suite", suite))
    taken = suite["taken_blocks"]

    # SUITE
    print(f"Trace suite figures from {folder}, pooled over {len(pooled)} traces")
    for name in known:
        print(f"  {name} is a known issue, shown below but left out of the suite")
    for message in skipped:
        print(f"  known issue without figures, left out: {message}")
    if pooled:
        print(f"  bubbles per taken branch, every bubble after any block: "
              f"{suite['bubbles'] / taken:.3f} ({suite['bubbles']:.0f} bubbles, "
              f"{taken:.0f} taken blocks)")
        print(f"  bubbles per taken branch, bubbles after taken blocks only: "
              f"{suite['bubbles_taken_only'] / taken:.3f}")
        print(f"  tagged writes per trained conditional branch: "
              f"{suite['tage_columns'] / suite['tage_cond_trained']:.3f} "
              f"({suite['tage_columns']:.0f} columns, {suite['tage_cond_trained']:.0f} branches)")
        print(f"  conditional MPKI {1000 * suite['cond_mispredicts'] / suite['insns_committed']:.2f}"
              f" against {1000 * suite['cond_mispredicts_model'] / suite['insns_committed']:.2f}"
              f" of the immediate-training model, ratio "
              f"{fmt(ratio(suite['cond_mispredicts'], suite['cond_mispredicts_model']), '.3f')}")
    print()

    # PER TRACE
    print(f"{'trace':30} {'insns':>8} {'taken':>7} {'per taken':>9} {'taken only':>10} "
          f"{'MPKI':>7} {'model':>7} {'ratio':>6} {'tagged':>7}  model over allocation variants")
    for name, row in table:
        spread = ""
        if row["variants"]:
            spread = f"  {min(row['variants']):.2f} to {max(row['variants']):.2f}"
        mpki = (row["mpki_rtl"], row["mpki_model"], row["mpki_ratio"])
        if name == "suite":
            mpki = (1000 * row["cond_mispredicts"] / row["insns_committed"],
                    1000 * row["cond_mispredicts_model"] / row["insns_committed"],
                    ratio(row["cond_mispredicts"], row["cond_mispredicts_model"]))
        print(f"{name:30} {row['insns_committed']:8.0f} {row['taken_blocks']:7.0f} "
              f"{row['bubbles'] / row['taken_blocks']:9.3f} "
              f"{row['bubbles_taken_only'] / row['taken_blocks']:10.3f} "
              f"{mpki[0]:7.2f} {mpki[1]:7.2f} {fmt(mpki[2], '6.3f')} "
              f"{row['tage_columns'] / row['tage_cond_trained']:7.3f}{spread}")
    print()

    print("Bubbles per taken branch by cause (bubbles after blocks of the cause, over all taken "
          "blocks)")
    print(f"{'trace':30} " + " ".join(f"{cause:>8}" for cause in CAUSES))
    for name, row in table:
        print(f"{name:30} " + " ".join(
            f"{row['bubbles_' + cause] / row['taken_blocks']:8.3f}" for cause in CAUSES))
    print()

    print("S2 overrides of blocks followed without a stall, by reason: count (bubbles)")
    print(f"{'trace':30} " + " ".join(f"{reason:>18}" for reason in REASONS)
          + f" {'to taken':>9} {'to not taken':>12}")
    for name, row in table:
        cells = [f"{row['s2_override_' + reason]:.0f} ({row['bubbles_s2_override_' + reason]:.0f})"
                 for reason in REASONS]
        print(f"{name:30} " + " ".join(f"{cell:>18}" for cell in cells)
              + f" {row['s2_override_to_taken']:9.0f} {row['s2_override_to_not_taken']:12.0f}")
    print()

    print("Vetoed micro-BTB hits of the blocks whose reads the bubble check followed, which S2 "
          "confirmed (not taken), overturned (taken at the vetoed branch) or took at another "
          "branch, and the hits that an unstable entry or the cycle after a back-end redirect "
          "kept from a veto")
    print(f"{'trace':30} {'vetoes':>8} {'confirmed':>10} {'overturned':>10} {'elsewhere':>10} "
          f"{'unstable':>9} {'blind':>6}")
    for name, row in table:
        print(f"{name:30} " + " ".join(
            f"{row[key]:{width}.0f}" for key, width in zip(VETOES, [8, 10, 10, 10, 9, 6])))
    print()

    # L2 BTB
    print("L2 events per 1,000 committed instructions")
    print(f"{'trace':30} " + " ".join(f"{label:>8}" for label in L2_RATES.values()))
    for name, row in table:
        print(f"{name:30} " + " ".join(
            f"{fmt(ratio(row[key], row['insns_committed'] / 1000), '.2f'):>8}" for key in L2_RATES))
    print()

    print("Mispredicts of branches unknown to the main BTB (MPKI), and the share that the L2 "
          "removes against the model without it")
    print(f"{'trace':30} {'unit':>8} {'model':>8} {'no L2':>8} {'removed':>8}")
    for name, row in table:
        cells = [fmt(ratio(row[key], row["insns_committed"] / 1000), ".2f") for key in UNKNOWN]
        cells.append(fmt(share_removed(row), ".3f"))
        print(f"{name:30} " + " ".join(f"{cell:>8}" for cell in cells))
    for name in shown:
        if logs[name][0].get("trace", [""])[0] in GOAL_TRACES:
            share = share_removed(rows[name])
            verdict = "n/a" if share is None else "met" if share >= GOAL_SHARE else "missed"
            print(f"  {name}, at least one third removed: {verdict} ({fmt(share, '.3f')})")
    print()

    # BUBBLE CHECK
    print("Blocks that the bubble check followed and skipped, per run")
    print(f"{'run':30} {'checked':>9} {'skipped':>9} {'share':>7}")
    totals = [("trace suite", pooled), ("every run", [test["name"] for test in runs
                                                      if test["name"] in rows])]
    for name, names in [(name, [name]) for name in rows] + totals:
        checked = sum(rows[each]["bubble_checked"] for each in names)
        skip = (None if "bubble_skipped" not in optional
                else sum(rows[each]["bubble_skipped"] for each in names))
        share = ratio(skip, None if skip is None else checked + skip)
        print(f"{name:30} {checked:9.0f} {fmt(skip, '.0f'):>9} {fmt(share, '.3f'):>7}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
