#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# scale_lib.py
# Liberty copy with scaled timing tables
# ----------------------------------------------------------------------------

import argparse
import os
import re
import sys

# Delay, transition and setup and hold tables. Power tables and capacitances
# are kept.
TABLE = re.compile(
    r"(\b(?:cell_rise|cell_fall|rise_transition|fall_transition|rise_constraint|fall_constraint)"
    r"\s*\(\w*\)\s*\{[^}]*?\bvalues\s*\()([^)]*)\)")
NUMBER = re.compile(r"-?\d+(?:\.\d*)?(?:[eE][-+]?\d+)?")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("liberty")
    parser.add_argument("factor", type=float)
    parser.add_argument("output")
    args = parser.parse_args()

    with open(args.liberty) as source:
        text = source.read()

    def scale_values(match):
        values = re.sub(r'"[^"]*"',
                        lambda row: NUMBER.sub(
                            lambda number: f"{float(number.group(0)) * args.factor:.6g}",
                            row.group(0)),
                        match.group(2))
        return f"{match.group(1)}{values})"

    text, count = TABLE.subn(scale_values, text)
    if count == 0:
        sys.exit(f"scale_lib: no timing table in {args.liberty}")

    # The copy of each corner is a library of its own name
    name = os.path.splitext(os.path.basename(args.output))[0]
    text, renamed = re.subn(r"^library\s*\(\s*[^)\s]+\s*\)", f"library({name})", text, count=1,
                            flags=re.M)
    if renamed == 0:
        sys.exit(f"scale_lib: no library group in {args.liberty}")

    # Written under a temporary name, so that a failed run leaves no output
    with open(args.output + ".tmp", "w") as output:
        output.write(text)
    os.replace(args.output + ".tmp", args.output)
    print(f"scale_lib: {count} tables of {args.liberty} scaled by {args.factor}")


if __name__ == "__main__":
    main()
