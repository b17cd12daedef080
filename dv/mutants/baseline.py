#!/usr/bin/env python3
"""Baseline of the mutant tests on the unchanged RTL."""

import argparse
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import run_tests  # noqa: E402

KILL_LINE = re.compile(r"^\s*TEST FAILED\s*$|Assertion failed|^ERROR: ")
SOURCES = ["rtl", "dv", "tools", "Makefile"]


def newest_source():
    newest = 0
    for top in SOURCES:
        newest = max(newest, os.stat(top).st_mtime_ns)
        for folder, dirs, files in os.walk(top, followlinks=True):
            for name in dirs + files:
                newest = max(newest, os.stat(os.path.join(folder, name)).st_mtime_ns)
    return newest


# A log of make test counts when it was written after every source changed,
# by the same command, and ends in TEST PASSED with no failure or error line.
# The runner writes no exit status into the log, and the simulator exits
# non-zero only after an error line, which is refused here.
def reusable(test, args, newest):
    log = os.path.join(args.outdir, f"{test.name}.log")
    try:
        if os.stat(log).st_mtime_ns <= newest:
            return False
        with open(log, errors="replace") as handle:
            lines = handle.read().splitlines()
    except OSError:
        return False
    # The header and command that make test would write for this test now
    header = run_tests.test_header(test, test.seed)
    workdir = run_tests.test_workdir(test, None, args)
    command = run_tests.test_command(test, args, workdir, test.seed)
    if len(lines) < 3 or lines[0] != header or lines[1] != f"$ {command}":
        return False
    verdicts = [m.group(1) for m in map(run_tests.VERDICT.match, lines[2:]) if m]
    if verdicts != ["PASSED"]:
        return False
    return not any(KILL_LINE.search(line) for line in lines[2:])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--suites", nargs="+", required=True)
    parser.add_argument("--outdir", required=True, help="output folder of make test")
    parser.add_argument("--marks", required=True)
    parser.add_argument("--sim-name", required=True)
    parser.add_argument("--build-cmd", default="")
    parser.add_argument("--run-cmd", required=True)
    parser.add_argument("--param-format", required=True)
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()
    args.build_jobs = 1
    os.makedirs(args.marks, exist_ok=True)

    _, tests = run_tests.parse_suites(args.suites)
    by_name = {t.name: t for t in tests if not t.problem}
    newest = newest_source()

    # Runs with a build step are always made again
    reused = []
    if not args.build_cmd:
        reused = [name for name in args.tests
                  if name in by_name and reusable(by_name[name], args, newest)]
    to_run = [name for name in args.tests if name not in reused]
    run_log = os.path.join(args.marks, "run.log")
    with open(run_log, "w") as log:
        for name in reused:
            log.write(f"PASS {name} (log of make test reused)\n")
        log.flush()
        if to_run:
            subprocess.run(["make", "--no-print-directory", "test", "T=" + ",".join(to_run)],
                           stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)

    # Marks from the runner's verdict lines
    with open(run_log, errors="replace") as handle:
        for line in handle:
            words = line.replace("KNOWN FAIL ", "FAIL ", 1).split()
            if len(words) >= 2 and words[0] in ("PASS", "FAIL"):
                with open(os.path.join(args.marks, words[1].rstrip(":")), "w") as mark:
                    mark.write("pass\n" if words[0] == "PASS" else "fail\n")
    print(f"baseline: {len(reused)} of {len(args.tests)} tests from the logs of make test, "
          f"{len(to_run)} run")


if __name__ == "__main__":
    main()
