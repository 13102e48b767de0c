#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

COPIED = ["rtl", "dv", "tools", "Makefile"]
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed\s*$", re.MULTILINE)
SLANG = os.environ.get("SLANG", "slang")
EQY = os.environ.get("EQY", "eqy")
YOSYS = os.environ.get("YOSYS", "yosys")
MAX_SHIFT = 50  # lines a mutated line may have moved since it was drawn
MAX_WAIVERS = 2


def read_table(path):
    rows = []
    header = None
    for text in Path(path).read_text().splitlines():
        if not text or text.startswith("#"):
            continue
        fields = text.split("\t")
        if header is None:
            header = fields
            continue
        if len(fields) != len(header):
            sys.exit(f"{path}: row '{fields[0]}' has {len(fields)} fields, expected {len(header)}")
        rows.append(dict(zip(header, fields)))
    return rows


def unit_of(row):
    return Path(row["file"]).stem


def copy_tree(source, target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for name in COPIED:
        origin = source / name
        if origin.is_dir():
            shutil.copytree(origin, target / name, symlinks=True)
        else:
            shutil.copy2(origin, target / name)


def apply_mutant(tree, row):
    """Return a note on where the fault went, or None when its line is gone."""
    path = tree / row["file"]
    if not path.is_file():
        return None
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    old = row["old"]
    if number <= len(lines) and lines[number - 1].strip() == old:
        where = number
        note = ""
    else:
        # An edit above the line only shifts it, so the nearest copy of the text is taken
        # when no other copy is as near
        distances = sorted((abs(i + 1 - number), i + 1) for i, text in enumerate(lines)
                           if text.strip() == old)
        if not distances or distances[0][0] > MAX_SHIFT:
            return None
        if len(distances) > 1 and distances[1][0] == distances[0][0]:
            return None
        where = distances[0][1]
        note = f"line moved from {number} to {where}"
    lines[where - 1] = lines[where - 1].replace(old, row["new"], 1)
    path.write_text("".join(lines))
    return note


def top_row(tree, name):
    for text in (tree / "dv/tests/top.list").read_text().splitlines():
        fields = text.split("#", 1)[0].split()
        if fields and fields[0] == name:
            return text, fields
    return None, None


def test_command(tree, test):
    """Return the make command, the file list and top module, and any further log."""
    if test.startswith("unit-"):
        name = test[len("unit-"):]
        command = ["make", "-C", str(tree), test, "BUILD=build"]
        return command, (tree / "dv/unit" / name / "tb.f", f"tb_{name}"), []
    text, fields = top_row(tree, test)
    if text is None:
        return None, None, []
    (tree / "mutant.list").write_text(text + "\n")
    command = ["make", "-C", str(tree), "test", "TEST_LISTS=mutant.list", "BUILD=build", "JOBS=1"]
    return command, (tree / fields[1], fields[2]), [tree / "build/test" / test / "sim.log"]


def build_error(tree, elaboration):
    filelist, top = elaboration
    result = subprocess.run([SLANG, "-q", "-F", str(filelist), "--top", top], cwd=tree,
                            capture_output=True, text=True, check=False)
    if result.returncode == 0:
        return None
    lines = [text for text in (result.stdout + result.stderr).splitlines() if "error" in text]
    return lines[0].strip() if lines else f"elaboration exit status {result.returncode}"


def failure_detail(text):
    summaries = SUMMARY.findall(text)
    if summaries and int(summaries[-1][1]) > 0:
        return f"{summaries[-1][0]} passed, {summaries[-1][1]} failed"
    lines = [line.strip() for line in text.splitlines()
             if line.strip() and not line.startswith(("make", "cd ", "FAIL "))]
    for word in ("watchdog", "assert"):
        for line in lines:
            if word in line.lower():
                return line
    return lines[-1] if lines else "no output"


def run_test(tree, test, timeout):
    """Elaborate the tree, run one test in it and classify the outcome."""
    command, elaboration, extra_logs = test_command(tree, test)
    if command is None:
        return "error", f"{test} is not a unit test and not in dv/tests/top.list", 0.0

    # The simulator accepts some selects out of range that elaboration rejects, so a tree
    # that does not elaborate counts as a failed build whatever its test does.
    error = build_error(tree, elaboration)
    if error:
        return "no-build", error, 0.0

    log_path = tree / "test.log"
    start = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout", f"no result after {timeout} s", time.monotonic() - start
    elapsed = time.monotonic() - start

    text = log_path.read_text(errors="replace")
    for extra in extra_logs:
        if extra.is_file():
            text += extra.read_text(errors="replace")
    if status == 0:
        summaries = SUMMARY.findall(text)
        if summaries and int(summaries[-1][1]) == 0 and int(summaries[-1][0]) > 0:
            return "survived", f"{summaries[-1][0]} passed, 0 failed", elapsed
        return "error", "exit status 0 without a passing summary line", elapsed
    return "killed", failure_detail(text), elapsed


def proof_script(row):
    if row["waiver"].startswith("equivalent"):
        return row["waiver"].split(",", 1)[1].strip()
    return None


def export_revision(revision, target):
    """Take the design from a commit, so edits in progress in the work tree do not count."""
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    archive = subprocess.run(["git", "archive", revision, "--"] + COPIED,
                             capture_output=True, check=True).stdout
    subprocess.run(["tar", "-x", "-C", str(target)], input=archive, check=True)
    return target


def elaborate(tree, script, netlist, timeout):
    """Run the front end script in one tree and write its netlist without source locations."""
    text = script.read_text() + f"write_rtlil {netlist}\n"
    config = netlist.with_suffix(".ys")
    config.write_text(text)
    log_path = netlist.with_suffix(".log")
    with open(log_path, "w") as log:
        try:
            result = subprocess.run([YOSYS, "-q", "-s", str(config)], cwd=tree, stdout=log,
                                    stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                    timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            return None, f"no netlist in {timeout} s"
    if result.returncode != 0:
        return None, f"front end exit status {result.returncode}, see {log_path}"
    return [line for line in netlist.read_text().splitlines()
            if not line.strip().startswith("attribute \\src ")], None


def compare_netlists(source, build, row, script, timeout, jobs):
    """Prove the row by elaborating both trees to the same netlist."""
    workdir = build / "eqy" / row["id"]
    if workdir.exists():
        shutil.rmtree(workdir)
    workdir.mkdir(parents=True)
    trees = {"gold": source, "gate": build / row["id"]}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, min(jobs, 2))) as pool:
        runs = {side: pool.submit(elaborate, tree, script, workdir / f"{side}.il", timeout)
                for side, tree in trees.items()}
        netlists = {side: run.result() for side, run in runs.items()}
    for side, (lines, error) in netlists.items():
        if lines is None:
            return False, f"{side} not elaborated: {error}"
    gold, gate = netlists["gold"][0], netlists["gate"][0]
    if gold != gate:
        first = next((i for i, pair in enumerate(zip(gold, gate)) if pair[0] != pair[1]),
                     min(len(gold), len(gate)))
        return False, f"netlists differ from line {first + 1}, see {workdir}"
    return True, f"proved equivalent by {proof_script(row)} (same netlist, {len(gold)} lines)"


