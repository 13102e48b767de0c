#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys
import tempfile

# OPERATORS
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=!])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("le-to-lt", r"(?<!<)<=(?!=)", "<"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
    ("drop-not", r"!(?!=)", ""),
]

# LINE CLASSES
CONTROL_WORDS = re.compile(
    r"(?<![A-Za-z0-9])((if|else|case)(?![A-Za-z0-9_])|valid|ready|ptr|pointer|fire|stall|"
    r"redirect|squash|state|count|full|empty|pending|hit|live|taken|commit|train|wrap|"
    r"sweep|busy|force)", re.IGNORECASE)
SKIP = re.compile(r"^\s*(//|`|import|localparam|parameter|typedef|module|endmodule|"
                  r"assert|assume|cover|property|\$|input|output|logic\s*\[?.*;\s*$)")

# Section heading, a comment in capitals on a line of its own
SECTION = re.compile(r"^\s*//\s*([A-Z][A-Z0-9 ,-]*[A-Z0-9])\s*$")

# Flipping the reset test breaks the flop template rather than the logic
RESET_TEST = re.compile(r"\bif\s*\(\s*!\s*rst_ni\s*\)")

# A statement that starts with an lvalue and then <= is a nonblocking assignment
ASSIGN_PREFIX = re.compile(r"\s*(?:(?:end\s+)?else\s+)?(?:if\s*\(.*\)\s*)?(?:begin\s+)?"
                           r"[A-Za-z_{][\w.\[\]:'+\-*{},()\s]*")

# Test of each unit, with None for the top-level test
UNIT_TESTS = {
    "bkw_ftq": "unit-ftq",
    "bkw_ftq_snoop": "unit-ftq",
    "bkw_ftq_record": "unit-ftq",
    "bkw_ftq_patch": "unit-ftq",
    "bkw_train_fwd": "unit-update",
    "bkw_hist": "unit-hist",
    "bkw_hist_fold": "unit-hist",
    "bkw_btb": "unit-btb",
    "bkw_btb_train": "unit-btb_train",
    "bkw_ubtb": "unit-ubtb",
    "bkw_s1_dir": "unit-s1_dir",
    "bkw_bimodal": "unit-bimodal",
    "bkw_bim_train": "unit-bimodal",
    "bkw_update": "unit-update",
    "bkw_pm": "unit-pm",
    "bkw_sram_1rw": "unit-sram",
    "bkw_rf_1r1w": "unit-wrappers",
    "bkw_reset_sync": "unit-wrappers",
    "bkw_tage": "unit-tage",
    "bkw_tage_train": "unit-tage",
    "bkw_sc": "unit-sc",
    "bkw_ind": "unit-ind",
    "bkw_ras": "unit-ras",
    "bkw_l2btb": "unit-l2btb",
    "bkw_imli": None,
    "bkw_pred_pipe": None,
    "bkw_pred_form": None,
    "bkw_pkg": None,
}

HEADER = ("# Deliberate test bugs. Each row is applied to a copy of the tree under "
          "build/mutants and never to the design itself.\n"
          "id\tfile\tline\tkind\toperator\ttest\twaiver\told\tnew\n")


def assignment_spans(code):
    spans = []
    for match in re.finditer(r"<=", code):
        if ASSIGN_PREFIX.fullmatch(code[:match.start()]):
            spans.append((match.start(), match.end()))
            break
    return spans


def mutate(code):
    skipped = assignment_spans(code)
    for name, pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            if any(start <= match.start() < end for start, end in skipped):
                continue
            return name, code[:match.start()] + replacement + code[match.end():]
    return None


def candidates(path, skip_sections=(), sections=()):
    rows = []
    in_assertions = False
    sim_only = False
    section = ""
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            # Simulation-only blocks are skipped, and so is the rest of the file from ASSERTIONS
            if "ASSERTIONS" in line:
                in_assertions = True
            if "ifndef SYNTHESIS" in line:
                sim_only = True
            elif sim_only and line.lstrip().startswith(("`else", "`endif")):
                sim_only = False
                continue
            if in_assertions or sim_only:
                continue
            heading = SECTION.match(line)
            if heading:
                section = heading.group(1)
            if section in skip_sections or (sections and section not in sections):
                continue
            code = line.rstrip("\n").split("//")[0]
            if not code.strip() or SKIP.match(code) or RESET_TEST.search(code):
                continue
            fault = mutate(code)
            if fault is None:
                continue
            name, new = fault
            comment = line.rstrip("\n")[len(code):]
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            rows.append((path, number, name, line.strip(), (new + comment).strip(), kind))
    return rows


