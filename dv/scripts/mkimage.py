#!/usr/bin/env python3
import argparse
import struct
import sys

ITCM = (0x00000000, 0x10000)
DTCM = (0x00020000, 0x20000)
CACHED = (0x80000000, 0x80000000)
NOP = 0x00000013
ILLEGAL_MARK = "illegal_"

SHT_PROGBITS = 1
SHT_SYMTAB = 2
SHT_NOBITS = 8
SHF_ALLOC = 0x2
SHF_EXECINSTR = 0x4

ALU, MAC, LS = "alu", "mac", "ls"
POSITION_KIND = (ALU, ALU, MAC, LS)


def read_elf(path):
    with open(path, "rb") as handle:
        data = handle.read()
    if data[:4] != b"\x7fELF" or data[4] != 1 or data[5] != 1:
        sys.exit(f"{path}: not a little-endian ELF32 file")
    shoff, = struct.unpack_from("<I", data, 0x20)
    shentsize, shnum, shstrndx = struct.unpack_from("<HHH", data, 0x2E)
    sections = []
    for index in range(shnum):
        fields = struct.unpack_from("<IIIIIIIIII", data, shoff + index * shentsize)
        sections.append(dict(zip(("name", "type", "flags", "addr", "offset", "size",
                                  "link", "info", "align", "entsize"), fields)))
    names = sections[shstrndx]
    for section in sections:
        start = names["offset"] + section["name"]
        section["name"] = data[start:data.index(b"\0", start)].decode()
    return data, sections


def symbols(data, sections):
    found = {}
    for section in sections:
        if section["type"] != SHT_SYMTAB:
            continue
        strtab = sections[section["link"]]
        for offset in range(section["offset"], section["offset"] + section["size"], 16):
            name, value, _, _, _, shndx = struct.unpack_from("<IIIBBH", data, offset)
            start = strtab["offset"] + name
            text = data[start:data.index(b"\0", start)].decode()
            if text:
                found.setdefault(value, []).append(text)
    return found


def inside(address, size, region):
    base, length = region
    return base <= address and address + size <= base + length


def kind(word):
    opcode = word & 0x7F
    if opcode == 0x33:
        return MAC if (word >> 25) == 1 else ALU
    if opcode in (0x13, 0x37, 0x17, 0x0B, 0x2B):
        return ALU
    if opcode == 0x5B:
        return MAC
    if opcode in (0x03, 0x23, 0x63, 0x6F, 0x67, 0x0F, 0x73, 0x2F, 0x7B):
        return LS
    return None


def writes_rd(word):
    opcode = word & 0x7F
    rd = (word >> 7) & 0x1F
    if opcode in (0x23, 0x63, 0x0F):
        return 0
    if opcode == 0x5B and ((word >> 12) & 7) < 5:
        return 0
    return rd


def check_packets(base, blob, marks):
    errors = []
    for offset in range(0, len(blob), 16):
        address = base + offset
        words = struct.unpack_from("<4I", blob, offset)
        if any(name.startswith(ILLEGAL_MARK) for name in marks.get(address, [])):
            continue
        targets = []
        for position, word in enumerate(words):
            if word == NOP:
                continue
            found = kind(word)
            if found is None:
                errors.append(f"0x{address:08x} position {position}: unknown opcode in 0x{word:08x}")
            elif found != POSITION_KIND[position]:
                errors.append(f"0x{address:08x} position {position}: {found} operation 0x{word:08x}")
            rd = writes_rd(word)
            if rd and rd in targets:
                errors.append(f"0x{address:08x}: two operations write x{rd}")
            targets.append(rd)
    return errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("elf")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    data, sections = read_elf(args.elf)
    marks = symbols(data, sections)
    memory = {}
    errors = []
    for section in sections:
        if not section["flags"] & SHF_ALLOC or section["size"] == 0:
            continue
        address, size = section["addr"], section["size"]
        in_memory = any(inside(address, size, region) for region in (ITCM, DTCM, CACHED))
        if section["type"] == SHT_NOBITS:
            if in_memory and section["name"] != ".stack":
                blob = bytes(size)
            else:
                continue
        elif not in_memory:
            errors.append(f"section {section['name']} at 0x{address:08x} is outside the TCMs "
                          "and the cacheable region")
            continue
        else:
            blob = data[section["offset"]:section["offset"] + size]
        if section["flags"] & SHF_EXECINSTR:
            if not (inside(address, size, ITCM) or inside(address, size, CACHED)):
                errors.append(f"code section {section['name']} is outside the I-TCM and the "
                              "cacheable region")
            if address % 16 or size % 16:
                errors.append(f"code section {section['name']} is not whole packets")
                continue
            errors += check_packets(address, blob, marks)
        if address % 4:
            errors.append(f"section {section['name']} is not word aligned")
            continue
        blob += bytes(-len(blob) % 4)
        for offset in range(0, len(blob), 4):
            memory[(address + offset) >> 2] = struct.unpack_from("<I", blob, offset)[0]

    if errors:
        for error in errors:
            print(f"{args.elf}: {error}", file=sys.stderr)
        sys.exit(1)

    lines = []
    previous = None
    for word_address in sorted(memory):
        if word_address != previous:
            lines.append(f"@{word_address:08x}")
        lines.append(f"{memory[word_address]:08x}")
        previous = word_address + 1
    with open(args.output, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
