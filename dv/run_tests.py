#!/usr/bin/env python3
"""Run the test suites on the simulator that make hands over."""

import argparse
import concurrent.futures
import fnmatch
import glob
import os
import resource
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
DEFAULT_BUILD_TIMEOUT_S = 3600
DEFAULT_MAX_BUILDS = 2
DEFAULT_MEM_GB = 0.5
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
        self.mem_gb = DEFAULT_MEM_GB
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
                    elif word.startswith(("+timeout_s=", "+mem_gb=", "+seed=")):
                        key, value = word[1:].split("=", 1)
                        try:
                            if key == "timeout_s":
                                test.timeout_s = int(value)
                            elif key == "mem_gb":
                                test.mem_gb = float(value)
                            else:
                                test.seed = int(value)
                                test.plusargs.append(word)
                        except ValueError:
                            test.problem = f"{where}: cannot read '{word}'"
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


RUNNING = set()
RUNNING_GUARD = threading.Lock()
STOPPING = threading.Event()


def run_command(command, log, deadline):
    log.write(f"$ {command}\n")
    log.flush()
    remaining = deadline - time.monotonic()
    if remaining <= 0:
        return None
    with RUNNING_GUARD:
        if STOPPING.is_set():
            return None
        process = subprocess.Popen(command, shell=True, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        RUNNING.add(process)
    try:
        return process.wait(timeout=remaining)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return None
    finally:
        with RUNNING_GUARD:
            RUNNING.discard(process)


def stop_all():
    with RUNNING_GUARD:
        STOPPING.set()
        for process in RUNNING:
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass


def last_verdict(log_path):
    verdict = None
    with open(log_path, errors="replace") as handle:
        for line in handle:
            match = VERDICT.match(line)
            if match:
                verdict = match.group(1)
    return verdict


# Tests that differ only in seed and plusargs share one build
class Build:
    def __init__(self, key, test, workdir):
        self.key = key
        self.top = test.top
        self.filelist = test.filelist
        self.params = test.params
        self.workdir = workdir
        self.log = os.path.join(workdir, "build.log")
        self.tests = []

    def describe(self):
        params = ",".join(f"{k}={v}" for k, v in self.params) or "default"
        return f"{self.top} {params}"


def build_key(test, build_cmd):
    text = "\n".join([build_cmd, test.top, test.filelist] + [f"{k}={v}" for k, v in test.params])
    return hashlib.sha1(text.encode()).hexdigest()[:12]


def format_params(params, args):
    return " ".join(args.param_format.format(name=k, value=v) for k, v in params)


def run_build(build, args):
    os.makedirs(build.workdir, exist_ok=True)
    fields = {
        "filelist": build.filelist,
        "top": build.top,
        "workdir": build.workdir,
        "build_jobs": args.build_jobs,
        "params": format_params(build.params, args),
    }
    start = time.monotonic()
    try:
        command = args.build_cmd.format(**fields)
    except (KeyError, IndexError) as error:
        return f"build command names {error}, which a build does not have", 0.0
    with open(build.log, "w") as log:
        log.write(f"build {build.describe()}, timeout {args.build_timeout} s\n")
        status = run_command(command, log, start + args.build_timeout)
    elapsed = time.monotonic() - start
    if status is None:
        return f"build timed out after {args.build_timeout} s", elapsed
    if status != 0:
        return f"build exit status {status}", elapsed
    return "", elapsed


def run_test(test, build, args):
    workdir = build.workdir if build else os.path.join(args.outdir, args.sim_name, test.top)
    os.makedirs(workdir, exist_ok=True)
    log_path = os.path.join(args.outdir, f"{test.name}.log")
    seed = args.seed if args.seed else test.seed
    fields = {
        "filelist": test.filelist,
        "top": test.top,
        "seed": seed,
        "workdir": workdir,
        "build_jobs": args.build_jobs,
        "params": format_params(test.params, args),
        "plusargs": " ".join(shlex.quote(p) for p in test.plusargs),
        "test": test.name,
        "outdir": args.outdir,
    }
    start = time.monotonic()
    try:
        command = args.run_cmd.format(**fields)
    except (KeyError, IndexError) as error:
        return False, f"run command names {error}, which a test does not have", 0.0
    with open(log_path, "w") as log:
        log.write(f"test {test.name} from {test.source}, seed {seed}, "
                  f"timeout {test.timeout_s} s\n")
        if build:
            log.write(f"build {build.describe()} in {build.workdir}, log {build.log}\n")
        status = run_command(command, log, start + test.timeout_s)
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


def available_gb():
    with open("/proc/meminfo") as handle:
        for line in handle:
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) / 1048576
    raise RuntimeError("/proc/meminfo has no MemAvailable line; give MEM_GB")


def log_tail(path, lines):
    try:
        with open(path, errors="replace") as handle:
            return handle.readlines()[-lines:]
    except OSError:
        return []


def interrupt(signum, frame):
    raise KeyboardInterrupt