# Lines added or changed since a revision, from git's zero-context diff
def changed_lines(path, revision):
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", path], capture_output=True,
                          text=True, check=True).stdout
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        start, count = int(match.group(1)), int(match.group(2) or "1")
        lines.update(range(start, start + count))
    return lines


def shuffled(lines, seed):
    source = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}",
                             "-nosalt", "-pbkdf2"], input=b"\0" * 65536,
                            capture_output=True, check=True).stdout
    with tempfile.NamedTemporaryFile(prefix="bkw_mutant_seed") as seed_file:
        seed_file.write(source)
        seed_file.flush()
        result = subprocess.run(["shuf", f"--random-source={seed_file.name}"],
                                input="\n".join(lines) + "\n", capture_output=True,
                                text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def top_test(top_list):
    if os.path.exists(top_list):
        with open(top_list) as handle:
            for line in handle:
                fields = line.split("#", 1)[0].split()
                if fields:
                    return fields[0]
    return "unit-bpu_smoke"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--seed", default="bakewell")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--control", type=int, help="control rows, half of --count by default")
    parser.add_argument("--data", type=int, help="data rows, the rest of --count by default")
    parser.add_argument("--top-list", default="dv/tests/top.list")
    parser.add_argument("--skip-section", action="append", default=[],
                        help="leave out the lines under this section heading")
    parser.add_argument("--section", action="append", default=[],
                        help="draw only from the lines under this section heading")
    parser.add_argument("--changed-since", metavar="REV",
                        help="draw only from lines added or changed since this revision")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    for path in args.files:
        if os.path.splitext(os.path.basename(path))[0] not in UNIT_TESTS:
            sys.exit(f"{path}: no test is known for this unit")

    # Rows already drawn
    existing = set()
    next_id = 1
    if os.path.exists(args.table):
        with open(args.table) as handle:
            for line in handle:
                # A row that left the table stays as a comment, so its line is not drawn again
                match = re.match(r"#?\s*M(\d+)\t", line)
                if match:
                    fields = line.rstrip("\n").split("\t")
                    existing.add((fields[1], fields[2]))
                    next_id = max(next_id, int(match.group(1)) + 1)

    pool = {"control": [], "data": []}
    for path in args.files:
        allowed = changed_lines(path, args.changed_since) if args.changed_since else None
        for row in candidates(path, args.skip_section, args.section):
            if allowed is not None and row[1] not in allowed:
                continue
            if (row[0], str(row[1])) not in existing:
                pool[row[5]].append(row)

    # Draw each half
    keys = {kind: [f"{r[0]}:{r[1]}" for r in rows] for kind, rows in pool.items()}
    index = {kind: {f"{r[0]}:{r[1]}": r for r in rows} for kind, rows in pool.items()}
    control = args.count // 2 if args.control is None else args.control
    data = args.count - control if args.data is None else args.data
    picked = []
    for kind, want in (("control", control), ("data", data)):
        order = shuffled(keys[kind], args.seed + kind)
        if len(order) < want:
            sys.exit(f"only {len(order)} {kind} lines to draw from")
        picked += [index[kind][key] for key in order[:want]]

    top = top_test(args.top_list)
    new_file = not os.path.exists(args.table)
    with open(args.table, "a") as out:
        if new_file:
            out.write(HEADER)
        for path, number, name, old, new, kind in picked:
            if "\t" in old:
                sys.exit(f"{path}:{number}: a tab in the line cannot be kept in the table")
            test = UNIT_TESTS[os.path.splitext(os.path.basename(path))[0]] or top
            out.write(f"M{next_id:02d}\t{path}\t{number}\t{kind}\t{name}\t{test}\t-\t{old}\t{new}\n")
            next_id += 1


if __name__ == "__main__":
    main()
