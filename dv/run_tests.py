#!/usr/bin/env python3

import argparse
import concurrent.futures
import re
import shlex
import subprocess
import sys
import time
from pathlib import Path

SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed$")


def read_list(path):
    tests = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        known = fields[-1] == "known"
        if known:
            fields = fields[:-1]
        random_start = None
        extra = fields[4:]
        if extra and extra[0].startswith("random_start="):
            random_start = extra[0].split("=", 1)[1]
            extra = extra[1:]
        plusargs = extra
        if len(fields) < 4 or any(not word.startswith("+") for word in plusargs):
            sys.exit(f"{path}:{number}: expected "
                     "'name filelist top seed [random_start=MODULE] [+plusarg..] [known]'")
        name, filelist, top, seed = fields[:4]
        tests.append({
            "name": name,
            "filelist": filelist,
            "top": top,
            "seed": seed,
            "plusargs": plusargs,
            "random_start": random_start,
            "known": known,
        })
    return tests


def run_test(test, command, random_command, build, root, timeout):
    workdir = build / test["name"]
    workdir.mkdir(parents=True, exist_ok=True)
    log = workdir / "sim.log"
    filelist = Path(test["filelist"]).resolve()
    if not filelist.is_file():
        return "error", f"file list {test['filelist']} not found", 0.0

    # The template holds placeholders only, so every value is quoted here
    template = command
    module = ""
    if test["random_start"]:
        if not random_command:
            return "error", "random start asked for, but no --random-command given", 0.0
        template = random_command
        module = test["random_start"]
    line = template.format(
        filelist=shlex.quote(str(filelist)),
        top=shlex.quote(test["top"]),
        seed=shlex.quote(test["seed"]),
        args=" ".join(shlex.quote(word.replace("{build}", str(root))) for word in test["plusargs"]),
        module=shlex.quote(module),
    )
    start = time.monotonic()
    try:
        with open(log, "w") as out:
            result = subprocess.run(
                shlex.split(line),
                cwd=workdir,
                stdin=subprocess.DEVNULL,
                stdout=out,
                stderr=subprocess.STDOUT,
                timeout=timeout,
                check=False,
            )
    except FileNotFoundError as error:
        return "error", f"cannot start the simulator: {error}", 0.0
    except subprocess.TimeoutExpired:
        return "fail", f"timed out after {timeout} s, see {log}", time.monotonic() - start
    elapsed = time.monotonic() - start

    summary = None
    for text in log.read_text(errors="replace").splitlines():
        match = SUMMARY.match(text.strip())
        if match:
            summary = (int(match.group(1)), int(match.group(2)))
    if summary is None:
        return "fail", f"exit status {result.returncode}, no summary line, see {log}", elapsed
    passed, failed = summary
    detail = f"{passed} passed, {failed} failed, exit status {result.returncode}"
    if result.returncode != 0 or failed != 0 or passed == 0:
        return "fail", f"{detail}, see {log}", elapsed
    return "pass", detail, elapsed


def main():
    parser = argparse.ArgumentParser(description="Run the listed tests.")
    parser.add_argument("--list", required=True, action="append", help="test list, may be repeated")
    parser.add_argument("--build", required=True, help="folder for logs")
    parser.add_argument("--root", default="build",
                        help="build folder that {build} in a plusarg stands for, such as the traces'")
    parser.add_argument("--command", required=True,
                        help="simulator command with {filelist}, {top}, {seed} and {args}")
    parser.add_argument("--random-command", default="",
                        help="as --command, starting the registers of {module} from random values")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600, help="seconds per test")
    parser.add_argument("--only", nargs="*", help="run only these tests")
    options = parser.parse_args()

    tests = [test for path in options.list for test in read_list(path)]
    names = [test["name"] for test in tests]
    repeated = sorted({name for name in names if names.count(name) > 1})
    if repeated:
        sys.exit(f"tests listed twice: {' '.join(repeated)}")
    if options.only:
        unknown = set(options.only) - {test["name"] for test in tests}
        if unknown:
            sys.exit(f"not listed: {' '.join(sorted(unknown))}")
        tests = [test for test in tests if test["name"] in options.only]
    if not tests:
        sys.exit("no tests listed")
    build = Path(options.build).resolve()
    root = Path(options.root).resolve()

    passed = failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        jobs = [(test, pool.submit(run_test, test, options.command, options.random_command, build,
                                 root, options.timeout))
                for test in tests]
        for test, job in jobs:
            status, detail, elapsed = job.result()
            # A known issue may fail, but a test that cannot run always counts
            if status == "pass":
                passed += 1
                label = "PASS"
            elif status == "fail" and test["known"]:
                known += 1
                label = "KNOWN"
            else:
                failed += 1
                label = "FAIL"
            print(f"{label:5} {test['name']:16} {elapsed:7.1f} s  {detail}", flush=True)

    if known:
        print(f"{known} known issues failed as expected")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
