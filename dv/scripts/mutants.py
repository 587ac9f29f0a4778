#!/usr/bin/env python3
import argparse
import concurrent.futures
import csv
import glob
import hashlib
import io
import os
import random
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
TABLE = os.path.join(ROOT, "dv", "mutants.rst")
WORK = os.path.join(ROOT, "build", "mutants")
TOP_LIST = os.path.join(ROOT, "rtl", "dkd_top.f")
COLUMNS = ["id", "unit", "kind", "location", "operator", "old", "new", "test", "result"]
LITERAL = ("old", "new")
WAIVED = "waived:"
MAX_WAIVED = 2

CONTROL_NAMES = re.compile(
    r"(valid|ready|_en|_we|req|gnt|state|busy|kill|flush|hold|stall|pop|push|full|empty|ack|"
    r"sel|go|done|wait|trap|irq|halt|start|pend|last|first|hit|issue|commit|grant)\w*\b")
SKIP_START = ("input", "output", "inout", "wire", "reg", "localparam", "parameter", "module",
              "endmodule", "integer", "genvar", "`", "//", "/*", "*", "end", "begin", "else begin",
              "default:", "for ", "for(", "initial", "function", "endfunction", "task", "generate",
              "endgenerate", "case", "endcase", ");", ")")

# unit testbench or top-level test that is expected to catch a fault in a module
MODULE_TESTS = {
    "dkd_alu": "alu_ops", "dkd_mac": "mac_ops", "dkd_div": "muldiv", "dkd_bru": "branch",
    "dkd_csr": "csr", "dkd_sched": "primary", "dkd_intc": "irq", "dkd_trap": "traps",
    "dkd_trap_ctx": "traps", "dkd_pipe_ex1": "bypass", "dkd_pipe_ex2": "bypass",
    "dkd_debug": "primary", "dkd_pipe": "bypass", "dkd_bypass": "bypass", "dkd_opcap": "bypass",
    "dkd_merge": "bypass", "dkd_scoreboard": "bypass", "dkd_regbank": "bypass",
    "dkd_accbank": "mac_ops", "dkd_lsu": "memory", "dkd_dtcm": "memory", "dkd_stbuf": "memory",
    "dkd_axi_master": "device", "dkd_axi_slave": "memory", "dkd_apb_regs": "device",
    "dkd_counters": "device", "dkd_decode": "traps", "dkd_pktdec": "traps",
}
UNIT_TESTS = {"fetch": "branch", "issue": "bypass", "pipe": "bypass", "exec": "alu_ops",
              "lsu": "memory", "bus": "device", "common": "rand_1"}


# fault operators, each returns the mutated line or None

