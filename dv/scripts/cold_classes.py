#!/usr/bin/env python3

import argparse
import os
import re
import sys

DEFINITION = re.compile(r"^[A-Za-z][^;]*?\b(\w+)\([^;]*\)\s*(const\s*)?\{\s*$")
INITIAL = "___eval_initial__"


def is_cold(path):
    names = []
    with open(path, errors="replace") as handle:
        for line in handle:
            match = DEFINITION.match(line)
            if match:
                names.append(match.group(1))
    return bool(names) and all(INITIAL in name for name in names)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("classes", help="the <prefix>_classes.mk that verilator wrote")
    args = parser.parse_args()
    directory = os.path.dirname(os.path.abspath(args.classes))
    with open(args.classes) as handle:
        lines = handle.read().split("\n")

    # the fast and slow lists are blocks of indented names after their += line
    section = None
    fast, slow, kept = [], [], []
    for line in lines:
        stripped = line.strip()
        if stripped.endswith("+= \\"):
            section = stripped.split()[0]
        elif not stripped.endswith("\\"):
            section = None
        name = stripped.rstrip("\\").strip()
        if section == "VM_CLASSES_FAST" and not stripped.endswith("+= \\"):
            source = os.path.join(directory, name + ".cpp")
            if os.path.isfile(source) and is_cold(source):
                slow.append(name)
                continue
            fast.append(name)
        kept.append(line)
    if not fast and not slow:
        sys.exit(f"{args.classes}: no fast classes found")

    if slow:
        kept += ["# initial processes, moved from the fast classes", "VM_CLASSES_SLOW += \\"]
        kept += [f"  {name} \\" for name in slow] + [""]
    with open(args.classes, "w") as handle:
        handle.write("\n".join(kept))
    print(f"{os.path.basename(args.classes)}: {len(slow)} of {len(slow) + len(fast)} fast classes hold only "
          f"initial processes and are compiled as slow code")
    return 0


if __name__ == "__main__":
    sys.exit(main())
