#!/usr/bin/env python3
import argparse
import concurrent.futures
import csv
import fnmatch
import glob
import hashlib
import io
import os
import random
import re
import shutil
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
TABLE = os.path.join(ROOT, "dv", "mutants.rst")
WORK = os.path.join(ROOT, "build", "mutants")
COLUMNS = ["id", "unit", "kind", "location", "operator", "old", "new", "test", "result"]
HEADER = ["ID", "Unit", "Kind", "Location", "Operator", "Old text", "New text", "Test", "Result"]
WAIVED = "waived:"
MAX_WAIVED = 2
COPY_FLAGS = "-fno-dfg"
CONTROL = re.compile(r"(valid|ready|_en|_we|req|gnt|state|busy|kill|flush|hold|stall|pop|push|"
                     r"full|empty|ack|sel|go|done|wait|trap|irq|halt|start|pend|last|first|hit|"
                     r"issue|commit|grant)\w*\b")
SKIP = ("input", "output", "inout", "wire", "reg", "localparam", "parameter", "module", "endmodule",
        "integer", "genvar", "`", "//", "/*", "*", "end", "begin", "else begin", "default:", "for ",
        "for(", "initial", "function", "endfunction", "task", "generate", "endgenerate", "case", "endcase",
        ")")
# test of a module without a unit testbench, then of its unit
MODULE_TESTS = {
    "dkd_alu": "alu_ops", "dkd_mac": "mac_ops", "dkd_div": "muldiv", "dkd_bru": "branch",
    "dkd_csr": "csr", "dkd_sched": "primary", "dkd_intc": "irq", "dkd_trap": "traps",
    "dkd_trap_ctx": "traps", "dkd_trap_commit": "traps", "dkd_pipe_ex1": "bypass",
    "dkd_pipe_ex2": "bypass",
    "dkd_debug": "primary", "dkd_pipe": "bypass", "dkd_bypass": "bypass", "dkd_opcap": "bypass",
    "dkd_merge": "bypass", "dkd_scoreboard": "bypass", "dkd_regbank": "bypass",
    "dkd_accbank": "mac_ops", "dkd_lsu": "memory", "dkd_dtcm": "memory", "dkd_stbuf": "memory",
    "dkd_axi_master": "device", "dkd_axi_slave": "memory", "dkd_apb_regs": "device",
    "dkd_counters": "device", "dkd_decode": "traps", "dkd_pktdec": "traps",
}
UNIT_TESTS = {"fetch": "branch", "issue": "bypass", "pipe": "bypass", "exec": "alu_ops",
              "lsu": "memory", "bus": "device", "common": "rand_1"}


# fault operators, each applied to the first match in a line
def invert_condition(line):
    match = re.search(r"\b(if|while)\s*\(", line)
    depth = 0
    for index in range(match.end() - 1, len(line)) if match else ():
        depth += {"(": 1, ")": -1}.get(line[index], 0)
        if depth == 0:
            start = match.end()
            return line[:start] + "!(" + line[start:index] + ")" + line[index:]
    return None


def substitute(pattern, replace):
    def operator(line):
        match = re.search(pattern, line)
        return line[:match.start()] + replace(match) + line[match.end():] if match else None
    return operator


def off_by_one(match):
    if match.group(4) is not None:
        return str(int(match.group(4)) + 1)
    width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
    value = int(digits, {"d": 10, "h": 16, "b": 2}[base])
    value = value + 1 if value + 1 < (1 << width) else value - 1
    return f"{width}'{base}" + {"d": str(value), "h": format(value, "x"), "b": format(value, "b")}[base]


def constant_off_by_one(line):
    code = re.sub(r"\[[^\]]*\]", lambda m: " " * len(m.group(0)), line)
    match = re.search(r"(\d+)'([dhb])([0-9a-fA-F_]+)|(?<![\w'.])(\d+)(?![\w'])", code)
    return line[:match.start()] + off_by_one(match) + line[match.end():] if match else None


