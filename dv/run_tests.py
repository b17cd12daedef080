#!/usr/bin/env python3
"""Run the test suites on the simulator that make hands over."""

import argparse
import concurrent.futures
import fnmatch
import glob
import hashlib
import os
import re
import resource
import shlex
import signal
import subprocess
import sys
import threading
import time

VERDICT = re.compile(r"^\s*TEST (PASSED|FAILED)\s*$")
MAX_BUILDS = 2
DEFAULT_MEM_GB = 0.5
TABLE = "cpu.tsv"


class Test:
    def __init__(self, name, source):
        self.name = name
        self.source = source
        self.top = None
        self.filelist = None
        self.params = []
        self.plusargs = []
        self.seed = 1
        self.timeout_s = 600
        self.mem_gb = DEFAULT_MEM_GB
        self.problem = None
        self.build = None
        self.started = None


def parse_line(words, where):
    # name top file-list [-Pname=value] [+timeout_s=] [+mem_gb=] [+seed=] [+plusarg]
    test = Test(words[0], where)
    if len(words) < 3:
        test.problem = f"{where}: needs a name, a top and a file list"
        return test
    test.top, test.filelist = words[1], words[2]
    for word in words[3:]:
        key, _, value = word.lstrip("+").partition("=")
        try:
            if word.startswith("-P") and "=" in word:
                test.params.append((key[2:], value))
            elif word.startswith(("+timeout_s=", "+mem_gb=", "+seed=")):
                if key == "timeout_s":
                    test.timeout_s = int(value)
                elif key == "mem_gb":
                    test.mem_gb = float(value)
                else:
                    test.seed = int(value)
                    test.plusargs.append(word)
            elif word.startswith("+"):
                test.plusargs.append(word)
            else:
                raise ValueError
        except ValueError:
            test.problem = f"{where}: cannot read '{word}'"
    if not test.problem and not os.path.isfile(test.filelist):
        test.problem = f"{where}: no file list {test.filelist}"
    return test


def parse_suites(patterns):
    files = sorted({f for p in patterns for f in glob.glob(p)})
    tests, seen = [], {}
    for path in files:
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                words = line.split("#", 1)[0].split()
                if not words:
                    continue
                where = f"{path}:{number}"
                test = parse_line(words, where)
                if test.name in seen:
                    test.problem = f"{where}: name already used at {seen[test.name]}"
                seen[test.name] = where
                tests.append(test)
    return files, tests


def read_known(path):
    if not path or not os.path.isfile(path):
        return set()
    with open(path) as handle:
        return {line.split("#", 1)[0].split()[0] for line in handle
                if line.split("#", 1)[0].strip()}


# Every command runs in its own process group, so that a time-out or a stop
# kills what it started too
RUNNING = set()
GUARD = threading.Lock()
STOPPING = threading.Event()


def group_cpu(group):
    # The shell of a command that times out is killed before it reaps its
    # children, so their CPU time is read here first
    total = 0
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
        except OSError:
            continue
        if int(fields[2]) == group:
            total += sum(int(value) for value in fields[11:15])
    return total / os.sysconf("SC_CLK_TCK")