def find_close(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def invert_condition(line):
    match = re.search(r"\b(if|while)\s*\(", line)
    if not match:
        return None
    start = match.end() - 1
    end = find_close(line, start)
    if end is None:
        return None
    return line[:start + 1] + "!(" + line[start + 1:end] + ")" + line[end:]


def swap_equality(line):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", line)
    if not match:
        return None
    other = "!=" if match.group(1) == "==" else "=="
    return line[:match.start()] + other + line[match.end():]


def constant_off_by_one(line):
    code = re.sub(r"\[[^\]]*\]", lambda m: " " * len(m.group(0)), line)
    for match in re.finditer(r"(\d+)'([dhb])([0-9a-fA-F_]+)|(?<![\w'.])(\d+)(?![\w'])", code):
        if match.group(4) is not None:
            value = int(match.group(4))
            new = str(value + 1)
            return line[:match.start()] + new + line[match.end():]
        width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
        radix = {"d": 10, "h": 16, "b": 2}[base]
        value = int(digits, radix)
        value = value + 1 if value + 1 < (1 << width) else value - 1
        text = {"d": str(value), "h": format(value, "x"), "b": format(value, "b")}[base]
        return line[:match.start()] + f"{width}'{base}{text}" + line[match.end():]
    return None


def and_to_or(line):
    match = re.search(r"&&|(?<=[\w\)\]]\s)&(?=\s)|(?<=[\w\)\]])&(?=[\w\(~!])", line)
    if not match:
        return None
    other = "||" if match.group(0) == "&&" else "|"
    return line[:match.start()] + other + line[match.end():]


def or_to_and(line):
    match = re.search(r"\|\||(?<=[\w\)\]]\s)\|(?=\s)", line)
    if not match:
        return None
    other = "&&" if match.group(0) == "||" else "&"
    return line[:match.start()] + other + line[match.end():]


def drop_term(line):
    match = re.search(r"\s*(&&|\|\||&|\||\+|\^)\s*(!|~)?[\w\.]+(\[[^\]]*\])?(?=\s*[\);])", line)
    if not match or "<=" in line[match.start():match.end()]:
        return None
    return line[:match.start()] + line[match.end():]


def stuck_enable(line):
    match = re.match(r"^(\s*(assign\s+)?)([\w\.]+)(\s*<?=\s*)([^;]+);\s*$", line)
    if not match or not CONTROL_NAMES.search(match.group(3)):
        return None
    value = "1'b0" if match.group(5).strip() != "1'b0" else "1'b1"
    return f"{match.group(1)}{match.group(3)}{match.group(4)}{value};"


def plus_to_minus(line):
    match = re.search(r"(?<=\s)\+(?=\s)", line)
    if not match:
        return None
    return line[:match.start()] + "-" + line[match.end():]


def remove_negation(line):
    match = re.search(r"(?<![=!<>])!(?!=)", line)
    if not match:
        return None
    return line[:match.start()] + line[match.end():]


OPERATORS = [
    ("invert condition", invert_condition),
    ("swap == and !=", swap_equality),
    ("constant off by one", constant_off_by_one),
    ("& to |", and_to_or),
    ("| to &", or_to_and),
    ("drop a term", drop_term),
    ("stuck-at on an enable", stuck_enable),
    ("+ to -", plus_to_minus),
    ("remove a negation", remove_negation),
]


# file lists and candidate lines

def list_files(path, seen):
    files = []
    base = os.path.dirname(ROOT + os.sep)
    with open(path) as handle:
        for raw in handle:
            line = raw.split("//")[0].strip()
            if not line or line.startswith("+"):
                continue
            if line.startswith("-f "):
                continue
            full = os.path.join(base, line)
            if full not in seen and line.endswith(".v"):
                seen.add(full)
                files.append(line)
    return files


def units():
    found = []
    seen = set()
    if not os.path.isfile(TOP_LIST):
        sys.exit(f"{TOP_LIST} is missing")
    with open(TOP_LIST) as handle:
        lists = [line.split()[1] for line in handle if line.startswith("-f ")]
    for unit_list in sorted(lists, key=lambda name: "common" not in name):
        unit = os.path.splitext(os.path.basename(unit_list))[0]
        if not os.path.isfile(os.path.join(ROOT, unit_list)):
            sys.exit(f"{unit_list} is missing")
        found.append((unit, list_files(os.path.join(ROOT, unit_list), seen)))
    return found


def code_lines(path):
    with open(os.path.join(ROOT, path)) as handle:
        lines = handle.read().split("\n")
    in_comment = False
    in_ports = False
    for number, raw in enumerate(lines, 1):
        text = raw.strip()
        if in_comment:
            in_comment = "*/" not in text
            continue
        if text.startswith("/*"):
            in_comment = "*/" not in text
            continue
        if text.startswith("module"):
            in_ports = True
        if in_ports:
            in_ports = not text.startswith(");")
            continue
        code = raw.split("//")[0].rstrip()
        if not code.strip() or code.strip().startswith(SKIP_START) or "$" in code:
            continue
        if not re.search(r"<=|=|\bif\b|\?", code) or "rst_n" in code:
            continue
        if constant_assignment(code):
            continue
        yield number, code


# reset values and other constant assignments are left out, most faults there
# only matter from a reset state that the tests randomize anyway
CONSTANT_RHS = re.compile(r"^[\s{}()\w\-+*]*\d+'[bdh][0-9a-fA-F_xz]+[\s{}]*$")


def constant_assignment(code):
    match = re.match(r"^\s*(assign\s+)?[\w\.\[\]:+*\-]+\s*<?=\s*([^;]+);", code)
    return bool(match and CONSTANT_RHS.match(match.group(2)))


def kind_of(code):
    if re.search(r"\bif\b|\?|==|!=|&&|\|\||!", code):
        return "control"
    match = re.match(r"^\s*(assign\s+)?([\w\.]+)", code)
    if match and CONTROL_NAMES.search(match.group(2)):
        return "control"
    return "data"


def candidates():
    rows = []
    for unit, files in units():
        for path in files:
            for number, code in code_lines(path):
                if any(function(code) not in (None, code) for _, function in OPERATORS):
                    rows.append((unit, path, number, code, kind_of(code)))
    return rows


def random_source(draw):
    path = os.path.join(WORK, f"random_source_{draw}.bin")
    os.makedirs(WORK, exist_ok=True)
    with open(path, "wb") as handle:
        for block in range(1 << 15):
            handle.write(hashlib.sha256(f"dkd-mutants-{draw}-{block}".encode()).digest())
    return path


def shuf(lines, count, source):
    if not lines:
        return []
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(lines) + "\n", stdout=subprocess.PIPE,
                            text=True, check=True)
    return result.stdout.splitlines()


