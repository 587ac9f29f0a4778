#!/usr/bin/env python3
import argparse
import re
import sys

ALU_OPS = {
    "add", "addi", "sub", "and", "andi", "or", "ori", "xor", "xori", "sll", "slli",
    "srl", "srli", "sra", "srai", "slt", "slti", "sltu", "sltiu", "lui", "auipc",
    "li", "mv", "not", "neg", "seqz", "snez", "sltz", "sgtz", "nop",
}
MAC_OPS = {"mul", "mulh", "mulhsu", "mulhu", "div", "divu", "rem", "remu"}
LS_OPS = {
    "lb", "lh", "lw", "lbu", "lhu", "sb", "sh", "sw",
    "beq", "bne", "blt", "bge", "bltu", "bgeu", "bgt", "ble", "bgtu", "bleu",
    "beqz", "bnez", "blez", "bgez", "bltz", "bgtz",
    "j", "jal", "jr", "jalr", "ret", "fence", "fence.i", "ecall", "ebreak",
}
POSITION = {"alu": 0, "mac": 2, "ls": 3}

DATA_DIRECTIVES = (
    ".word", ".half", ".byte", ".short", ".long", ".dword", ".quad", ".string",
    ".asciz", ".ascii", ".zero", ".space",
)


def kind_of(mnemonic):
    if mnemonic in MAC_OPS:
        return "mac"
    if mnemonic in LS_OPS:
        return "ls"
    if mnemonic in ALU_OPS:
        return "alu"
    return None


def packet(operation, kind):
    slots = ["nop"] * 4
    slots[POSITION[kind]] = f'"{operation}"'
    return "  pkt " + ", ".join(slots)


def split_constant(value):
    value &= 0xFFFFFFFF
    low = value & 0xFFF
    if low >= 0x800:
        low -= 0x1000
    high = ((value - low) >> 12) & 0xFFFFF
    return high, low


class Packetizer:
    def __init__(self):
        self.code = False
        self.stack = []
        self.previous = False
        self.pcrel = 0
        self.out = ['.include "dkd_pkt.inc"']

    def section(self, line, directive):
        name = line.split()[1].split(",")[0] if directive == ".section" else directive
        flags = re.search(r'"([a-zA-Z]*)"', line)
        if flags:
            return "x" in flags.group(1)
        return name == ".text" or name.startswith(".text.")

    def directive(self, line, number):
        word = line.split()[0].rstrip(",")
        if word in (".text", ".data", ".bss", ".section", ".rodata"):
            self.previous, self.code = self.code, self.section(line, word)
        elif word == ".pushsection":
            self.stack.append(self.code)
            self.previous, self.code = self.code, self.section(line.replace(".pushsection", ".section"), ".section")
        elif word == ".popsection":
            self.code = self.stack.pop()
        elif word == ".previous":
            self.previous, self.code = self.code, self.previous
        elif self.code and word in (".align", ".p2align", ".balign"):
            self.out.append("  .balign 16")
            return
        elif self.code and word.startswith(DATA_DIRECTIVES):
            sys.exit(f"line {number}: data in a code section cannot be loaded by the core: {line}")
        self.out.append("  " + line)

    def instruction(self, line, number):
        parts = line.split(None, 1)
        mnemonic = parts[0]
        operands = [item.strip() for item in parts[1].split(",")] if len(parts) > 1 else []

        if mnemonic in ("call", "tail"):
            target = operands[-1].replace("@plt", "")
            link = "ra" if mnemonic == "call" else "x0"
            self.out.append(packet(f"jal {link}, {target}", "ls"))
            return
        if mnemonic == "li":
            rd, text = operands
            try:
                value = int(text, 0)
            except ValueError:
                sys.exit(f"line {number}: li with a symbolic value: {line}")
            if -2048 <= value < 2048:
                self.out.append(packet(f"addi {rd}, x0, {value}", "alu"))
                return
            high, low = split_constant(value)
            self.out.append(packet(f"lui {rd}, {high:#x}", "alu"))
            if low:
                self.out.append(packet(f"addi {rd}, {rd}, {low}", "alu"))
            return
        if mnemonic in ("la", "lla"):
            rd, symbol = operands
            self.pcrel += 1
            label = f".Lpkt_pcrel{self.pcrel}"
            self.out.append(f"{label}:")
            self.out.append(packet(f"auipc {rd}, %pcrel_hi({symbol})", "alu"))
            self.out.append(packet(f"addi {rd}, {rd}, %pcrel_lo({label})", "alu"))
            return

        kind = kind_of(mnemonic)
        if kind is None:
            sys.exit(f"line {number}: no packet position for '{mnemonic}': {line}")
        self.out.append(packet(line, kind))

    def feed(self, raw, number):
        line = raw.split("#", 1)[0].strip()
        if not line:
            return
        label = re.match(r"^([A-Za-z0-9_.$]+):\s*(.*)$", line)
        if label:
            self.out.append(f"{label.group(1)}:")
            line = label.group(2)
            if not line:
                return
        if line.startswith("."):
            self.directive(line, number)
        elif self.code:
            self.instruction(line, number)
        else:
            sys.exit(f"line {number}: instruction outside a code section: {line}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("source")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()
    packetizer = Packetizer()
    with open(args.source) as handle:
        for number, raw in enumerate(handle, 1):
            packetizer.feed(raw, number)
    with open(args.output, "w") as handle:
        handle.write("\n".join(packetizer.out) + "\n")


if __name__ == "__main__":
    main()
