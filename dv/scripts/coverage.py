#!/usr/bin/env python3
"""Summarize Verilator coverage of the RTL and check it against the targets."""

import argparse
import collections
import os
import re
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

KINDS = ("line", "branch", "user")
FIELD = re.compile("\x01([^\x02]+)\x02([^\x01]*)")


def read_points(paths):
    """Return {(kind, file, line, column, comment): (hits, name)} merged over instances."""
    points = {}
    for path in paths:
        with open(path, errors="replace") as data:
            for number, text in enumerate(data, 1):
                if text.startswith("#") or not text.strip():
                    continue
                body, _, count = text.rstrip("\n").rpartition("' ")
                fields = dict(FIELD.findall(body))
                if not body.startswith("C '") or not count.isdigit() \
                        or "f" not in fields or "t" not in fields:
                    sys.exit(f"{path}:{number}: unparsed coverage line: {text[:80]!r}")
                if fields["t"] not in KINDS:
                    sys.exit(f"{path}:{number}: unknown coverage point type {fields['t']!r}")
                key = (fields["t"], fields["f"], int(fields.get("l", 0)),
                       int(fields.get("n", 0)), fields.get("o", ""))
                hits, name = points.get(key, (0, ""))
                points[key] = (hits + int(count), fields.get("o", ""))
    return points


def read_waivers(path):
    waivers = {}
    with open(path) as table:
        for number, text in enumerate(table, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            place, _, reason = text.partition(" ")
            if not reason.strip() or ":" not in place:
                sys.exit(f"{path}:{number}: a waiver is 'file:line reason'")
            file, _, line = place.rpartition(":")
            waivers[(file, int(line))] = reason.strip()
    return waivers


def source_files(path, root):
    """Verilog files of a file list, nested -f lists included, in order."""
    files = []
    with open(os.path.join(root, path)) as listing:
        for text in listing:
            text = text.split("//")[0].strip()
            if text.startswith("-f "):
                files += [f for f in source_files(text[3:].strip(), root) if f not in files]
            elif text.endswith(".v") and text not in files:
                files.append(text)
    return files


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--cover-points", required=True,
                        help="file listing the cover points of the test plan, one name a line")
    parser.add_argument("--sources", required=True, help="file list of the shipped rtl")
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()

    points = read_points(args.data)
    waivers = read_waivers(args.waivers)
    root = os.path.dirname(os.path.dirname(os.path.abspath(args.sources)))
    sources = source_files(os.path.relpath(os.path.abspath(args.sources), root), root)
    used = set()
    per_file = collections.defaultdict(collections.Counter)

    totals = collections.Counter()
    covered = collections.Counter()
    missed = []
    for (kind, file, line, column, comment), (hits, _) in sorted(points.items()):
        if kind not in ("line", "branch") or not file.startswith("rtl/"):
            continue
        per_file[file][kind] += 1
        per_file[file][kind + " hit"] += hits > 0
        if (file, line) in waivers:
            used.add((file, line))
            continue
        totals[kind] += 1
        if hits:
            covered[kind] += 1
        else:
            missed.append(f"{file}:{line} {kind} {comment}")

    # a point marked top in the plan must be hit by a top-level test, whose data lies under run/
    top_points = read_points([path for path in args.data if path.startswith("run/")])
    user_hits = collections.Counter()
    top_hits = collections.Counter()
    for (kind, file, line, column, comment), (hits, _) in points.items():
        if kind == "user":
            user_hits[comment.split(".")[-1]] += hits
    for (kind, file, line, column, comment), (hits, _) in top_points.items():
        if kind == "user":
            top_hits[comment.split(".")[-1]] += hits
    with open(args.cover_points) as names:
        plan = [n.split("#")[0].split() for n in names if n.split("#")[0].strip()]

    if not totals["line"] or not totals["branch"]:
        sys.exit("coverage: no RTL line or branch points in the data")

    with open("coverage_missed.txt", "w") as out:
        out.write("\n".join(missed) + "\n")
    failed = False

    # every shipped file must carry points, or its module was never built
    width = max(len(f) for f in sources)
    print(f"coverage: {'file':{width}}  line points (hit)  branch points (hit)")
    for file in sources:
        count = per_file.get(file, collections.Counter())
        print(f"coverage: {file:{width}}  {count['line']:5} ({count['line hit']:5})  "
              f"{count['branch']:5} ({count['branch hit']:5})")
        if count["line"] + count["branch"] == 0:
            if (file, 0) in waivers:
                used.add((file, 0))
                print(f"coverage: {file} has no points, waived: {waivers[(file, 0)]}")
            else:
                print(f"coverage: error, {file} has no line or branch point in the data")
                failed = True
    for file in sorted(set(per_file) - set(sources)):
        print(f"coverage: note, {file} is counted but not in {args.sources}")

    for kind, target in (("line", LINE_TARGET), ("branch", BRANCH_TARGET)):
        percent = 100.0 * covered[kind] / totals[kind]
        verdict = "met" if percent >= target else "below target"
        failed |= percent < target
        print(f"coverage: {kind} {covered[kind]} of {totals[kind]} points, "
              f"{percent:.1f}% (target {target:.0f}%), {verdict}")
    for name, *marks in plan:
        hits = user_hits.get(name, 0)
        failed |= hits == 0
        if name not in user_hits:
            print(f"coverage: cover point {name} is not in the data")
        else:
            print(f"coverage: cover point {name} {'hit ' + str(hits) + ' times' if hits else 'never hit'}, "
                  f"{top_hits.get(name, 0)} of them in top-level tests")
        if "top" in marks and top_hits.get(name, 0) == 0:
            print(f"coverage: cover point {name} must be hit by a top-level test")
            failed = True
    for place in sorted(set(waivers) - used):
        print(f"coverage: waiver {place[0]}:{place[1]} matches no point")
    print(f"coverage: {len(waivers)} waivers, unhit points listed in coverage_missed.txt")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
