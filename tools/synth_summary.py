#!/usr/bin/env python3
"""Summary table and failing paths of one synthesis run, from its reports."""

import argparse
import fnmatch
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def field(text, pattern, path, convert=float):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise ReportError(f"no '{pattern}' in {path}")
    return convert(match.group(1))


def parse_paths(text):
    """Paths of a timing report as (end, start, slack, levels)."""
    paths = []
    for block in re.split(r"^(?=Endpoint )", text, flags=re.MULTILINE):
        head = re.match(r"Endpoint (\S+), slack (-?[\d.]+)", block)
        if not head:
            continue
        start = re.search(r"^Startpoint (\S+?),? ", block, re.MULTILINE)
        if not start or not re.search(r"^\s+-?[\d.]+\s+slack", block, re.MULTILINE):
            raise ReportError(f"path to {head.group(1)} has no start or slack")
        arcs = [line for line in block.splitlines() if " -> " in line]
        levels = len(arcs)
        if arcs and start.group(1) in arcs[0]:
            levels -= 1
        paths.append((head.group(1), start.group(1), float(head.group(2)), levels))
    return paths


def matches(pattern, name):
    include, _, exclude = pattern.partition("!")
    hit = any(fnmatch.fnmatchcase(name, glob) for glob in include.split(",") if glob)
    miss = any(fnmatch.fnmatchcase(name, glob) for glob in exclude.split(",") if glob)
    return hit and not miss


def short_name(name):
    """Register or port name without bit indices, cell tags and pin."""
    name = re.sub(r"\$_[A-Za-z0-9_]*?_(?=/|$)", "", name)
    name = re.sub(r"/(D|CLK|CK|QN?)$", "", name)
    return re.sub(r"\[\d+\]", "", name)


def module_cells(path):
    """Own cells of every module of the cell report."""
    modules = {}
    current = None
    for line in read(path).splitlines():
        head = re.match(r"=== (.+) ===", line)
        if head:
            current = head.group(1)
            continue
        total = re.match(r"\s+(\d+)\s+[\d.]+ cells$", line)
        if total and current is not None:
            modules[current] = int(total.group(1))
    if not modules:
        raise ReportError(f"unparsed cell report {path}")
    return modules


