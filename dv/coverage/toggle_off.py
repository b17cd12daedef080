#!/usr/bin/env python3
"""Control file that turns coverage off on the signal declarations of the given files."""

import argparse
import re
import sys

DECLARATION = re.compile(r"\s*(input|output|inout|reg|wire|logic|integer|genvar)\b")
WORD = re.compile(r"[A-Za-z_][A-Za-z0-9_$]*|;")
PROCEDURE = {"always", "always_ff", "always_comb", "always_latch", "initial", "final"}
SUBPROGRAM = {"function": "endfunction", "task": "endtask"}


def strip_comments(lines):
    # Block comments are blanked out so that line numbers stay put
    text = "\n".join(lines)
    text = re.sub(r"/\*.*?\*/", lambda m: re.sub(r"[^\n]", " ", m.group(0)), text, flags=re.S)
    return [re.sub(r"//.*", "", line) for line in text.split("\n")]


def module_declarations(path):
    # Lines that declare a signal at module level and hold nothing else.
    # Declarations inside a procedure or subprogram carry no toggle points but
    # belong to the lines of their block, so they are left alone.
    with open(path) as handle:
        lines = strip_comments(handle.read().split("\n"))
    found = []
    depth = 0
    procedure = None
    subprogram = None
    for number, line in enumerate(lines, 1):
        inside = subprogram is not None or procedure is not None
        if not inside and DECLARATION.match(line) and "=" not in line and "?" not in line:
            found.append(number)
        for word in WORD.findall(line):
            if subprogram is not None:
                if word == subprogram:
                    subprogram = None
                continue
            if word in SUBPROGRAM:
                subprogram = SUBPROGRAM[word]
            elif word in PROCEDURE and procedure is None:
                procedure = "start"
            elif word in ("begin", "fork"):
                depth += 1
                if procedure == "start":
                    procedure = depth
            elif word in ("end", "join", "join_any", "join_none"):
                if procedure == depth:
                    procedure = None
                depth -= 1
            elif word == ";" and procedure == "start":
                procedure = None
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()
    out = ["`verilator_config"]
    for path in args.files:
        try:
            numbers = module_declarations(path)
        except OSError as error:
            print(f"FAIL coverage: {error}", file=sys.stderr)
            return 1
        out += [f'coverage_off -file "{path}" -lines {number}' for number in numbers]
    print("\n".join(out))
    return 0


if __name__ == "__main__":
    sys.exit(main())
