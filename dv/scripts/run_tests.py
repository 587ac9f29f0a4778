#!/usr/bin/env python3

import argparse
import concurrent.futures
import glob
import os
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
PASS_LINE = "TEST PASSED"


class Test:
    def __init__(self, name, image, boot, seed, cycles, plusargs, qemu, known):
        self.name = name
        self.image = image
        self.boot = boot
        self.seed = seed
        self.cycles = cycles
        self.plusargs = plusargs
        self.qemu = qemu
        self.known = known


def parse_list(path):
    tests = []
    names = set()
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            known = None
            if " known:" in " " + line:
                line, known = line.split("known:", 1)
                known = known.strip() or "no reason given"
            fields = line.split()
            if len(fields) < 5:
                sys.exit(f"{path}:{number}: expected name, image, boot, seed and cycles")
            name, image, boot, seed, cycles = fields[:5]
            try:
                int(boot, 16)
                int(seed)
                int(cycles)
            except ValueError:
                sys.exit(f"{path}:{number}: boot must be hex, seed and cycles decimal")
            plusargs = []
            qemu = False
            for extra in fields[5:]:
                if extra == "qemu":
                    qemu = True
                elif extra.startswith("+"):
                    plusargs.append(extra)
                else:
                    sys.exit(f"{path}:{number}: unknown field {extra!r}")
            if image == "-" and "qemu" in fields[5:]:
                sys.exit(f"{path}:{number}: a qemu comparison needs an image")
            if name in names:
                sys.exit(f"{path}:{number}: test {name} is listed twice")
            names.add(name)
            tests.append(Test(name, image, boot, int(seed), int(cycles), plusargs, qemu, known))
    return tests


def run(command, log_path, timeout, cwd):
    """Run a simulation, return (passed, reason)."""
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        except subprocess.TimeoutExpired:
            return False, f"wall-clock time-out after {timeout} s"
    with open(log_path, errors="replace") as log:
        text = log.read()
    if result.returncode != 0:
        return False, f"exit status {result.returncode}"
    if PASS_LINE not in text:
        return False, f"no '{PASS_LINE}' line"
    return True, "passed"


def run_unit(build, name, timeout, seed=1):
    binary = os.path.join(build, "unit", name, "Vtb")
    if not os.path.isfile(binary):
        return False, "testbench did not build"
    log = os.path.join(build, "unit", name, "run.log")
    command = [binary, "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    return run(command, log, timeout, os.path.dirname(binary))


def absolute_plusarg(plusarg):
    key, separator, value = plusarg.partition("=")
    if separator and value and os.path.exists(os.path.join(ROOT, value)):
        return f"{key}={os.path.join(ROOT, value)}"
    return plusarg


def top_command(build, test, binary, run_dir):
    image = [] if test.image == "-" else [f"+image={os.path.join(build, 'tests', test.image + '.hex')}"]
    return [binary] + image + [
            f"+boot={int(test.boot, 16):x}",
            f"+test={test.name}",
            f"+seed={test.seed}",
            f"+cycles={test.cycles}",
            f"+retire_log={os.path.join(run_dir, 'retire')}",
            "+verilator+rand+reset+2",
            f"+verilator+seed+{test.seed}"] + [absolute_plusarg(p) for p in test.plusargs]


def run_top(build, test, timeout, binary=None, run_root=None):
    binary = binary or os.path.join(build, "top", "Vtb")
    run_dir = os.path.join(run_root or os.path.join(build, "run"), test.name)
    os.makedirs(run_dir, exist_ok=True)
    if not os.path.isfile(binary):
        return False, "top-level testbench did not build"
    image = os.path.join(build, "tests", test.image + ".hex")
    if test.image != "-" and not os.path.isfile(image):
        return False, f"image {test.image} did not build"
    passed, reason = run(top_command(build, test, binary, run_dir),
                         os.path.join(run_dir, "sim.log"), timeout, run_dir)
    if not passed or not test.qemu:
        return passed, reason
    reference = os.path.join(build, "tests", test.image + ".qemu.log")
    if not os.path.isfile(reference):
        return False, "qemu reference log did not build"
    compare = subprocess.run([sys.executable, os.path.join(ROOT, "dv", "scripts", "qemu_log.py"),
                              "compare", os.path.join(build, "tests", test.image + ".elf"),
                              reference, os.path.join(run_dir, "retire.ctx0.log")],
                             stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(run_dir, "qemu_compare.log"), "w") as log:
        log.write(compare.stdout)
    if compare.returncode != 0:
        last = compare.stdout.strip().splitlines()
        return False, "retire log differs from qemu: " + (last[-1] if last else "no output")
    return True, "passed, retire log matches qemu"


def timed(function, *args):
    started = time.monotonic()
    passed, reason = function(*args)
    return passed, reason, time.monotonic() - started


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--list", default="dv/tests/list.txt")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("DKD_TEST_TIMEOUT", "900")))
    parser.add_argument("--only", nargs="*", help="run only these top-level tests")
    args = parser.parse_args()
    build = os.path.abspath(args.build)

    results = []
    runs = []

    # a unit testbench that fails for a listed reason carries it in a file named known
    units = sorted(os.path.basename(os.path.dirname(path))
                   for path in glob.glob(os.path.join(ROOT, "dv", "unit", "*", "files.f")))
    for name in units:
        known_path = os.path.join(ROOT, "dv", "unit", name, "known")
        known = open(known_path).read().strip() or "no reason given" if os.path.isfile(known_path) else None
        runs.append((f"unit/{name}", known, run_unit, (build, name, args.timeout)))

    # the longest watchdogs start first, so that no long test is left running alone at the end
    tests = parse_list(args.list)
    if args.only:
        tests = [test for test in tests if test.name in args.only]
    if not tests:
        results.append(("top-level list", False, "no test selected", None))
    for test in sorted(tests, key=lambda test: -test.cycles):
        runs.append((test.name, test.known, run_top, (build, test, args.timeout)))

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(timed, function, *arguments): (name, known)
                   for name, known, function, arguments in runs}
        for future in concurrent.futures.as_completed(futures):
            name, known = futures[future]
            passed, reason, seconds = future.result()
            results.append((name, passed, reason, known))
            tag = "KNOWN" if known else "PASS" if passed else "FAIL"
            print(f"{tag:5} {name}: {reason} ({seconds:.1f} s)", flush=True)

    counted = [r for r in results if r[3] is None]
    known = [r for r in results if r[3] is not None]
    failed = [r for r in counted if not r[1]]
    print()
    for name, _, reason, _ in sorted(failed):
        print(f"failed: {name} ({reason})")
    for name, passed, reason, why in sorted(known):
        state = "passes, remove the mark" if passed else reason
        print(f"known issue: {name} ({state}), {why}")
    print(f"{len(counted) - len(failed)} passed, {len(failed)} failed")
    if known:
        print(f"{len(known)} known issues: " + ", ".join(sorted(r[0] for r in known)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