def run_command(command, log, timeout_s):
    log.write(f"$ {command}\n")
    log.flush()
    with GUARD:
        if STOPPING.is_set():
            return None, 0.0
        process = subprocess.Popen(command, shell=True, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        RUNNING.add(process)
    state = {"ended": False, "timed_out": False, "cpu": 0.0}

    def expire():
        with GUARD:
            if state["ended"]:
                return
            state["timed_out"] = True
            state["cpu"] = group_cpu(process.pid)
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

    # Reap the child ourselves, because wait4 gives the CPU time of the whole
    # command (the shell and every process it waited for) and Popen.wait drops it
    timer = threading.Timer(timeout_s, expire)
    timer.daemon = True
    timer.start()
    try:
        _, status, usage = os.wait4(process.pid, 0)
    finally:
        timer.cancel()
        with GUARD:
            state["ended"] = True
            RUNNING.discard(process)
    process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    if state["timed_out"]:
        return None, max(cpu, state["cpu"])
    return process.returncode, cpu


def stop_all():
    with GUARD:
        STOPPING.set()
        for process in RUNNING:
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass


# Tests that differ only in seed and plusargs share one build
class Build:
    def __init__(self, test, workdir, key):
        self.top, self.filelist, self.params = test.top, test.filelist, test.params
        self.workdir = workdir
        self.key = key
        self.log = os.path.join(workdir, "build.log")
        self.tests = []
        self.started = None
        self.running = 0
        self.warm = False

    def describe(self):
        params = ",".join(f"{k}={v}" for k, v in self.params) or "default"
        return f"{self.top} {os.path.basename(self.filelist)} {params}"


def fields(item, args, workdir):
    params = " ".join(args.param_format.format(name=k, value=v) for k, v in item.params)
    return {"filelist": item.filelist, "top": item.top, "workdir": workdir, "params": params,
            "build_jobs": args.build_jobs, "outdir": args.outdir}


def run_build(build, args):
    os.makedirs(build.workdir, exist_ok=True)
    start = build.started = time.monotonic()
    try:
        command = args.build_cmd.format(**fields(build, args, build.workdir))
    except (KeyError, IndexError) as error:
        return f"build command names {error}, which a build does not have", 0.0, 0.0
    with open(build.log, "w") as log:
        log.write(f"build {build.describe()}, timeout {args.build_timeout} s\n")
        status, cpu = run_command(command, log, args.build_timeout)
    elapsed = time.monotonic() - start
    if status is None:
        return f"build timed out after {args.build_timeout} s", elapsed, cpu
    if status != 0:
        return f"build exit status {status}", elapsed, cpu
    return "", elapsed, cpu


# The folder, first log line and command of a test run. The mutants' baseline
# compares a log's first two lines with these before it reuses the log.
def test_workdir(test, build, args):
    return build.workdir if build else os.path.join(args.outdir, args.sim_name, test.top)


def test_header(test, seed):
    return f"test {test.name} from {test.source}, seed {seed}, timeout {test.timeout_s} s"


def test_command(test, args, workdir, seed):
    values = fields(test, args, workdir)
    values.update(seed=seed, test=test.name,
                  plusargs=" ".join(shlex.quote(p) for p in test.plusargs))
    return args.run_cmd.format(**values)


def run_test(test, build, args):
    workdir = test_workdir(test, build, args)
    os.makedirs(workdir, exist_ok=True)
    log_path = os.path.join(args.outdir, f"{test.name}.log")
    seed = args.seed or test.seed
    start = test.started = time.monotonic()
    try:
        command = test_command(test, args, workdir, seed)
    except (KeyError, IndexError) as error:
        return False, f"run command names {error}, which a test does not have", 0.0, 0.0
    with open(log_path, "w") as log:
        log.write(test_header(test, seed) + "\n")
        if build:
            log.write(f"build {build.describe()} in {build.workdir}, log {build.log}\n")
        status, cpu = run_command(command, log, test.timeout_s)
    elapsed = time.monotonic() - start
    if status is None:
        return False, f"timeout after {test.timeout_s} s", elapsed, cpu
    if status != 0:
        return False, f"exit status {status}", elapsed, cpu
    verdict = None
    with open(log_path, errors="replace") as handle:
        for line in handle:
            match = VERDICT.match(line)
            if match:
                verdict = match.group(1)
    if verdict is None:
        return False, "no TEST PASSED or TEST FAILED line", elapsed, cpu
    if verdict != "PASSED":
        return False, "TEST FAILED", elapsed, cpu
    return True, "", elapsed, cpu


# Job slots. Under make -j the runner shares make's jobserver with the other
# steps of the same make: its first job runs on the slot that make gave the
# runner itself, and every further job takes a token from the jobserver's
# fifo and gives it back when it ends. Without a jobserver, --jobs alone
# limits the jobs.
class Slots:
    def __init__(self):
        self.fd = None
        self.tokens = []
        self.used = 0
        for word in os.environ.get("MAKEFLAGS", "").split():
            if word.startswith("--jobserver-auth=fifo:"):
                path = word.split(":", 1)[1]
                try:
                    self.fd = os.open(path, os.O_RDWR | os.O_NONBLOCK)
                except OSError as error:
                    raise RuntimeError(f"cannot open make's jobserver {path}: {error}")

    def shared(self):
        return self.fd is not None

    def take(self):
        if self.used == 0 or self.fd is None:
            self.used += 1
            return True
        try:
            token = os.read(self.fd, 1)
        except BlockingIOError:
            return False
        if not token:
            return False
        self.tokens.append(token)
        self.used += 1
        return True

    def give(self):
        self.used -= 1
        if self.tokens:
            os.write(self.fd, self.tokens.pop())

    def close(self):
        while self.tokens:
            os.write(self.fd, self.tokens.pop())
        if self.fd is not None:
            os.close(self.fd)
            self.fd = None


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
    parser.add_argument("--select", required=True, help="comma-separated name patterns")
    parser.add_argument("--seed", type=int, default=0)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--outdir", required=True)
    parser.add_argument("--sim-name", required=True)
    parser.add_argument("--build-cmd", default="")
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--run-cmd", required=True)
    parser.add_argument("--param-format", required=True)
    parser.add_argument("--mem-gb", type=float, default=0.0)
    args = parser.parse_args()
    args.jobs = max(1, args.jobs)
    if args.mem_gb <= 0:
        args.mem_gb = max(DEFAULT_MEM_GB, available_gb() - 1.0)

    files, tests = parse_suites(args.suites)
    known = read_known(args.known)
    patterns = [p for p in args.select.split(",") if p]
    selected = [t for t in tests if any(fnmatch.fnmatchcase(t.name, p) for p in patterns)]
    if not selected:
        print(f"no test matches '{args.select}' in {len(files)} suite files")
        print("0 passed, 1 failed")
        return 1
    os.makedirs(args.outdir, exist_ok=True)
    passed, failed = [], []

    # Table of every build and test run, one row as each ends
    began = time.monotonic()
    table = open(os.path.join(args.outdir, TABLE), "w")
    table.write("kind\tname\tbuild\tkey\tverdict\tstart_s\twall_s\tcpu_s\n")

    def tabulate(kind, name, build, verdict, item, elapsed, cpu):
        start = item.started - began if item.started is not None else 0.0
        table.write(f"{kind}\t{name}\t{build.describe() if build else '-'}\t"
                    f"{build.key if build else '-'}\t{verdict}\t{start:.1f}\t"
                    f"{elapsed:.1f}\t{cpu:.1f}\n")
        table.flush()

    def record(test, ok, reason, elapsed, cpu):
        log = os.path.join(args.outdir, f"{test.name}.log")
        ran = test.started is not None
        if ran:
            tabulate("test", test.name, test.build, "pass" if ok else "fail", test, elapsed, cpu)
        if ok:
            passed.append(test.name)
            note = " (listed as known fail)" if test.name in known else ""
            print(f"PASS {test.name} {elapsed:.1f} s, cpu {cpu:.1f} s{note}", flush=True)
            return
        failed.append(test.name)
        prefix = "KNOWN FAIL" if test.name in known else "FAIL"
        spent = f", {elapsed:.1f} s, cpu {cpu:.1f} s" if ran else ""
        print(f"{prefix} {test.name}: {reason}{spent}, see {log}", flush=True)

    names = {t.name for t in tests}
    for pattern in patterns:
        if not any(c in pattern for c in "*?[") and pattern not in names:
            failed.append(pattern)
            print(f"FAIL {pattern}: no test of that name in {len(files)} suite files", flush=True)
    runnable = []
    for test in selected:
        if test.problem:
            failed.append(test.name)
            print(f"FAIL {test.name}: {test.problem}", flush=True)
        else:
            runnable.append(test)

    # One build per distinct top, file list, parameters and build command.
    # Without a build command the groups only name the tests that share the
    # simulator's compile.
    groups = {}
    for test in runnable:
        text = "\n".join([args.build_cmd, test.top, test.filelist]
                         + [f"{k}={v}" for k, v in test.params])
        key = hashlib.sha1(text.encode()).hexdigest()[:12]
        if key not in groups:
            workdir = os.path.join(args.outdir, args.sim_name, f"{test.top}_{key}")
            groups[key] = Build(test, workdir, key)
        groups[key].tests.append(test)
        test.build = groups[key]
    builds = groups if args.build_cmd else {}
    print(f"{len(runnable)} tests to run, at most {args.jobs} at once "
          f"in {args.mem_gb:.1f} GB", flush=True)
    max_builds = max(1, min(MAX_BUILDS, len(builds)))
    # Cores this process may use, which taskset narrows and os.cpu_count ignores
    cores = len(os.sched_getaffinity(0))
    args.build_jobs = max(1, min(args.jobs, cores) // max_builds)
    slots = Slots()
    if slots.shared():
        print("job slots shared with make's jobserver", flush=True)

    # Builds start first, most tests first, at most max_builds at once. Tests
    # wait longest first (their time limit stands for their length), and
    # start while a job is free and their memory fits in what the running
    # tests leave of the budget. A test larger than the budget starts when
    # nothing else runs. Every build and test holds a job slot.
    build_queue = sorted(builds.values(), key=lambda b: -len(b.tests))
    waiting = []
    pending = {}

    def queue_tests(queued, build):
        waiting.extend((test, build) for test in queued)
        waiting.sort(key=lambda entry: -entry[0].timeout_s)

    # The simulator compiles on a cache miss, and tests of one group that
    # start together all miss. So one test of a group runs alone until it ends
    # and leaves the compile in the cache for the others.
    def held_back(test):
        group = test.build
        return not args.build_cmd and not group.warm and group.running > 0

    def start_jobs(build_pool, test_pool):
        kinds = [kind for kind, item in pending.values()]
        while build_queue and kinds.count("build") < max_builds and len(kinds) < args.jobs:
            if not slots.take():
                return
            build = build_queue.pop(0)
            pending[build_pool.submit(run_build, build, args)] = ("build", build)
            kinds.append("build")
        running = [item for kind, item in pending.values() if kind == "test"]
        memory = sum(test.mem_gb for test in running)
        for entry in list(waiting):
            if len(kinds) >= args.jobs:
                break
            test, build = entry
            if running and memory + test.mem_gb > args.mem_gb:
                continue
            if held_back(test):
                continue
            if not slots.take():
                return
            waiting.remove(entry)
            running.append(test)
            kinds.append("test")
            memory += test.mem_gb
            test.build.running += 1
            pending[test_pool.submit(run_test, test, build, args)] = ("test", test)

    with concurrent.futures.ThreadPoolExecutor(max_workers=max_builds) as build_pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as test_pool:
        try:
            if not args.build_cmd:
                queue_tests(runnable, None)
            start_jobs(build_pool, test_pool)
            while pending or waiting or build_queue:
                # A job that waits for a jobserver token is tried again each second
                done, _ = concurrent.futures.wait(
                    pending, timeout=1.0 if slots.shared() else None,
                    return_when=concurrent.futures.FIRST_COMPLETED)
                for future in done:
                    kind, item = pending.pop(future)
                    slots.give()
                    try:
                        result = future.result()
                    except Exception as error:
                        result = (f"runner error {error!r}", 0.0, 0.0) if kind == "build" \
                            else (False, f"runner error {error!r}", 0.0, 0.0)
                    if kind == "test":
                        item.build.running -= 1
                        item.build.warm = True
                        record(item, *result)
                        continue
                    reason, elapsed, cpu = result
                    if item.started is not None:
                        tabulate("build", item.describe(), item, "fail" if reason else "pass",
                                 item, elapsed, cpu)
                    if not reason:
                        print(f"BUILD {item.describe()} made in {elapsed:.1f} s, cpu {cpu:.1f} s "
                              f"for {len(item.tests)} tests", flush=True)
                        queue_tests(item.tests, item)
                        continue
                    print(f"BUILD FAILED {item.describe()}: {reason}, cpu {cpu:.1f} s, "
                          f"see {item.log}", flush=True)
                    for line in log_tail(item.log, 5):
                        print(f"  {line.rstrip()}", flush=True)
                    for test in item.tests:
                        with open(os.path.join(args.outdir, f"{test.name}.log"), "w") as log:
                            log.write(f"test {test.name}: build failed ({reason}), "
                                      f"see {item.log}\n")
                        record(test, False, f"build failed ({reason})", 0.0, 0.0)
                start_jobs(build_pool, test_pool)
        except KeyboardInterrupt:
            # Queued builds and tests must not start while the pools wind down
            stop_all()
            build_pool.shutdown(cancel_futures=True)
            test_pool.shutdown(cancel_futures=True)
            raise
        finally:
            slots.close()

    unexpected = [name for name in failed if name not in known]
    known_failed = [name for name in failed if name in known]
    if known_failed:
        print(f"known fails: {' '.join(sorted(known_failed))}")
    if unexpected:
        print(f"failures: {' '.join(sorted(unexpected))}")
    table.close()
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"CPU time of builds and tests: {usage.ru_utime + usage.ru_stime:.0f} s, "
          f"each in {os.path.join(args.outdir, TABLE)}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except KeyboardInterrupt:
        print("stopped, every build and test killed")
        sys.exit(130)
