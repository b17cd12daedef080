#!/usr/bin/env python3
"""Line, branch, toggle and cover point figures of the coverage runs."""

import argparse
import os
import re
import subprocess
import sys

KINDS = ("line", "branch", "toggle", "all")
COVER_LABEL = re.compile(r"\b(c_\w+)\s*:\s*cover\s+property")


class Problem(Exception):
    pass


def parse_ranges(text):
    lines = set()
    for part in text.split(","):
        if not re.fullmatch(r"\d+(-\d+)?", part):
            raise Problem(f"cannot read the line range '{text}'")
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path):
    # A point is C '<key><value>...' count, each key led by \x01 and its value by \x02
    points = []
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                raise Problem(f"{path}:{number}: cannot read '{line[:80]}'")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                if "\x02" not in item:
                    raise Problem(f"{path}:{number}: field without a value '{item[:40]}'")
                key, value = item.split("\x02", 1)
                fields[key] = value
            for key in ("f", "l", "t"):
                if key not in fields:
                    raise Problem(f"{path}:{number}: point without '{key}'")
            if not fields["l"].isdigit():
                raise Problem(f"{path}:{number}: line '{fields['l']}' is not a number")
            try:
                fields["span"] = {int(fields["l"])} | parse_ranges(fields.get("S", fields["l"]))
            except Problem as error:
                raise Problem(f"{path}:{number}: {error}")
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def read_exclusions(path):
    # file[:first[-last]] kind "text on the first line" reason
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            where = f"{path}:{number}"
            match = re.fullmatch(r'(\S+)\s+(\S+)\s+"([^"]*)"\s+(\S.*)', text)
            if not match:
                raise Problem(f"{where}: needs a place, a kind, a quoted line text and a reason")
            place, kind, pattern, reason = match.groups()
            if kind not in KINDS:
                raise Problem(f"{where}: kind '{kind}' is not one of {', '.join(KINDS)}")
            if ":" in place:
                name, span = place.split(":", 1)
                if not re.fullmatch(r"\d+(-\d+)?", span):
                    raise Problem(f"{where}: cannot read the lines '{span}'")
                first, _, last = span.partition("-")
                lines = set(range(int(first), int(last or first) + 1))
            else:
                name, first, lines = place, None, None
            if not os.path.isfile(name):
                raise Problem(f"{where}: no file {name}")
            if first is not None:
                with open(name, errors="replace") as source:
                    body = source.read().split("\n")
                if int(first) > len(body) or pattern not in body[int(first) - 1]:
                    raise Problem(f"{where}: line {first} of {name} no longer holds '{pattern}'")
            rules.append({"where": where, "file": name, "lines": lines, "kind": kind,
                          "reason": reason, "used": 0})
    return rules


def excluded(rules, name, line, kind):
    for rule in rules:
        if rule["file"] != name or rule["kind"] not in (kind, "all"):
            continue
        if rule["lines"] is None or line in rule["lines"]:
            rule["used"] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def runs(lines):
    # Consecutive line numbers as (first, last) pairs
    result = []
    for line in sorted(lines):
        if result and line == result[-1][1] + 1:
            result[-1][1] = line
        else:
            result.append([line, line])
    return result


def collect(runs):
    # The data of every test of a run that passed, and the tests left out
    data, lost = [], []
    for run in runs:
        folder, _, listing = run.partition("=")
        with open(listing) as handle:
            tests = [line.split("#", 1)[0].split()[0] for line in handle
                     if line.split("#", 1)[0].strip()]
        if not tests:
            raise Problem(f"no test in {listing}")
        log = os.path.join(folder, "run.log")
        passed = set()
        if os.path.isfile(log):
            with open(log, errors="replace") as handle:
                passed = {line.split()[1] for line in handle if line.startswith("PASS ")}
        for test in tests:
            path = os.path.join(folder, f"{test}.dat")
            if test in passed and os.path.isfile(path) and os.path.getsize(path):
                data.append(path)
            else:
                lost.append(f"{os.path.basename(folder)} {test}")
    return data, lost