def prove(source, build, row, timeout, jobs):
    """Rerun the row's equivalence proof against the copy of this run."""
    script = Path.cwd() / proof_script(row)
    if not script.is_file():
        return False, f"proof script {proof_script(row)} is missing"
    if script.suffix == ".ys":
        return compare_netlists(source, build, row, script, timeout, jobs)
    workdir = build / "eqy" / row["id"]
    workdir.parent.mkdir(parents=True, exist_ok=True)
    # The script names the copy under build/mutants, which moves with the build folder
    # Proof harnesses come from the work tree, like the table and the scripts
    text = script.read_text().replace("build/mutants/", f"{os.path.relpath(build, source)}/")
    text = text.replace("dv/mutants/eqy/", f"{Path.cwd() / 'dv/mutants/eqy'}/")
    config = build / "eqy" / f"{row['id']}.eqy"
    config.write_text(text)
    log_path = build / "eqy" / f"{row['id']}.log"
    with open(log_path, "w") as log:
        try:
            result = subprocess.run([EQY, "-j", str(jobs), "-f", "-d", str(workdir), str(config)],
                                    cwd=source, stdout=log, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            return False, f"equivalence not proved in {timeout} s"
    if result.returncode == 0 and "DONE (PASS" in log_path.read_text(errors="replace"):
        return True, f"proved equivalent by {proof_script(row)}"
    return False, f"equivalence not proved (exit status {result.returncode}), see {log_path}"


def run_row(source, build, row, timeout, proof_timeout, proof_jobs):
    tree = build / row["id"]
    copy_tree(source, tree)
    note = apply_mutant(tree, row)
    if note is None:
        return "line gone", f"{row['file']}:{row['line']} no longer holds the old text", 0.0
    result, detail, elapsed = run_test(tree, row["test"], timeout)
    if result == "survived" and proof_script(row):
        start = time.monotonic()
        proved, detail = prove(source, build, row, proof_timeout, proof_jobs)
        elapsed += time.monotonic() - start
        if proved:
            result = "equivalent"
    if note:
        detail = f"{detail} ({note})"
    return result, detail, elapsed


def run_baseline(source, build, test, timeout):
    tree = build / "baseline" / test
    copy_tree(source, tree)
    return run_test(tree, test, timeout)


def main():
    parser = argparse.ArgumentParser(description="Run the mutants of the table.")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--source", default=".", help="tree holding rtl, dv, tools and Makefile")
    parser.add_argument("--revision", help="take rtl, dv, tools and Makefile from this commit")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--units", nargs="*", help="run only the rows of these units")
    parser.add_argument("--rows", nargs="*", help="run only these rows")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=60, help="wall-clock seconds per test")
    parser.add_argument("--proof-timeout", type=int, default=300,
                        help="wall-clock seconds per equivalence proof")
    parser.add_argument("--proof-jobs", type=int, default=1,
                        help="partitions of one equivalence proof run at once")
    parser.add_argument("--no-baseline", action="store_true",
                        help="skip the run of each test on the unchanged tree")
    parser.add_argument("--baseline-only", action="store_true",
                        help="only run each test on the unchanged tree")
    options = parser.parse_args()

    build = Path(options.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    if options.revision:
        source = export_revision(options.revision, build / "source")
    else:
        source = Path(options.source).resolve()
    rows = read_table(options.table)
    if options.units is not None:
        unknown = set(options.units) - {unit_of(row) for row in rows}
        if unknown:
            print(f"no rows for: {' '.join(sorted(unknown))}")
        rows = [row for row in rows if unit_of(row) in options.units]
    if options.rows:
        rows = [row for row in rows if row["id"] in options.rows]
    if not rows:
        sys.exit("no rows to run")

    # BASELINE AND MUTANTS
    # A kill only counts against a test that passes on the unchanged tree
    tests = [] if options.no_baseline else sorted({row["test"] for row in rows})
    broken = {}
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        baselines = [(test, pool.submit(run_baseline, source, build, test, options.timeout))
                     for test in tests]
        # Rows with a proof go first, so the proof overlaps the other rows
        order = sorted(rows, key=lambda row: proof_script(row) is None)
        submitted = {} if options.baseline_only else {
            row["id"]: pool.submit(run_row, source, build, row, options.timeout,
                                   options.proof_timeout, options.proof_jobs) for row in order}
        jobs = [(row, submitted[row["id"]]) for row in rows if row["id"] in submitted]
        for test, job in baselines:
            result, detail, elapsed = job.result()
            print(f"baseline {test:16} {elapsed:6.1f} s  {detail}", flush=True)
            if result != "survived":
                broken[test] = f"{result}: {detail}"
        for row, job in jobs:
            result, detail, elapsed = job.result()
            if row["test"] in broken and result == "killed":
                result, detail = "error", f"{row['test']} fails without the mutant"
            results.append((row, result, detail, elapsed))
            print(f"{row['id']} {result:9} {row['test']:14} {elapsed:6.1f} s  {detail}", flush=True)
    if options.baseline_only:
        print(f"{len(tests) - len(broken)} passed, {len(broken)} failed")
        sys.exit(1 if broken else 0)

    # RESULTS
    with open(build / "results.tsv", "w") as out:
        out.write("id\tfile\tline\tkind\toperator\ttest\twaiver\tresult\tseconds\tdetail\n")
        for row, result, detail, elapsed in results:
            out.write(f"{row['id']}\t{row['file']}\t{row['line']}\t{row['kind']}\t"
                      f"{row['operator']}\t{row['test']}\t{row['waiver']}\t{result}\t"
                      f"{elapsed:.1f}\t{detail}\n")

    waivers = [row["id"] for row in read_table(options.table) if row["waiver"].startswith("waived")]
    waived = [row["id"] for row, result, _, _ in results
              if result == "survived" and row["waiver"].startswith("waived")]
    survivors = [row["id"] for row, result, _, _ in results
                 if result == "survived" and not row["waiver"].startswith("waived")]
    equivalent = [row["id"] for row, result, _, _ in results if result == "equivalent"]
    not_run = [f"{row['id']} ({result})" for row, result, _, _ in results
               if result not in ("killed", "survived", "equivalent")]
    killed = sum(1 for _, result, _, _ in results if result == "killed")
    if equivalent:
        print(f"proved equivalent: {' '.join(equivalent)}")
    if waived:
        print(f"waived survivors: {' '.join(waived)}")
    if len(waivers) > MAX_WAIVERS:
        print(f"more than {MAX_WAIVERS} rows are waived: {' '.join(waivers)}")
    if survivors:
        print(f"survivors: {' '.join(survivors)}")
    if not_run:
        print(f"not run to a result: {' '.join(not_run)}")
    if broken:
        print(f"tests failing without a mutant: {' '.join(sorted(broken))}")
    print(f"{killed} passed, {len(survivors)} failed")
    sys.exit(1 if survivors or not_run or broken or len(waivers) > MAX_WAIVERS else 0)


if __name__ == "__main__":
    main()
