#!/usr/bin/env python3
"""Run the test suites on the simulator that make hands over."""

import argparse
import concurrent.futures
import fnmatch
import glob
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
import hashlib

DEFAULT_SEED = 1
DEFAULT_TIMEOUT_S = 600
VERDICT = re.compile(r"^\s*TEST (PASSED|FAILED)\s*$")


class Test:
    def __init__(self, name, top, filelist, params, plusargs, source):
        self.name = name
        self.top = top
        self.filelist = filelist
        self.params = params
        self.plusargs = plusargs
        self.source = source
        self.seed = DEFAULT_SEED
        self.timeout_s = DEFAULT_TIMEOUT_S
        self.problem = None


def parse_suites(patterns):
    tests = []
    seen = {}
    files = sorted({f for p in patterns for f in glob.glob(p)})
    for path in files:
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                text = line.split("#", 1)[0].strip()
                if not text:
                    continue
                words = text.split()
                where = f"{path}:{number}"
                name = words[0]
                test = Test(name, None, None, [], [], where)
                if len(words) < 3:
                    test.problem = f"{where}: needs a name, a top and a file list"
                    tests.append(test)
                    continue
                test.top = words[1]
                test.filelist = words[2]
                for word in words[3:]:
                    if word.startswith("-P") and "=" in word:
                        key, value = word[2:].split("=", 1)
                        test.params.append((key, value))
                    elif word.startswith("+timeout_s="):
                        test.timeout_s = int(word.split("=", 1)[1])
                    elif word.startswith("+seed="):
                        test.seed = int(word.split("=", 1)[1])
                        test.plusargs.append(word)
                    elif word.startswith("+"):
                        test.plusargs.append(word)
                    else:
                        test.problem = f"{where}: cannot read '{word}'"
                if name in seen:
                    test.problem = f"{where}: name already used at {seen[name]}"
                seen[name] = where
                if not test.problem and not os.path.isfile(test.filelist):
                    test.problem = f"{where}: no file list {test.filelist}"
                tests.append(test)
    return files, tests


def read_known(path):
    names = set()
    if path and os.path.isfile(path):
        with open(path) as handle:
            for line in handle:
                text = line.split("#", 1)[0].strip()
                if text:
                    names.add(text.split()[0])
    return names


def run_command(command, log, deadline):
    log.write(f"$ {command}\n")
    log.flush()
    remaining = deadline - time.monotonic()
    if remaining <= 0:
        return None
    process = subprocess.Popen(command, shell=True, stdout=log, stderr=subprocess.STDOUT,
                               stdin=subprocess.DEVNULL, start_new_session=True)
    try:
        return process.wait(timeout=remaining)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return None


def last_verdict(log_path):
    verdict = None
    with open(log_path, errors="replace") as handle:
        for line in handle:
            match = VERDICT.match(line)
            if match:
                verdict = match.group(1)
    return verdict


# Tests that differ only in seed and plusargs share one build
BUILD_LOCKS = {}
BUILD_RESULTS = {}
BUILD_GUARD = threading.Lock()


def build_key(test):
    text = "\n".join([test.top, test.filelist] + [f"{k}={v}" for k, v in test.params])
    return hashlib.sha1(text.encode()).hexdigest()[:12]


def run_test(test, args):
    key = build_key(test)
    workdir = os.path.join(args.outdir, args.sim_name, f"{test.top}_{key}")
    os.makedirs(workdir, exist_ok=True)
    log_path = os.path.join(args.outdir, f"{test.name}.log")
    seed = args.seed if args.seed else test.seed
    fields = {
        "filelist": test.filelist,
        "top": test.top,
        "seed": seed,
        "workdir": workdir,
        "build_jobs": args.build_jobs,
        "params": " ".join(args.param_format.format(name=k, value=v) for k, v in test.params),
        "plusargs": " ".join(shlex.quote(p) for p in test.plusargs),
    }
    start = time.monotonic()
    deadline = start + test.timeout_s
    with open(log_path, "w") as log:
        log.write(f"test {test.name} from {test.source}, seed {seed}, "
                  f"timeout {test.timeout_s} s\n")
        if args.build_cmd:
            with BUILD_GUARD:
                lock = BUILD_LOCKS.setdefault(key, threading.Lock())
            with lock:
                if key not in BUILD_RESULTS:
                    build_log = os.path.join(workdir, "build.log")
                    with open(build_log, "w") as blog:
                        status = run_command(args.build_cmd.format(**fields), blog, deadline)
                    BUILD_RESULTS[key] = (status, build_log)
                status, build_log = BUILD_RESULTS[key]
            with open(build_log, errors="replace") as blog:
                log.write(blog.read())
            if status is None:
                return False, "build timed out", time.monotonic() - start
            if status != 0:
                return False, f"build exit status {status}", time.monotonic() - start
        status = run_command(args.run_cmd.format(**fields), log, deadline)
        if status is None:
            return False, f"timeout after {test.timeout_s} s", time.monotonic() - start
        if status != 0:
            return False, f"exit status {status}", time.monotonic() - start
    verdict = last_verdict(log_path)
    elapsed = time.monotonic() - start
    if verdict is None:
        return False, "no TEST PASSED or TEST FAILED line", elapsed
    if verdict != "PASSED":
        return False, "TEST FAILED", elapsed
    return True, "", elapsed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--suites", nargs="+", required=True)
    parser.add_argument("--known", default="")
    parser.add_argument("--select", default="*")
    parser.add_argument("--seed", type=int, default=0)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--outdir", default="build/test")
    parser.add_argument("--sim-name", required=True)
    parser.add_argument("--build-cmd", default="")
    parser.add_argument("--run-cmd", required=True)
    parser.add_argument("--param-format", default="-G{name}={value}")
    args = parser.parse_args()
    args.jobs = max(1, args.jobs)

    files, tests = parse_suites(args.suites)
    known = read_known(args.known)
    patterns = (args.select or "*").split(",")
    selected = [t for t in tests if any(fnmatch.fnmatchcase(t.name, p) for p in patterns)]
    builds = len({build_key(t) for t in selected if not t.problem}) or 1
    args.build_jobs = max(1, (os.cpu_count() or 1) // min(args.jobs, builds))
    if not selected:
        print(f"no test matches '{args.select}' in {len(files)} suite files")
        print("0 passed, 1 failed")
        return 1

    os.makedirs(args.outdir, exist_ok=True)
    passed = []
    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for test in selected:
            if test.problem:
                failed.append(test.name)
                print(f"FAIL {test.name}: {test.problem}", flush=True)
                continue
            futures[pool.submit(run_test, test, args)] = test
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            ok, reason, elapsed = future.result()
            log = os.path.join(args.outdir, f"{test.name}.log")
            if ok:
                passed.append(test.name)
                note = " (listed as known fail)" if test.name in known else ""
                print(f"PASS {test.name} {elapsed:.1f} s{note}", flush=True)
            elif test.name in known:
                failed.append(test.name)
                print(f"KNOWN FAIL {test.name}: {reason}, see {log}", flush=True)
            else:
                failed.append(test.name)
                print(f"FAIL {test.name}: {reason}, see {log}", flush=True)

    unexpected = [name for name in failed if name not in known]
    known_failed = [name for name in failed if name in known]
    if known_failed:
        print(f"known fails: {' '.join(sorted(known_failed))}")
    if unexpected:
        print(f"failures: {' '.join(sorted(unexpected))}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