def section(outdir, top, kind, expected):
    """Unit or group reports in the order the run gave them."""
    found = []
    for path in sorted(outdir.glob(f"{top}.{kind}.*.rpt")):
        text = read(path)
        name = field(text, rf"^{kind} (\S+)", path, str)
        pattern = field(text, r"^pattern (\S+)", path, str)
        count_name = "registers" if kind == "unit" else "endpoints"
        registers = field(text, rf"^{count_name} (\d+)", path, int)
        if registers == 0:
            raise ReportError(f"{kind} {name}: pattern {pattern} matches no {count_name}")
        paths = parse_paths(text)
        if not paths:
            raise ReportError(f"{kind} {name}: no timed path in {path}")
        entry = {"name": name, "index": field(text, r"^index (\d+)", path, int),
                 "pattern": pattern, "registers": registers,
                 "slack": paths[0][2], "path": paths[0]}
        if kind == "unit":
            entry["cells"] = field(text, r"^cells (\d+|module)$", path, str)
        found.append(entry)
    if len(found) != expected:
        raise ReportError(f"{len(found)} {kind} reports for {top} in {outdir}, {expected} expected")
    return sorted(found, key=lambda entry: entry["index"])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir", type=Path)
    parser.add_argument("top")
    parser.add_argument("--title", default="")
    parser.add_argument("--units", type=int, default=1, help="unit reports expected")
    parser.add_argument("--groups", type=int, default=0, help="group reports expected")
    parser.add_argument("--owner", action="append", default=[],
                        help="NAME=PATTERN, the unit a failing path belongs to by its end")
    args = parser.parse_args()
    outdir, top = args.outdir, args.top

    try:
        usage = read(outdir / f"{top}.usage")
        verdict = field(usage, r"^verdict\t(.+)$", outdir / f"{top}.usage", str)
        if verdict != "done":
            raise ReportError(f"run ended: {verdict}")
        minutes = field(usage, r"^minutes\t([\d.]+)", outdir / f"{top}.usage")
        peak_gb = field(usage, r"^peak_gb\t([\d.]+)", outdir / f"{top}.usage")
        log = read(outdir / f"{top}.log")
        estimate = re.search(r"\[FLOW-040\] .*the clock of (\d+) ps is (met with (\d+) ps to spare|missed by (\d+) ps)", log)
        if not estimate:
            raise ReportError(f"no layout estimate (FLOW-040) in {outdir / (top + '.log')}")
        estimate_slack = int(estimate.group(3)) if estimate.group(3) else -int(estimate.group(4))
        results_path = outdir / f"{top}.results.rpt"
        results = read(results_path)
        total_cells = field(results, r"^cells (\d+)", results_path, int)
        total_registers = field(results, r"^registers (\d+)", results_path, int)
        worst = field(results, r"^worst slack (-?[\d.]+)", results_path)
        units = section(outdir, top, "unit", args.units)
        modules = module_cells(outdir / f"{top}.cells.rpt")
        if top not in modules:
            raise ReportError(f"no module {top} in the cell report")
        for unit in units:
            if unit["cells"] != "module":
                unit["cells"] = int(unit["cells"])
            else:
                unit["cells"] = modules[top]
        groups = section(outdir, top, "group", args.groups)
        levels_by_end = {end: levels for end, _, _, levels in parse_paths(read(outdir / f"{top}.failing.rpt"))}
        failing = []
        ends_path = outdir / f"{top}.failing_ends.rpt"
        for line in read(ends_path).splitlines():
            match = re.match(r"Endpoint (\S+), slack (-?[\d.]+), from (\S+)$", line)
            if match:
                end, slack, start = match.group(1), float(match.group(2)), match.group(3)
                failing.append((end, start, slack, levels_by_end.get(end)))
            elif line.strip() == "no path is found" and worst >= 0:
                continue
            elif line.strip():
                raise ReportError(f"unparsed line in {ends_path}: {line[:80]}")
        if worst < 0 and not failing:
            raise ReportError(f"worst slack {worst} but no failing path in {ends_path}")
    except ReportError as error:
        print(f"FAIL synthesis report of {top}: {error}", file=sys.stderr)
        return 1

    # Summary table
    lines = [f"{args.title or top}: {minutes:.1f} min, peak {peak_gb:.1f} GB, "
             f"{total_cells} cells, {total_registers} registers",
             f"  worst slack {worst:.0f} ps, layout estimate {estimate_slack:+d} ps",
             f"  {'unit':<12} {'cells':>9} {'registers':>10} {'reg-to-reg WNS (ps)':>20}"]
    for unit in units:
        lines.append(f"  {unit['name']:<12} {unit['cells']:>9} {unit['registers']:>10} {unit['slack']:>20.0f}")
    if groups:
        lines.append(f"  {'step':<12} {'':>9} {'endpoints':>10} {'WNS (ps)':>20}")
    for group in groups:
        lines.append(f"  {group['name']:<12} {'':>9} {group['registers']:>10} {group['slack']:>20.0f}")
    summary = "\n".join(lines) + "\n"
    (outdir / f"{top}.summary.txt").write_text(summary)
    print(summary, end="")

    # Failing paths by unit of their end, one line per distinct register pair
    worst_by_pair = {}
    for end, start, slack, levels in failing:
        owners = [owner.split("=", 1) for owner in args.owner] or [(u["name"], u["pattern"]) for u in units]
        unit = next((name for name, pattern in owners if matches(pattern, end)), "other")
        key = (unit, short_name(start), short_name(end))
        best_slack, best_levels, count = worst_by_pair.get(key, (slack, levels, 0))
        if slack < best_slack or (slack == best_slack and best_levels is None):
            best_slack, best_levels = slack, levels
        worst_by_pair[key] = (best_slack, best_levels, count + 1)
    rows = sorted(worst_by_pair.items(), key=lambda item: (item[0][0], item[1][0]))
    with open(outdir / f"{top}.failing.txt", "w") as handle:
        handle.write("unit\tslack_ps\tlevels\tendpoints\tstart\tend\n")
        for (unit, start, end), (slack, levels, count) in rows:
            shown = "-" if levels is None else levels
            handle.write(f"{unit}\t{slack:.0f}\t{shown}\t{count}\t{start}\t{end}\n")
    print(f"  {len(failing)} failing endpoints in {len(rows)} register pairs, "
          f"listed in {outdir / (top + '.failing.txt')}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