def stuck_enable(line):
    match = re.match(r"^(\s*(assign\s+)?)([\w\.]+)(\s*<?=\s*)([^;]+);\s*$", line)
    if not match or not CONTROL.search(match.group(3)):
        return None
    value = "1'b0" if match.group(5).strip() != "1'b0" else "1'b1"
    return f"{match.group(1)}{match.group(3)}{match.group(4)}{value};"


def drop_term(line):
    match = re.search(r"\s*(&&|\|\||&|\||\+|\^)\s*(!|~)?[\w\.]+(\[[^\]]*\])?(?=\s*[\);])", line)
    if not match or "<=" in match.group(0):
        return None
    return line[:match.start()] + line[match.end():]


OPERATORS = [
    ("invert condition", invert_condition),
    ("swap == and !=", substitute(r"(?<![=!<>])(==|!=)(?!=)",
                                  lambda m: "!=" if m.group(1) == "==" else "==")),
    ("constant off by one", constant_off_by_one),
    ("& to |", substitute(r"&&|(?<=[\w\)\]]\s)&(?=\s)|(?<=[\w\)\]])&(?=[\w\(~!])",
                          lambda m: "||" if m.group(0) == "&&" else "|")),
    ("| to &", substitute(r"\|\||(?<=[\w\)\]]\s)\|(?=\s)", lambda m: "&&" if m.group(0) == "||" else "&")),
    ("drop a term", drop_term),
    ("stuck-at on an enable", stuck_enable),
    ("+ to -", substitute(r"(?<=\s)\+(?=\s)", lambda m: "-")),
    ("remove a negation", substitute(r"(?<![=!<>])!(?!=)", lambda m: "")),
]


# candidate lines: assignments and conditions outside port lists, comments and
# reset or constant assignments
def candidates():
    rows = []
    with open(os.path.join(ROOT, "rtl", "dkd_top.f")) as handle:
        lists = sorted((line.split()[1] for line in handle if line.startswith("-f ")),
                       key=lambda name: "common" not in name)
    seen = set()
    for unit_list in lists:
        unit = os.path.splitext(os.path.basename(unit_list))[0]
        with open(os.path.join(ROOT, unit_list)) as handle:
            paths = [line.split("//")[0].strip() for line in handle]
        for path in [p for p in paths if p.endswith(".v") and p not in seen]:
            seen.add(path)
            in_ports = in_comment = False
            with open(os.path.join(ROOT, path)) as handle:
                lines = handle.read().split("\n")
            for number, raw in enumerate(lines, 1):
                text = raw.strip()
                if in_comment or text.startswith("/*"):
                    in_comment = "*/" not in text
                    continue
                in_ports = (in_ports or text.startswith("module")) and not text.startswith(");")
                code = raw.split("//")[0].rstrip()
                if in_ports or text.startswith(");") or not code.strip() or "$" in code \
                        or code.strip().startswith(SKIP) or "rst_n" in code \
                        or not re.search(r"<=|=|\bif\b|\?", code) \
                        or re.match(r"^\s*(assign\s+)?[\w\.\[\]:+*\-]+\s*<?=\s*"
                                    r"[\s{}()\w\-+*]*\d+'[bdh][0-9a-fA-F_xz]+[\s{}]*;", code):
                    continue
                if any(function(code) not in (None, code) for _, function in OPERATORS):
                    control = re.search(r"\bif\b|\?|==|!=|&&|\|\||!", code) or \
                        CONTROL.search(re.match(r"^\s*(assign\s+)?([\w\.]*)", code).group(2))
                    rows.append((unit, path, number, code, "control" if control else "data"))
    return rows


def pick_test(unit, path):
    for files in sorted(glob.glob(os.path.join(ROOT, "dv", "unit", "*", "files.f"))):
        with open(files) as handle:
            if any(line.strip() == path for line in handle):
                return "unit/" + os.path.basename(os.path.dirname(files))
    module = os.path.splitext(os.path.basename(path))[0]
    return MODULE_TESTS.get(module, UNIT_TESTS.get(unit, "rand_1"))


