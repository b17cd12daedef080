#!/usr/bin/env python3
"""Line, branch and cover point figures from merged Verilator coverage data."""

import argparse
import os
import re
import sys

KINDS = ("line", "branch", "all")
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--covers", required=True, nargs="+")
    parser.add_argument("--units", required=True, nargs="+", help="RTL files to report")
    parser.add_argument("--prefix", default="rtl/", help="other files with points to report")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--uncovered", default="")
    parser.add_argument("--test-data", nargs="*", default=[],
                        help="data of each test, to name the tests that hit a cover point")
    args = parser.parse_args()

    try:
        if not os.path.isfile(args.data):
            raise Problem(f"no coverage data {args.data}")
        points = read_points(args.data)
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

    # Points of every instance and build are merged by place and kind
    lines = {}
    branches = {}
    covers = {}
    for point in points:
        name = point["f"]
        kind = point["t"]
        if kind == "user":
            label = point.get("o", "")
            covers[label] = covers.get(label, 0) + point["count"]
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
    missing = [u for u in units if u not in lines and u not in whole]
    rows = []
    uncovered = []
    missed_arms = []
    for name in units:
        if name in whole:
            continue
        unit_lines = {l: c for l, c in lines.get(name, {}).items()
                      if not excluded(rules, name, l, "line")}
        unit_arms = {k: c for k, c in branches.get(name, {}).items()
                     if not excluded(rules, name, k[0], "branch")}
        line_hit = sum(1 for c in unit_lines.values() if c)
        arm_hit = sum(1 for c in unit_arms.values() if c)
        rows.append((name, line_hit, len(unit_lines), arm_hit, len(unit_arms)))
        for first, last in runs(l for l, c in unit_lines.items() if not c):
            uncovered.append((last - first + 1, name, first, last))
        for (line, _, arm), count in sorted(unit_arms.items()):
            if not count:
                missed_arms.append((name, line, arm))
    stale = [r for r in rules if not r["used"]]

    width = max(len(u) for u in units)
    print(f"{'unit':<{width}}  {'lines':>15}  {'branches':>15}")
    misses = []
    for name, line_hit, line_total, arm_hit, arm_total in rows:
        if name in missing:
            print(f"{name:<{width}}  {'no points':>15}  {'no points':>15}  miss")
            misses.append(f"{name} has no coverage points")
            continue
        line_pct = percent(line_hit, line_total)
        arm_pct = percent(arm_hit, arm_total)
        mark = []
        if line_pct < args.target:
            mark.append("lines")
        if arm_pct < args.target:
            mark.append("branches")
        note = f"  miss ({' and '.join(mark)})" if mark else ""
        print(f"{name:<{width}}  {line_hit:>5}/{line_total:<5} {line_pct:5.1f}%"
              f"  {arm_hit:>5}/{arm_total:<5} {arm_pct:5.1f}%{note}")
    line_hit = sum(r[1] for r in rows)
    line_total = sum(r[2] for r in rows)
    arm_hit = sum(r[3] for r in rows)
    arm_total = sum(r[4] for r in rows)
    total_line = percent(line_hit, line_total)
    total_arm = percent(arm_hit, arm_total)
    print(f"{'total':<{width}}  {line_hit:>5}/{line_total:<5} {total_line:5.1f}%"
          f"  {arm_hit:>5}/{arm_total:<5} {total_arm:5.1f}%")
    if total_line < args.target:
        misses.append(f"total lines {total_line:.1f}% below {args.target:.0f}%")
    if total_arm < args.target:
        misses.append(f"total branches {total_arm:.1f}% below {args.target:.0f}%")
    for name, line_hit_u, line_total_u, arm_hit_u, arm_total_u in rows:
        if name in missing:
            continue
        if percent(line_hit_u, line_total_u) < args.target:
            misses.append(f"{name} lines {percent(line_hit_u, line_total_u):.1f}%")
        if percent(arm_hit_u, arm_total_u) < args.target:
            misses.append(f"{name} branches {percent(arm_hit_u, arm_total_u):.1f}%")

    for name in sorted(whole):
        print(f"{name:<{width}}  {'excluded':>15}  {'excluded':>15}")
    print(f"\n{len(rules)} exclusions in {args.exclusions}, {len(whole)} of them whole files")

    hit_by = {}
    for path in args.test_data:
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
            misses.append(f"cover point {label} not built")
        elif covers[label] == 0:
            print(f"{label:<26} {0:>6}  missed")
            misses.append(f"cover point {label} missed")
        else:
            tests = sorted(hit_by.get(label, []))
            named = f" by {', '.join(tests[:4])}{' and others' if len(tests) > 4 else ''}" if tests else ""
            print(f"{label:<26} {covers[label]:>6}  hit{named}")
    unknown = sorted(set(covers) - set(labels))
    for label in unknown:
        print(f"{label:<26} {covers[label]:>6}  not a cover point of the plan")

    if args.uncovered:
        with open(args.uncovered, "w") as handle:
            for size, name, first, last in sorted(uncovered, key=lambda u: (-u[0], u[1], u[2])):
                handle.write(f"lines {size:5d}  {name}:{first}-{last}\n")
            for name, line, arm in missed_arms:
                handle.write(f"branch {arm:<9}  {name}:{line}\n")
        print(f"\nuncovered lines by block: {args.uncovered}")

    status = 0
    for rule in stale:
        print(f"FAIL coverage: exclusion at {rule['where']} matches no point")
        status = 1
    if misses:
        print(f"\ncoverage target of {args.target:.0f}% missed:")
        for miss in misses:
            print(f"  MISS {miss}")
    else:
        print(f"\ncoverage target of {args.target:.0f}% met")
    return status


if __name__ == "__main__":
    sys.exit(main())