def pick_test(unit, path):
    module = os.path.splitext(os.path.basename(path))[0]
    for files in sorted(glob.glob(os.path.join(ROOT, "dv", "unit", "*", "files.f"))):
        with open(files) as handle:
            if any(line.strip() == path for line in handle):
                return "unit/" + os.path.basename(os.path.dirname(files))
    return MODULE_TESTS.get(module, UNIT_TESTS.get(unit, "rand_1"))


# table

def read_table():
    if not os.path.isfile(TABLE):
        return [], []
    with open(TABLE) as handle:
        text = handle.read()
    head, _, rest = text.partition(".. csv-table::")
    if not rest:
        sys.exit(f"{TABLE}: no csv-table")
    body = [line[3:] for line in rest.split("\n") if line.startswith("   ") and not line.strip().startswith(":")]
    rows = [dict(zip(COLUMNS, fields)) for fields in csv.reader(io.StringIO("\n".join(body)))
            if fields]
    for row in rows:
        for column in LITERAL:
            text = row.get(column, "")
            if not (text.startswith("``") and text.endswith("``")):
                sys.exit(f"{TABLE}: row {row.get('id')} {column} is not a literal")
            row[column] = text[2:-2]
    for row in rows:
        if len(row) != len(COLUMNS):
            sys.exit(f"{TABLE}: row {row.get('id')} does not have {len(COLUMNS)} fields")
    return head, rows


PREAMBLE = """Mutants
=======

Each row below is a deliberate one-line bug, applied to a copy of the RTL
under ``build/mutants`` and never to the product, to check that the test named
in the row catches it. A mutant is killed when that test fails, including by
its cycle watchdog. A build error or a wall-clock time-out is not a kill. The lines were drawn once with ``shuf`` across the units, half
of them in control logic, and each fault was picked from a fixed list of
operators by ``dv/scripts/mutants.py``. Rows are only added by later draws,
and a row leaves the table only when it does not build or its line is gone.

A result of ``waived:`` followed by a reason marks a survivor that has been
shown to be equivalent to the original.

"""


def write_table(rows):
    out = io.StringIO()
    writer = csv.writer(out, lineterminator="\n")
    for row in rows:
        writer.writerow([f"``{row[column]}``" if column in LITERAL else row[column]
                         for column in COLUMNS])
    body = "\n".join("   " + line for line in out.getvalue().splitlines())
    with open(TABLE, "w") as handle:
        handle.write(PREAMBLE)
        handle.write(".. csv-table::\n")
        handle.write("   :header: " + ", ".join(f'"{c}"' for c in
                                              ["ID", "Unit", "Kind", "Location", "Operator",
                                               "Old text", "New text", "Test", "Result"]) + "\n")
        handle.write("   :widths: auto\n\n")
        handle.write(body + "\n")


