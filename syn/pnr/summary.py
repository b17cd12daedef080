#!/usr/bin/env python3
"""Print the table of make pnr and fail on any block that misses a target."""

import argparse
import glob
import os
import sys

CORNERS = ("WC", "BC")


def read_pairs(path):
    pairs = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) != 2:
                raise ValueError(f"{path}: cannot read '{line.rstrip()}'")
            pairs[words[0]] = words[1]
    return pairs


def minutes(path):
    return float(read_pairs(path)["minutes"])


def drc_count(block):
    reports = glob.glob(os.path.join(block, "reports", "*", "*", "*", "5_route_drc.rpt"))
    if len(reports) != 1:
        raise ValueError(f"{block}: expected one router DRC report, found {len(reports)}")
    count = 0
    with open(reports[0]) as handle:
        for line in handle:
            if line.startswith("violation type"):
                count += 1
    return count


def netlist_test(path):
    """The result line of the netlist test, and what is wrong with it."""
    try:
        with open(path) as handle:
            text = handle.read().splitlines()
    except OSError as error:
        return "netlist test: no log", f"netlist test: {error}"
    result = [line for line in text if line.startswith("netlist:")]
    passed = "TEST PASSED" in text
    line = f"netlist test: {result[-1][len('netlist:'):].strip() if result else 'no result'}, " + \
        ("passed" if passed else "failed")
    return line, None if passed and result else "netlist test did not pass"


def block_row(block):
    """One row of figures and the list of targets it misses."""
    unit = os.path.basename(block)
    config = os.path.basename(os.path.dirname(block))
    figures = read_pairs(os.path.join(block, "figures.txt"))
    row = {"block": f"{config} {unit}"}
    problems = []

    row["cells"] = int(figures["cells"])
    row["macros"] = int(figures["macros"])
    row["util"] = float(figures["utilization"])
    nets = int(figures["nets"])
    routed = int(figures["routed"])
    row["routed"] = f"{routed}/{nets}"
    if routed != nets:
        problems.append(f"{nets - routed} nets not routed")

    row["drc"] = drc_count(block)
    if row["drc"] != 0:
        problems.append(f"{row['drc']} router DRC violations")

    for corner in CORNERS:
        for kind in ("setup", "hold"):
            wns = float(figures[f"{kind}_wns_{corner}"])
            tns = float(figures[f"{kind}_tns_{corner}"])
            row[f"{kind}_{corner}"] = (wns, tns)
            if wns < 0:
                problems.append(f"{kind} slack {wns:.0f} ps at {corner}")

    with open(os.path.join(block, "equiv", "exit")) as handle:
        code = handle.read().strip()
    row["equiv"] = "equal" if code == "0" else f"exit {code}"
    if code != "0":
        problems.append(f"equivalence check ended with {code}")

    row["minutes"] = sum(minutes(os.path.join(block, f"{step}.usage"))
                         for step in ("synth", "flow", "report"))
    return row, problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--test", required=True, help="log of the netlist test")
    parser.add_argument("blocks", nargs="+")
    args = parser.parse_args()

    header = ["Block", "Cells", "Macros", "Util", "Routed nets", "DRC",
              "Setup WC (ps)", "Hold WC (ps)", "Setup BC (ps)", "Hold BC (ps)",
              "Equivalence", "Minutes"]
    rows = []
    failures = []
    for block in args.blocks:
        try:
            row, problems = block_row(block)
        except (OSError, KeyError, ValueError) as error:
            failures.append(f"{block}: no figures ({error})")
            continue
        failures.extend(f"{row['block']}: {problem}" for problem in problems)

        def slack(pair):
            return f"{pair[0]:.0f} / {pair[1]:.0f}"

        rows.append([row["block"], str(row["cells"]), str(row["macros"]), f"{row['util']:.2f}",
                     row["routed"], str(row["drc"]),
                     slack(row["setup_WC"]), slack(row["hold_WC"]),
                     slack(row["setup_BC"]), slack(row["hold_BC"]),
                     row["equiv"], f"{row['minutes']:.1f}"])

    widths = [max(len(line[i]) for line in [header] + rows) for i in range(len(header))]
    lines = ["  ".join(text.ljust(width) for text, width in zip(line, widths))
             for line in [header] + rows]
    lines.append("slack as worst / total negative")
    test_line, test_problem = netlist_test(args.test)
    lines.append(test_line)
    if test_problem:
        failures.append(test_problem)
    lines.extend(f"FAIL {failure}" for failure in failures)
    text = "\n".join(lines) + "\n"
    sys.stdout.write(text)
    with open(args.out, "w") as handle:
        handle.write(text)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
