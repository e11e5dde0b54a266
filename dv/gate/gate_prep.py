#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# gate_prep.py
# Unit netlist renaming for use inside the RTL top
# ----------------------------------------------------------------------------

import argparse
import re
import sys

MODULE = re.compile(r"^module\s+(\\\S+|[A-Za-z_$][\w$]*)\s*\(")
INSTANCE = re.compile(r"^(\s*)(\\\S+|[A-Za-z_$][\w$]*)(\s+)")


def fail(message):
    print(f"FAIL gate: {message}")
    sys.exit(1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--prefix", required=True)
    parser.add_argument("--param", action="append", default=[],
                        help="name=value declared on the top so the RTL override still binds")
    parser.add_argument("--output", required=True)
    args = parser.parse_args()

    try:
        text = open(args.netlist).read().splitlines()
    except OSError as error:
        fail(f"cannot read {args.netlist} ({error.strerror})")

    modules = [match.group(1) for match in map(MODULE.match, text) if match]
    if args.top not in modules:
        fail(f"{args.netlist} holds no module {args.top}")

    # Every module but the top gets the prefix, so that two netlists and the
    # RTL can share one model without a name clash
    renamed = {}
    for name in modules:
        if name == args.top:
            continue
        bare = name[1:] if name.startswith("\\") else name
        renamed[name] = "\\" + args.prefix + bare + " " if name.startswith("\\") else args.prefix + bare

    output = []
    in_top = False
    for line in text:
        match = MODULE.match(line)
        if match:
            name = match.group(1)
            in_top = name == args.top
            if name in renamed:
                line = line.replace(name, renamed[name].rstrip(), 1)
        else:
            match = INSTANCE.match(line)
            if match and match.group(2) in renamed:
                line = match.group(1) + renamed[match.group(2)].rstrip() + match.group(3) + line[match.end():]
        output.append(line)
        # The top's port list ends at the first ');' after its header
        if in_top and line.rstrip().endswith(");") and args.param:
            for item in args.param:
                name, _, value = item.partition("=")
                output.append(f"  parameter {name} = {value};")
            in_top = False

    with open(args.output, "w") as handle:
        handle.write("\n".join(output) + "\n")
    print(f"gate netlist {args.top}: {len(modules)} modules, {len(renamed)} renamed")


if __name__ == "__main__":
    main()