def draw(args):
    _, rows = read_table()
    taken = {row["location"] for row in rows}
    draw_number = 1 + len({row["id"].split(".")[0] for row in rows})
    pool = [c for c in candidates() if f"{c[1]}:{c[2]}" not in taken]
    source = random_source(draw_number)
    chooser = random.Random(draw_number)
    picked = []
    for kind in ("control", "data"):
        keyed = {f"{c[1]}:{c[2]}": c for c in pool if c[4] == kind}
        count = (args.count + 1) // 2 if kind == "control" else args.count // 2
        picked += [keyed[key] for key in shuf(sorted(keyed), count, source)]
    if len(picked) < args.count:
        sys.exit(f"only {len(picked)} candidate lines for {args.count} mutants")
    for index, (unit, path, number, code, kind) in enumerate(picked, 1):
        operators = [(name, function(code)) for name, function in OPERATORS]
        operators = [(name, new) for name, new in operators if new not in (None, code)]
        name, new = chooser.choice(operators)
        rows.append({"id": f"{draw_number}.{index:02d}", "unit": unit, "kind": kind,
                     "location": f"{path}:{number}", "operator": name, "old": code.strip(),
                     "new": new.strip(), "test": pick_test(unit, path), "result": "not run"})
    write_table(rows)
    print(f"drew {len(picked)} mutants into {os.path.relpath(TABLE, ROOT)}")


# runs

def copy_tree(destination):
    if os.path.exists(destination):
        shutil.rmtree(destination)
    os.makedirs(destination)
    for name in sorted(os.listdir(ROOT)):
        if name in ("build", ".git"):
            continue
        source = os.path.join(ROOT, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(destination, name),
                            ignore=shutil.ignore_patterns("__pycache__", "build"))
        else:
            shutil.copy(source, destination)


BUILD_JOBS = 2