# the table is an rst csv-table, old and new text as literals
def read_table():
    with open(TABLE) as handle:
        head, _, rest = handle.read().partition(".. csv-table::")
    body = [line[3:] for line in rest.split("\n") if line.startswith("   ") and not line.strip().startswith(":")]
    rows = [dict(zip(COLUMNS, fields)) for fields in csv.reader(io.StringIO("\n".join(body))) if fields]
    for row in rows:
        if len(row) != len(COLUMNS) or not all(row[c].startswith("``") for c in ("old", "new")):
            sys.exit(f"{TABLE}: row {row.get('id')} is malformed")
        row["old"], row["new"] = row["old"][2:-2], row["new"][2:-2]
    return head, rows


def write_table(head, rows):
    out = io.StringIO()
    writer = csv.writer(out, lineterminator="\n")
    for row in rows:
        writer.writerow([f"``{row[c]}``" if c in ("old", "new") else row[c] for c in COLUMNS])
    with open(TABLE, "w") as handle:
        handle.write(head + ".. csv-table::\n   :header: " + ", ".join(f'"{c}"' for c in HEADER) +
                     "\n   :widths: auto\n\n" + "".join("   " + line + "\n" for line in out.getvalue().splitlines()))


# lines added or changed since a commit, by file
def added_lines(revision):
    diff = subprocess.run(["git", "-C", ROOT, "diff", "-U0", revision, "--", "rtl"], stdout=subprocess.PIPE,
                          text=True, check=True).stdout
    added = {}
    path = None
    for line in diff.split("\n"):
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and path:
            start, _, count = re.search(r"\+(\d+)(,(\d+))?", line).groups()
            count = 1 if count is None else int(count)
            added.setdefault(path, set()).update(range(int(start), int(start) + count))
    return added