def main():
    signal.signal(signal.SIGTERM, interrupt)
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--suites", nargs="+", required=True)
    parser.add_argument("--known", default="")
    parser.add_argument("--select", default="*")
    parser.add_argument("--seed", type=int, default=0)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--outdir", default="build/test")
    parser.add_argument("--sim-name", required=True)
    parser.add_argument("--build-cmd", default="")
    parser.add_argument("--build-timeout", type=int, default=DEFAULT_BUILD_TIMEOUT_S)
    parser.add_argument("--max-builds", type=int, default=DEFAULT_MAX_BUILDS)
    parser.add_argument("--run-cmd", required=True)
    parser.add_argument("--param-format", default="-G{name}={value}")
    parser.add_argument("--mem-gb", type=float, default=0.0)
    args = parser.parse_args()
    args.jobs = max(1, args.jobs)
    if args.mem_gb <= 0:
        args.mem_gb = max(DEFAULT_MEM_GB, available_gb() - 1.0)

    files, tests = parse_suites(args.suites)
    known = read_known(args.known)
    patterns = [p for p in (args.select or "*").split(",") if p]
    selected = [t for t in tests if any(fnmatch.fnmatchcase(t.name, p) for p in patterns)]
    names = {t.name for t in tests}
    unknown = [p for p in patterns if not any(c in p for c in "*?[") and p not in names]
    if not selected:
        print(f"no test matches '{args.select}' in {len(files)} suite files")
        print("0 passed, 1 failed")
        return 1

    os.makedirs(args.outdir, exist_ok=True)
    passed = []
    failed = []
    for name in unknown:
        failed.append(name)
        print(f"FAIL {name}: no test of that name in {len(files)} suite files", flush=True)

    runnable = []
    for test in selected:
        if test.problem:
            failed.append(test.name)
            print(f"FAIL {test.name}: {test.problem}", flush=True)
        else:
            runnable.append(test)

    # One build per distinct top, file list, parameters and build command
    builds = {}
    if args.build_cmd:
        for test in runnable:
            key = build_key(test, args.build_cmd)
            if key not in builds:
                workdir = os.path.join(args.outdir, args.sim_name, f"{test.top}_{key}")
                builds[key] = Build(key, test, workdir)
            builds[key].tests.append(test)
    print(f"{len(runnable)} tests to run, at most {args.jobs} at once "
          f"in {args.mem_gb:.1f} GB", flush=True)
    max_builds = max(1, min(args.max_builds, len(builds) or 1))
    args.build_jobs = max(1, (os.cpu_count() or 1) // max_builds)

    def record(test, ok, reason, elapsed):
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

    # Tests wait in one list, longest first, and start while a job is free and
    # their memory fits in what the running tests leave of the budget. A test
    # larger than the budget starts when nothing else runs.
    waiting = []

    with concurrent.futures.ThreadPoolExecutor(max_workers=max_builds) as build_pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as test_pool:
        pending = {}

        def start_tests():
            running = [item for kind, item in pending.values() if kind == "test"]
            memory = sum(test.mem_gb for test in running)
            for entry in list(waiting):
                if len(running) >= args.jobs:
                    break
                test, build = entry
                if running and memory + test.mem_gb > args.mem_gb:
                    continue
                waiting.remove(entry)
                running.append(test)
                memory += test.mem_gb
                pending[test_pool.submit(run_test, test, build, args)] = ("test", test)

        # A test's time limit stands for its length, and the long runs start
        # first so that they do not end the suite alone
        def queue_tests(tests, build):
            waiting.extend((test, build) for test in tests)
            waiting.sort(key=lambda entry: -entry[0].timeout_s)

        try:
            # Builds with the most tests first, so that their tests start early
            for build in sorted(builds.values(), key=lambda b: -len(b.tests)):
                pending[build_pool.submit(run_build, build, args)] = ("build", build)
            if not args.build_cmd:
                queue_tests(runnable, None)
            start_tests()
            while pending:
                done, _ = concurrent.futures.wait(
                    pending, return_when=concurrent.futures.FIRST_COMPLETED)
                for future in done:
                    kind, item = pending.pop(future)
                    if kind == "build":
                        try:
                            reason, elapsed = future.result()
                        except Exception as error:
                            reason, elapsed = f"runner error {error!r}", 0.0
                        if reason:
                            print(f"BUILD FAILED {item.describe()}: {reason}, see {item.log}",
                                  flush=True)
                            for line in log_tail(item.log, 5):
                                print(f"  {line.rstrip()}", flush=True)
                            for test in item.tests:
                                with open(os.path.join(args.outdir, f"{test.name}.log"), "w") as log:
                                    log.write(f"test {test.name}: build failed ({reason}), "
                                              f"see {item.log}\n")
                                record(test, False, f"build failed ({reason})", 0.0)
                        else:
                            print(f"BUILD {item.describe()} made in {elapsed:.1f} s "
                                  f"for {len(item.tests)} tests", flush=True)
                            queue_tests(item.tests, item)
                    else:
                        try:
                            ok, reason, elapsed = future.result()
                        except Exception as error:
                            ok, reason, elapsed = False, f"runner error {error!r}", 0.0
                        record(item, ok, reason, elapsed)
                start_tests()
        except KeyboardInterrupt:
            # Queued builds and tests must not start while the pools wind down
            stop_all()
            build_pool.shutdown(cancel_futures=True)
            test_pool.shutdown(cancel_futures=True)
            raise

    unexpected = [name for name in failed if name not in known]
    known_failed = [name for name in failed if name in known]
    if known_failed:
        print(f"known fails: {' '.join(sorted(known_failed))}")
    if unexpected:
        print(f"failures: {' '.join(sorted(unexpected))}")
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"CPU time of builds and tests: {usage.ru_utime + usage.ru_stime:.0f} s")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except KeyboardInterrupt:
        print("stopped, every build and test killed")
        sys.exit(130)
