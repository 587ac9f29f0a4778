#!/usr/bin/env python3
import argparse
import os
import re
import struct
import subprocess
import sys
import tempfile

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mkimage  # noqa: E402

# qemu-user cannot map the image at address 0 without a guest base
QEMU = ["qemu-riscv32", "-B", "0x100000000", "-one-insn-per-tb", "-d", "cpu,nochain"]
PC_LINE = re.compile(r"^\s*pc\s+([0-9a-f]+)\s*$")
REG_FIELD = re.compile(r"x(\d+)/\w+\s+([0-9a-f]+)")


def code_words(elf):
    data, sections = mkimage.read_elf(elf)
    words = {}
    for section in sections:
        if section["flags"] & mkimage.SHF_EXECINSTR and section["type"] == mkimage.SHT_PROGBITS:
            blob = data[section["offset"]:section["offset"] + section["size"]]
            for offset in range(0, len(blob) - 3, 4):
                words[section["addr"] + offset] = struct.unpack_from("<I", blob, offset)[0]
    return words


def is_divide(word):
    return word & 0x7F == 0x33 and word >> 25 == 1 and (word >> 12) & 7 >= 4


def parse_states(path):
    states = []
    pc = None
    registers = {}
    with open(path) as handle:
        for line in handle:
            match = PC_LINE.match(line)
            if match:
                if pc is not None:
                    states.append((pc, registers))
                pc = int(match.group(1), 16)
                registers = {}
                continue
            for number, value in REG_FIELD.findall(line):
                registers[int(number)] = int(value, 16)
    if pc is not None:
        states.append((pc, registers))
    for pc, registers in states:
        if len(registers) != 32:
            sys.exit(f"{path}: state at pc {pc:08x} has {len(registers)} registers, expected 32")
    return states


def trace(args):
    words = code_words(args.elf)
    with tempfile.TemporaryDirectory() as scratch:
        log = os.path.join(scratch, "qemu.log")
        try:
            result = subprocess.run(QEMU + ["-D", log, args.elf], timeout=args.timeout,
                                    stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        except FileNotFoundError:
            sys.exit("qemu-riscv32 is not installed")
        except subprocess.TimeoutExpired:
            sys.exit(f"{args.elf}: qemu-riscv32 did not finish in {args.timeout} s")
        if result.returncode != 0:
            sys.exit(f"{args.elf}: qemu-riscv32 exit status {result.returncode}\n{result.stdout}")
        states = parse_states(log)
    if not states:
        sys.exit(f"{args.elf}: qemu-riscv32 logged no instruction")

    lines = []
    for index, (pc, _) in enumerate(states):
        if pc not in words:
            sys.exit(f"{args.elf}: qemu executed pc {pc:08x} outside the code sections")
        rd = mkimage.writes_rd(words[pc])
        if not rd:
            continue
        if index + 1 == len(states):
            sys.exit(f"{args.elf}: the last instruction at {pc:08x} writes x{rd} and has no later state")
        lines.append(f"{pc:08x} {rd} {states[index + 1][1][rd]:08x}")
    with open(args.output, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{args.elf}: {len(states)} instructions, {len(lines)} register writes")


def read_log(path):
    entries = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            try:
                pc, rd, value = int(fields[0], 16), int(fields[1]), int(fields[2], 16)
            except (ValueError, IndexError):
                sys.exit(f"{path}:{number}: cannot parse '{line.rstrip()}'")
            if len(fields) != 3 or not 1 <= rd <= 31:
                sys.exit(f"{path}:{number}: cannot parse '{line.rstrip()}'")
            entries.append((pc, rd, value))
    return entries


def compare_lists(kind, reference, result):
    for index, (expected, actual) in enumerate(zip(reference, result)):
        if expected != actual:
            return (f"{kind} write {index}: qemu {expected[0]:08x} x{expected[1]} {expected[2]:08x}, "
                    f"dsp {actual[0]:08x} x{actual[1]} {actual[2]:08x}")
    if len(reference) != len(result):
        return f"{kind} writes: qemu has {len(reference)}, dsp has {len(result)}"
    return None


def compare(args):
    words = code_words(args.elf)
    divides = {pc for pc, word in words.items() if is_divide(word)}
    reference = read_log(args.reference)
    result = read_log(args.result)
    if not reference:
        sys.exit(f"{args.reference}: empty reference log")
    if not result:
        sys.exit(f"{args.result}: empty retire log")

    # divide results may be written after younger packets commit, so they are
    # compared as their own ordered stream
    failures = []
    for kind, selected in (("in-order", False), ("divide", True)):
        error = compare_lists(kind,
                              [entry for entry in reference if (entry[0] in divides) == selected],
                              [entry for entry in result if (entry[0] in divides) == selected])
        if error:
            failures.append(error)
    for failure in failures:
        print(failure)
    if failures:
        sys.exit(f"retire log differs from qemu-riscv32 in {len(failures)} stream(s)")
    print(f"{len(reference)} register writes match qemu-riscv32")


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    run = commands.add_parser("trace")
    run.add_argument("elf")
    run.add_argument("-o", "--output", required=True)
    run.add_argument("--timeout", type=int, default=300)
    check = commands.add_parser("compare")
    check.add_argument("elf")
    check.add_argument("reference")
    check.add_argument("result")
    args = parser.parse_args()
    trace(args) if args.command == "trace" else compare(args)


if __name__ == "__main__":
    main()