def build_and_run(tree, test, timeout, tests):
    build = os.path.join(tree, "build")
    if test.startswith("unit/"):
        name = test.split("/", 1)[1]
        target = f"build/unit/{name}/Vtb"
    else:
        if test not in tests:
            return "error", f"test {test} is not in the list"
        target = "build/top/Vtb"
    made = subprocess.run(["make", "-C", tree, "--no-print-directory", f"NPROC={BUILD_JOBS}", target],
                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if made.returncode != 0:
        return "build error", made.stdout.strip().splitlines()[-1] if made.stdout.strip() else ""
    if test.startswith("unit/"):
        passed, reason = run_tests.run_unit(build, test.split("/", 1)[1], timeout)
    else:
        passed, reason = run_tests.run_top(os.path.join(ROOT, "build"), tests[test], timeout,
                                           binary=os.path.join(build, "top", "Vtb"),
                                           run_root=os.path.join(tree, "run"))
    if passed:
        return "passed", reason
    if reason.startswith("wall-clock"):
        return "time-out", reason
    return "failed", reason


def apply(row, tree):
    path, _, number = row["location"].rpartition(":")
    target = os.path.join(tree, path)
    if not os.path.isfile(target):
        return False
    with open(target) as handle:
        lines = handle.read().split("\n")
    index = int(number) - 1
    if index >= len(lines) or lines[index].split("//")[0].strip() != row["old"]:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    return True


def fresh(binary):
    if not os.path.isfile(binary):
        return False
    built = os.path.getmtime(binary)
    for top in ("rtl", "dv"):
        for directory, _, names in os.walk(os.path.join(ROOT, top)):
            for name in names:
                if name.endswith((".v", ".sv", ".vh", ".svh", ".f")) and \
                        os.path.getmtime(os.path.join(directory, name)) > built:
                    return False
    return True


def product_binary(test):
    if test.startswith("unit/"):
        return os.path.join("build", "unit", test[5:], "Vtb")
    return os.path.join("build", "top", "Vtb")


# on the product build, rebuilt first where a source is newer
def baseline(test, tests, timeout):
    product = os.path.join(ROOT, "build")
    if not os.path.isfile(os.path.join(ROOT, product_binary(test))):
        return "build error", "the unmutated testbench did not build"
    if test.startswith("unit/"):
        passed, reason = run_tests.run_unit(product, test[5:], timeout)
    elif test not in tests:
        return "error", f"test {test} is not in the list"
    else:
        passed, reason = run_tests.run_top(product, tests[test], timeout,
                                           run_root=os.path.join(WORK, "baseline"))
    return ("passed" if passed else "failed"), reason


def run_row(row, tests, timeout, baselines):
    tree = os.path.join(WORK, row["id"])
    copy_tree(tree)
    if not apply(row, tree):
        return row, "line gone", "the old text is no longer at this line"
    if baselines.get(row["test"]) != "passed":
        return row, "not run", f"test {row['test']} fails without the mutant"
    state, reason = build_and_run(tree, row["test"], timeout, tests)
    result = {"failed": "killed", "passed": "survived"}.get(state, state)
    return row, result, reason


def run(args):
    _, rows = read_table()
    if not rows:
        sys.exit(f"{TABLE} has no mutants")
    if args.enabled:
        with open(args.enabled) as handle:
            enabled = {line.strip() for line in handle if line.strip() and not line.startswith("#")}
        if not enabled:
            sys.exit(f"{args.enabled} names no unit")
        rows = [row for row in rows if row["unit"] in enabled]
        if not rows:
            sys.exit(f"no mutant belongs to the units in {args.enabled}")
    if args.id:
        rows = [row for row in rows if row["id"] in args.id]
    tests = {test.name: test for test in run_tests.parse_list(os.path.join(ROOT, "dv", "tests", "list.txt"))}

    # every test must pass on the unmutated rtl first
    stale = sorted({product_binary(row["test"]) for row in rows
                    if not fresh(os.path.join(ROOT, product_binary(row["test"])))})
    if stale:
        subprocess.run(["make", "-C", ROOT, "--no-print-directory", "-k", f"-j{args.jobs}",
                        f"NPROC={BUILD_JOBS}"] + stale)
    baselines = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(baseline, test, tests, args.timeout): test
                   for test in sorted({row["test"] for row in rows})}
        for future in concurrent.futures.as_completed(futures):
            state, reason = future.result()
            baselines[futures[future]] = state
            print(f"baseline {futures[future]}: {state} ({reason})", flush=True)

    if args.baseline_only:
        failing = sorted(test for test, state in baselines.items() if state != "passed")
        print(f"{len(baselines) - len(failing)} of {len(baselines)} tests pass without mutants")
        return 1 if failing else 0

    results = {}
    waived = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_row, row, tests, args.timeout, baselines)
                   for row in rows if not row["result"].startswith(WAIVED)]
        for future in concurrent.futures.as_completed(futures):
            row, result, reason = future.result()
            results[row["id"]] = result
            print(f"{row['id']} {row['location']} {row['operator']}: {result} ({reason})", flush=True)
    for row in rows:
        if row["result"].startswith(WAIVED):
            waived += 1
            print(f"{row['id']} {row['location']}: {row['result']}")
    if args.update:
        _, every = read_table()
        for row in every:
            if row["id"] in results:
                row["result"] = results[row["id"]]
        write_table(every)

    # a survivor already recorded in the table is a listed known issue and does
    # not fail the run, any other row that is not killed does
    recorded = {row["id"]: row["result"] for row in rows}
    killed = sum(1 for result in results.values() if result == "killed")
    known = {key: value for key, value in results.items()
             if value != "killed" and recorded.get(key, "").startswith("survived")}
    bad = {key: value for key, value in results.items() if value != "killed" and key not in known}
    for key in sorted(known):
        print(f"{key}: known survivor, listed in the known issues")
    print(f"{killed} killed, {len(bad)} not killed, {len(known)} known survivors, {waived} waived")
    if waived > MAX_WAIVED:
        print(f"more than {MAX_WAIVED} waived mutants")
        return 1
    return 1 if bad else 0


def main():
    global TABLE, TOP_LIST
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--top-list", default=TOP_LIST)
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw")
    drawing.add_argument("--count", type=int, default=30)
    running = commands.add_parser("run")
    group = running.add_mutually_exclusive_group(required=True)
    group.add_argument("--all", action="store_true")
    group.add_argument("--enabled")
    group.add_argument("--id", nargs="+")
    running.add_argument("--timeout", type=int, default=900)
    running.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    running.add_argument("--baseline-only", action="store_true")
    running.add_argument("--update", action="store_true")
    args = parser.parse_args()
    TABLE = os.path.abspath(args.table)
    TOP_LIST = os.path.abspath(args.top_list)
    if args.command == "draw":
        draw(args)
        return 0
    global BUILD_JOBS
    BUILD_JOBS = max(1, (os.cpu_count() or 2) // args.jobs)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