def draw(args):
    head, rows = read_table()
    taken = {row["location"] for row in rows}
    number = 1 + len({row["id"].split(".")[0] for row in rows})
    lines = [c for c in candidates() if f"{c[1]}:{c[2]}" not in taken]
    if args.since:
        added = added_lines(args.since)
        lines = [c for c in lines if c[2] in added.get(c[1], set())]
    os.makedirs(WORK, exist_ok=True)
    source = os.path.join(WORK, f"random_source_{number}.bin")
    with open(source, "wb") as handle:
        for block in range(1 << 15):
            handle.write(hashlib.sha256(f"dkd-mutants-{number}-{block}".encode()).digest())

    # with --each, every pattern gets its own count of lines
    groups = [[pattern] for pattern in args.paths] if args.each else [args.paths]
    picked = []
    for patterns in groups:
        count = args.each or args.count
        pool = [c for c in lines if not patterns or any(fnmatch.fnmatch(c[1], p) for p in patterns)]
        quota = {"control": (count + 1) // 2, "data": count // 2}

        # a group short of one kind takes the other kind instead
        for kind, other in (("control", "data"), ("data", "control")):
            spare = max(0, quota[kind] - sum(c[4] == kind for c in pool))
            quota[kind] -= spare
            quota[other] += spare

        group = []
        for kind, wanted in quota.items():
            keyed = {f"{c[1]}:{c[2]}": c for c in pool if c[4] == kind}
            chosen = subprocess.run(["shuf", "-n", str(wanted), f"--random-source={source}"],
                                    input="".join(k + "\n" for k in sorted(keyed)), stdout=subprocess.PIPE,
                                    text=True, check=True).stdout.split()
            group += [keyed[key] for key in chosen]
        if len(group) < count:
            sys.exit(f"only {len(group)} candidate lines for {count} mutants")
        picked += group

    chooser = random.Random(number)
    for index, (unit, path, line, code, kind) in enumerate(picked, 1):
        faults = [(name, f(code)) for name, f in OPERATORS if f(code) not in (None, code)]
        name, new = chooser.choice(faults)
        rows.append({"id": f"{number}.{index:02d}", "unit": unit, "kind": kind, "location": f"{path}:{line}",
                     "operator": name, "old": code.strip(), "new": new.strip(),
                     "test": pick_test(unit, path), "result": "not run"})
    write_table(head, rows)
    print(f"drew {len(picked)} mutants into {os.path.relpath(TABLE, ROOT)}")


# each row runs on its own copy of the repository under build/mutants. The
# copies share the compiler cache of the tree, so a row compiles only the
# files that its mutant changes, as long as the class header is that of the
# unmutated testbench. Verilator's DFG pass renames its temporaries after a
# change to the logic, and so the copies are built without it. Make variables
# of a calling make are dropped, so that NPROC sets the compile jobs
def copy_tree(name):
    def ignore(directory, names):
        # proof outputs beside the .sby files are left behind
        skipped = {".git", "build", "__pycache__"}
        if os.path.dirname(os.path.relpath(directory, ROOT)) == "formal":
            skipped |= {name for name in names if os.path.isdir(os.path.join(directory, name)) or name.endswith(".log")}
        return skipped & set(names)

    tree = os.path.join(WORK, name)
    shutil.rmtree(tree, ignore_errors=True)
    shutil.copytree(ROOT, tree, ignore=ignore)
    return tree


def make_copy(tree, build_jobs, targets):
    environment = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    environment["CCACHE_DIR"] = os.path.join(ROOT, "build", "ccache")
    return subprocess.run(["make", "-C", tree, "--no-print-directory", f"NPROC={build_jobs}",
                           f"TOP_NPROC={build_jobs}", f"VERILATOR_FLAGS={COPY_FLAGS}"] + targets,
                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, env=environment)


def run_row(row, tests, timeout, baselines, build_jobs, baseline_build):
    started = time.monotonic()
    tree = copy_tree(row["id"])
    path, _, number = row["location"].rpartition(":")
    target = os.path.join(tree, path)
    lines = open(target).read().split("\n") if os.path.isfile(target) else []
    index = int(number) - 1
    if index >= len(lines) or lines[index].split("//")[0].strip() != row["old"]:
        return row, "line gone", "the old text is no longer at this line", time.monotonic() - started
    lines[index] = lines[index][:len(lines[index]) - len(lines[index].lstrip())] + row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    if baselines.get(row["test"]) != "passed":
        return row, "not run", f"test {row['test']} fails without the mutant", time.monotonic() - started
    unit = row["test"][5:] if row["test"].startswith("unit/") else None
    made = make_copy(tree, build_jobs, [f"build/unit/{unit}/Vtb" if unit else "build/top/Vtb"])
    if made.returncode != 0:
        return row, "build error", (made.stdout.strip().splitlines() or [""])[-1], time.monotonic() - started
    if unit:
        passed, reason = run_tests.run_unit(os.path.join(tree, "build"), unit, timeout)
    else:
        passed, reason = run_tests.run_top(baseline_build, tests[row["test"]], timeout,
                                           binary=os.path.join(tree, "build", "top", "Vtb"),
                                           run_root=os.path.join(tree, "run"))
    if not passed and reason.startswith("wall-clock"):
        return row, "time-out", reason, time.monotonic() - started
    return row, "survived" if passed else "killed", reason, time.monotonic() - started


def run(args):
    head, rows = read_table()
    if args.enabled:
        with open(args.enabled) as handle:
            enabled = {line.strip() for line in handle if line.strip() and not line.startswith("#")}
        rows = [row for row in rows if row["unit"] in enabled]
    if args.id:
        rows = [row for row in rows if row["id"] in args.id]
    if not rows:
        sys.exit("no mutant selected")
    tests = {test.name: test for test in run_tests.parse_list(os.path.join(ROOT, "dv", "tests", "list.txt"))}
    cores = len(os.sched_getaffinity(0))
    jobs = args.jobs or cores
    build_jobs = args.nproc or max(1, cores // jobs)

    # every test must first pass on the unmutated rtl, built by the product makefile. The
    # coverage builds serve as well, so that ci needs no second build of the testbenches
    baseline_build = os.path.abspath(os.path.join(ROOT, args.baseline_build))
    needed = sorted({row["test"] for row in rows})
    if any(test not in tests and not test.startswith("unit/") for test in needed):
        sys.exit("a row names a test that is not in the list")
    sources = [os.path.getmtime(path) for top in ("rtl", "dv") for path in
               glob.glob(os.path.join(ROOT, top, "**", "*.*"), recursive=True) if path.endswith((".v", ".sv", ".vh", ".f"))]
    relative = os.path.relpath(baseline_build, ROOT)
    binaries = sorted({f"{relative}/unit/{t[5:]}/Vtb" if t.startswith("unit/") else f"{relative}/top/Vtb"
                       for t in needed})
    stale = [b for b in binaries if not os.path.isfile(os.path.join(ROOT, b))
             or os.path.getmtime(os.path.join(ROOT, b)) < max(sources)]
    if stale:
        subprocess.run(["make", "-C", ROOT, "--no-print-directory", "-k", f"NPROC={cores}",
                        f"TOP_NPROC={cores}"] + stale)

    def baseline(test):
        if test.startswith("unit/"):
            return run_tests.run_unit(baseline_build, test[5:], args.timeout)
        return run_tests.run_top(baseline_build, tests[test], args.timeout,
                                 run_root=os.path.join(WORK, "baseline"))

    baselines = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=cores) as pool:
        for test, (passed, reason) in zip(needed, pool.map(baseline, needed)):
            baselines[test] = "passed" if passed else "failed"
            print(f"baseline {test}: {baselines[test]} ({reason})", flush=True)
    if args.baseline_only:
        return 0 if all(state == "passed" for state in baselines.values()) else 1

    # the unmutated top-level testbench, built on every core, fills the compiler
    # cache before the rows start. The top-level rows go first, as they take longest
    pending = sorted((row for row in rows if not row["result"].startswith(WAIVED)),
                     key=lambda row: row["test"].startswith("unit/"))
    if any(not row["test"].startswith("unit/") for row in pending):
        started = time.monotonic()
        made = make_copy(copy_tree("reference"), cores, ["build/top/Vtb"])
        state = "built" if made.returncode == 0 else "failed, the rows compile without it"
        print(f"reference top-level testbench {state} ({time.monotonic() - started:.0f} s)", flush=True)
    results = {}

    def report(row, result, reason, seconds):
        results[row["id"]] = result
        print(f"{row['id']} {row['location']} {row['operator']}: {result} ({reason}, {seconds:.0f} s)", flush=True)

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_row, row, tests, args.timeout, baselines, build_jobs, baseline_build)
                   for row in pending]
        for future in concurrent.futures.as_completed(futures):
            report(*future.result())
    waived = sum(1 for row in rows if row["result"].startswith(WAIVED))
    if args.update:
        head, every = read_table()
        for row in every:
            row["result"] = results.get(row["id"], row["result"])
        write_table(head, every)

    # a survivor already recorded in the table is a listed known issue
    recorded = {row["id"]: row["result"] for row in rows}
    bad = sorted(key for key, value in results.items()
                 if value != "killed" and not recorded[key].startswith("survived"))
    known = sorted(key for key, value in results.items() if value != "killed" and key not in bad)
    print(f"{sum(v == 'killed' for v in results.values())} killed, {len(bad)} not killed, "
          f"{len(known)} known survivors ({' '.join(known)}), {waived} waived")
    return 1 if bad or waived > MAX_WAIVED else 0


def main():
    global TABLE
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=TABLE)
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw")
    drawing.add_argument("--count", type=int, default=30)
    drawing.add_argument("--paths", nargs="+", help="draw only from files matching these patterns")
    drawing.add_argument("--each", type=int, help="draw this many lines from every pattern of --paths")
    drawing.add_argument("--since", help="draw only lines added or changed since this commit")
    running = commands.add_parser("run")
    group = running.add_mutually_exclusive_group(required=True)
    group.add_argument("--all", action="store_true")
    group.add_argument("--enabled")
    group.add_argument("--id", nargs="+")
    running.add_argument("--timeout", type=int, default=900)
    running.add_argument("--jobs", type=int, help="rows run side by side, one per core if not given")
    running.add_argument("--nproc", type=int, help="compile jobs of each row, cores divided by --jobs if not given")
    running.add_argument("--baseline-only", action="store_true")
    running.add_argument("--baseline-build", default="build",
                         help="build directory of the unmutated testbenches, build or build/cov")
    running.add_argument("--update", action="store_true")
    args = parser.parse_args()
    if args.command == "draw" and args.each and not args.paths:
        parser.error("--each needs --paths")
    TABLE = os.path.abspath(args.table)
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
