#!/usr/bin/env python3
"""Run one command under a memory and wall-time limit and record what it used."""

import argparse
import os
import signal
import subprocess
import sys
import time

POLL_SECONDS = 1.0


def tree_rss_bytes(root_pid):
    """Resident memory of a process and all of its descendants."""
    children = {}
    rss = {}
    page = os.sysconf("SC_PAGE_SIZE")
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
            with open(f"/proc/{entry}/statm") as handle:
                resident = int(handle.read().split()[1])
        except (OSError, IndexError, ValueError):
            continue
        pid = int(entry)
        children.setdefault(int(fields[1]), []).append(pid)
        rss[pid] = resident * page
    total = 0
    pending = [root_pid]
    while pending:
        pid = pending.pop()
        total += rss.get(pid, 0)
        pending.extend(children.get(pid, []))
    return total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--max-gb", type=float, required=True)
    parser.add_argument("--max-minutes", type=float, required=True)
    parser.add_argument("--log", required=True, help="standard output and error")
    parser.add_argument("--usage", required=True, help="file for the time and peak memory")
    parser.add_argument("command", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    if not command:
        parser.error("no command")

    limit = args.max_gb * 2**30
    deadline = args.max_minutes * 60
    start = time.monotonic()
    peak = 0
    verdict = "done"

    # Own process group, so the whole tree can be stopped at once. It is out
    # of reach of a Ctrl-C at the terminal, so we pass such signals on.
    with open(args.log, "w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, start_new_session=True)

        def stop(signum, frame):
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
            sys.exit(128 + signum)

        for signum in (signal.SIGINT, signal.SIGTERM, signal.SIGHUP):
            signal.signal(signum, stop)
        while process.poll() is None:
            peak = max(peak, tree_rss_bytes(process.pid))
            elapsed = time.monotonic() - start
            if peak > limit:
                verdict = "out of memory"
            elif elapsed > deadline:
                verdict = "out of time"
            if verdict != "done":
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                break
            time.sleep(POLL_SECONDS)

    elapsed = time.monotonic() - start
    status = process.returncode
    if verdict == "done" and status < 0:
        verdict = f"killed by signal {-status}"
    elif verdict == "done" and status != 0:
        verdict = f"exit {status}"
    with open(args.usage, "w") as usage:
        usage.write(f"verdict\t{verdict}\n")
        usage.write(f"minutes\t{elapsed / 60:.1f}\n")
        usage.write(f"peak_gb\t{peak / 2**30:.2f}\n")
    if verdict != "done":
        print(f"{verdict} after {elapsed / 60:.1f} min, peak {peak / 2**30:.2f} GB "
              f"(limits {args.max_minutes:g} min, {args.max_gb:g} GB)", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