def merge(data, path):
    result = subprocess.run(["verilator_coverage", "--write", path] + data,
                            capture_output=True, text=True)
    if result.returncode != 0:
        raise Problem(f"merge into {path} failed: {(result.stdout + result.stderr).strip()[-400:]}")
    return read_points(path)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runs", required=True, nargs="+",
                        help="FOLDER=TEST_LIST of the tests that count lines, branches and cover points")
    parser.add_argument("--toggle-runs", default=[], nargs="*",
                        help="FOLDER=TEST_LIST of the tests that count toggles")
    parser.add_argument("--merged", required=True)
    parser.add_argument("--toggle-merged", default="")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--covers", required=True, nargs="+")
    parser.add_argument("--units", required=True, nargs="+", help="RTL files to report")
    parser.add_argument("--toggle-units", default=[], nargs="*", help="RTL files with toggle figures")
    parser.add_argument("--prefix", default="rtl/", help="other files with points to report")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--scope", default="full", choices=("full", "subset"),
                        help="a subset run lists a total below the target or a missed cover "
                             "point without failing")
    parser.add_argument("--uncovered", default="")
    args = parser.parse_args()

    # Both kinds of test can share one build and so one data file, which
    # holds every kind of point. Each figure is taken from its own tests only.
    try:
        data, lost = collect(args.runs)
        if not data:
            raise Problem("no test left coverage data")
        points = [p for p in merge(data, args.merged) if p["t"] != "toggle"]
        if args.toggle_runs:
            if not args.toggle_merged:
                raise Problem("toggle runs given without --toggle-merged")
            toggle_data, toggle_lost = collect(args.toggle_runs)
            lost += [test for test in toggle_lost if test not in lost]
            if not toggle_data:
                raise Problem("no toggle test left coverage data")
            known = ("line", "branch", "user")
            points += [p for p in merge(toggle_data, args.toggle_merged) if p["t"] not in known]
        rules = read_exclusions(args.exclusions)
        labels = []
        for path in args.covers:
            with open(path) as handle:
                labels += COVER_LABEL.findall(handle.read())
        if not labels:
            raise Problem(f"no cover point in {' '.join(args.covers)}")
    except (Problem, OSError, ValueError) as error:
        print(f"FAIL coverage: {error}")
        return 1

    # Points of every instance and build are merged by place and kind, and a
    # toggle point by its signal bit and direction
    lines = {}
    branches = {}
    toggles = {}
    covers = {}
    for point in points:
        name = point["f"]
        kind = point["t"]
        if kind == "user":
            label = point.get("o", "")
            covers[label] = covers.get(label, 0) + point["count"]
            continue
        if kind == "toggle":
            if name in args.toggle_units:
                key = (int(point["l"]), point.get("o", ""))
                bits = toggles.setdefault(name, {})
                bits[key] = bits.get(key, 0) + point["count"]
            continue
        if kind not in ("line", "branch"):
            print(f"FAIL coverage: point of unknown kind '{kind}' in {name}")
            return 1
        unit = lines.setdefault(name, {})
        for line in point["span"]:
            unit[line] = unit.get(line, 0) + point["count"]
        if kind == "branch":
            key = (int(point["l"]), point.get("n", ""), point.get("o", ""))
            arms = branches.setdefault(name, {})
            arms[key] = arms.get(key, 0) + point["count"]

    units = list(dict.fromkeys(args.units))
    units += sorted(f for f in lines if f.startswith(args.prefix) and f not in units)
    whole = {r["file"] for r in rules if r["lines"] is None and r["kind"] == "all"}
    for rule in rules:
        if rule["lines"] is None and rule["kind"] == "all":
            rule["used"] += 1
    rows = []
    uncovered = []
    missed = []
    for name in units:
        if name in whole:
            continue
        unit_lines = {l: c for l, c in lines.get(name, {}).items()
                      if not excluded(rules, name, l, "line")}
        unit_arms = {k: c for k, c in branches.get(name, {}).items()
                     if not excluded(rules, name, k[0], "branch")}
        unit_bits = {k: c for k, c in toggles.get(name, {}).items()
                     if not excluded(rules, name, k[0], "toggle")}
        row = {"name": name}
        if name in lines:
            row["lines"] = (sum(1 for c in unit_lines.values() if c), len(unit_lines))
            row["branches"] = (sum(1 for c in unit_arms.values() if c), len(unit_arms))
        if name in args.toggle_units:
            row["toggles"] = (sum(1 for c in unit_bits.values() if c), len(unit_bits))
        rows.append(row)
        for first, last in runs(l for l, c in unit_lines.items() if not c):
            uncovered.append((last - first + 1, name, first, last))
        for (line, _, arm), count in sorted(unit_arms.items()):
            if not count:
                missed.append(f"branch {arm:<9}  {name}:{line}")
        for (line, bit), count in sorted(unit_bits.items()):
            if not count:
                missed.append(f"toggle {bit}  {name}:{line}")
    stale = [r for r in rules if not r["used"]]

    # Lines and branches are aimed at in total, toggles per file
    width = max(len(u) for u in units)
    print(f"{'unit':<{width}}  {'lines':>15}  {'branches':>15}  {'toggles':>17}")
    misses = []
    failures = []
    gated = failures if args.scope == "full" else misses
    for row in rows:
        name = row["name"]
        cells = []
        notes = []
        for kind in ("lines", "branches", "toggles"):
            if kind not in row:
                cells.append(f"{'-':>15}" if kind != "toggles" else "")
                continue
            hit, total = row[kind]
            cells.append(f"{hit:>5}/{total:<5} {percent(hit, total):5.1f}%"
                         if kind != "toggles" else f"{hit:>6}/{total:<6} {percent(hit, total):5.1f}%")
            if percent(hit, total) < args.target:
                notes.append(kind)
                miss = f"{name} {kind} {percent(hit, total):.1f}%"
                (failures if kind == "toggles" else misses).append(miss)
        if "lines" not in row and "toggles" not in row:
            notes.append("no points")
            misses.append(f"{name} has no coverage points")
        elif "toggles" in row and not row["toggles"][1]:
            failures.append(f"{name} has no toggle points")
        note = f"  miss ({' and '.join(notes)})" if notes else ""
        print(f"{name:<{width}}  {'  '.join(cells)}{note}".rstrip())
    totals = []
    for kind in ("lines", "branches"):
        hit = sum(row[kind][0] for row in rows if kind in row)
        total = sum(row[kind][1] for row in rows if kind in row)
        totals.append(f"{hit:>5}/{total:<5} {percent(hit, total):5.1f}%")
        if percent(hit, total) < args.target:
            gated.append(f"total {kind} {percent(hit, total):.1f}% below {args.target:.0f}%")
    print(f"{'total':<{width}}  {'  '.join(totals)}")
    for name in sorted(whole):
        print(f"{name:<{width}}  {'excluded':>15}  {'excluded':>15}")
    print(f"\n{len(rules)} exclusions in {args.exclusions}, {len(whole)} of them whole files")

    hit_by = {}
    for path in data:
        test = os.path.splitext(os.path.basename(path))[0]
        try:
            for point in read_points(path):
                if point["t"] == "user" and point["count"]:
                    hit_by.setdefault(point.get("o", ""), set()).add(test)
        except (Problem, OSError) as error:
            print(f"FAIL coverage: {error}")
            return 1

    print("\ncover point                 hits  result")
    for label in labels:
        if label not in covers:
            print(f"{label:<26} {'-':>6}  missed (not built)")
            gated.append(f"cover point {label} not built")
        elif covers[label] == 0:
            print(f"{label:<26} {0:>6}  missed")
            gated.append(f"cover point {label} missed")
        else:
            tests = sorted(hit_by.get(label, []))
            named = f" by {', '.join(tests[:4])}{' and others' if len(tests) > 4 else ''}" if tests else ""
            print(f"{label:<26} {covers[label]:>6}  hit{named}")
    for label in sorted(set(covers) - set(labels)):
        print(f"{label:<26} {covers[label]:>6}  not a cover point of the plan")

    if args.uncovered:
        with open(args.uncovered, "w") as handle:
            for size, name, first, last in sorted(uncovered, key=lambda u: (-u[0], u[1], u[2])):
                handle.write(f"lines {size:5d}  {name}:{first}-{last}\n")
            for line in missed:
                handle.write(f"{line}\n")
        print(f"\nuncovered lines, branches and toggles: {args.uncovered}")

    # A file's line or branch figure below the target is only listed
    status = 0
    for rule in stale:
        print(f"FAIL coverage: exclusion at {rule['where']} matches no point")
        status = 1
    if misses:
        print("\nlisted, not failing:")
        for miss in misses:
            print(f"  MISS {miss}")
    if failures:
        print(f"\ncoverage target of {args.target:.0f}% missed:")
        for failure in failures:
            print(f"  FAIL {failure}")
        status = 1
    elif args.scope == "full":
        print(f"\ncoverage target of {args.target:.0f}% met")
    if lost:
        print(f"FAIL coverage: the figures leave out these tests, which failed or left no data: "
              f"{', '.join(lost)}")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
