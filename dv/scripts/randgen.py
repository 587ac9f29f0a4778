#!/usr/bin/env python3
import argparse
import random

# s0 and s1 hold the d-tcm and device bases of the context, ra the link, s11
# the loop count, t3 and t4 belong to the trap handler and t5 and t6 to the
# test end. context c starts at address 16 * c
POOL = ["a0", "a1", "a2", "a3", "a4", "a5", "a6", "a7", "s2", "s3", "s4", "s5",
        "s6", "s7", "s8", "s9", "s10", "t0", "t1", "t2", "gp", "tp", "sp"]
SOURCES = POOL + ["x0", "s0", "s1"]

ALU_REG = ["add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra", "or", "and",
           "sadd", "ssub", "saddh", "ssubh", "srar", "slls"]
ALU_IMM = ["addi", "slti", "sltiu", "xori", "ori", "andi"]
ALU_SHIFT = ["slli", "srli", "srai", "srari", "sllsi"]
MULDIV = ["mul", "mulh", "mulhsu", "mulhu", "div", "divu", "rem", "remu"]
MAC = ["dmac", "dmacsub", "dmacu", "dmacsubu", "dmul", "dmulsub", "dmulu", "dmulsubu"]
LOADS = [("lb", 1), ("lbu", 1), ("lh", 2), ("lhu", 2), ("lw", 4)]
STORES = [("sb", 1), ("sh", 2), ("sw", 4)]
BRANCHES = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]
DATA_BYTES = 2048
DEVICE_BYTES = 256


class Generator:
    alu_rate = 0.7
    mac_rate = 0.55
    memory_rate = 0.6

    def __init__(self, rng, context, packets, device=True):
        self.rng = rng
        self.context = context
        self.prefix = f"c{context}"
        self.packets = packets
        self.device = device
        self.functions = []
        self.blocks = 0

    def reg(self, used=()):
        choices = [r for r in POOL if r not in used]
        return self.rng.choice(choices)

    def src(self):
        return self.rng.choice(SOURCES)

    def alu(self, used):
        rd = self.reg(used)
        kind = self.rng.random()
        if kind < 0.45:
            return rd, f"{self.rng.choice(ALU_REG)} {rd}, {self.src()}, {self.src()}"
        if kind < 0.70:
            return rd, f"{self.rng.choice(ALU_IMM)} {rd}, {self.src()}, {self.rng.randint(-2048, 2047)}"
        if kind < 0.85:
            return rd, f"{self.rng.choice(ALU_SHIFT)} {rd}, {self.src()}, {self.rng.randint(0, 31)}"
        if kind < 0.90:
            return rd, f"{self.rng.choice(['sat16', 'abss'])} {rd}, {self.src()}"
        if kind < 0.95:
            return rd, f"lui {rd}, {self.rng.randint(0, 0xFFFFF):#x}"
        return rd, f"auipc {rd}, {self.rng.randint(0, 0xFFFFF):#x}"

    def mac(self, used):
        kind = self.rng.random()
        acc = f"acc{self.rng.randint(0, 3)}"
        if kind < 0.35:
            rd = self.reg(used)
            return rd, f"{self.rng.choice(MULDIV)} {rd}, {self.src()}, {self.src()}"
        if kind < 0.70:
            return None, f"{self.rng.choice(MAC)} {acc}, {self.src()}, {self.src()}"
        if kind < 0.75:
            return None, f"accclr {acc}"
        if kind < 0.82:
            return None, f"{self.rng.choice(['accw', 'accwh'])} {acc}, {self.src()}"
        rd = self.reg(used)
        choice = self.rng.random()
        if choice < 0.3:
            return rd, f"{self.rng.choice(['accr', 'accrh'])} {rd}, {acc}"
        return rd, f"{self.rng.choice(['accext', 'accexth'])} {rd}, {acc}, {self.rng.randint(0, 31)}"

    def memory(self, used, traps):
        kind = self.rng.random()
        if traps and kind < 0.04:
            return None, self.trap_op(used)
        if kind < 0.45:
            op, size = self.rng.choice(LOADS)
            rd = self.reg(used)
            if kind < 0.12 and self.device:
                return rd, f"{op} {rd}, {self.rng.randrange(0, DEVICE_BYTES, size)}(s1)"
            return rd, f"{op} {rd}, {self.rng.randrange(0, DATA_BYTES, size)}(s0)"
        op, size = self.rng.choice(STORES)
        if kind < 0.55 and self.device:
            return None, f"{op} {self.src()}, {self.rng.randrange(0, DEVICE_BYTES, size)}(s1)"
        return None, f"{op} {self.src()}, {self.rng.randrange(0, DATA_BYTES, size)}(s0)"

    def trap_op(self, used):
        kind = self.rng.randrange(6)
        if kind == 0:
            return "ecall"
        if kind == 1:
            return "ebreak"
        if kind == 2:
            return f"lw {self.reg(used)}, {self.rng.randrange(1, DATA_BYTES - 4, 2) | 1}(s0)"
        if kind == 3:
            return f"sh {self.src()}, {self.rng.randrange(0, DATA_BYTES - 2) | 1}(s0)"
        if kind == 4:
            return f"lw {self.reg(used)}, {self.rng.randrange(0, 2048, 4)}(x0)"
        return f"sw {self.src()}, {self.rng.randrange(0, 2048, 4)}(x0)"

    def packet(self, control=None, traps=True, memory=True, used=()):
        used = set(used)
        slots = ["nop"] * 4
        for position in (0, 1):
            if self.rng.random() < self.alu_rate:
                rd, slots[position] = self.alu(used)
                used.add(rd)
        if self.rng.random() < self.mac_rate:
            rd, slots[2] = self.mac(used)
            used.add(rd)
        if control:
            slots[3] = control
        elif memory and self.rng.random() < self.memory_rate:
            rd, slots[3] = self.memory(used, traps)
            used.add(rd)
        if slots == ["nop"] * 4:
            _, slots[0] = self.alu(used)
        return "  pkt " + ", ".join(s if s == "nop" else f'"{s}"' for s in slots)

    def loop_block(self):
        self.blocks += 1
        label = f".L{self.prefix}loop{self.blocks}"
        body = [f'  pkt "addi s11, x0, {self.rng.randint(2, 6)}"', f"{label}:"]
        for _ in range(self.rng.randint(1, 4)):
            body.append(self.packet(traps=False))
        body.append('  pkt "addi s11, s11, -1"')
        body.append(f'  pkt nop, nop, nop, "bne s11, x0, {label}"')
        return body

    def function(self):
        self.blocks += 1
        name = f"{self.prefix}_function{self.blocks}"
        body = [f"{name}:"]
        for _ in range(self.rng.randint(1, 5)):
            body.append(self.packet(traps=False))
        body.append(self.packet(control="jalr x0, 0(ra)"))
        self.functions += body
        return name

    def illegal_packet(self):
        self.blocks += 1
        word = self.rng.choice(["0xFFFFFFFF", "0x0000007F", "0x0200000B"])
        name = f"illegal_{self.prefix}_{self.blocks}"
        return [f"  .globl {name}", f"{name}:", f'  pkt "opword {word}"']

    def body(self):
        out = []
        count = self.packets
        for index in range(count):
            out.append(f".L{self.prefix}p{index}:")
            roll = self.rng.random()
            if roll < 0.04:
                out += self.loop_block()
            elif roll < 0.07:
                out.append(self.packet(control=f"jal ra, {self.function()}"))
            elif roll < 0.08:
                out += self.illegal_packet()
            elif roll < 0.20 and index + 4 < count:
                target = f".L{self.prefix}p{index + self.rng.randint(1, 4)}"
                branch = f"{self.rng.choice(BRANCHES)} {self.src()}, {self.src()}, {target}"
                out.append(self.packet(control=branch))
            else:
                out.append(self.packet())
        out.append(f".L{self.prefix}p{count}:")
        return out

    def program(self, last):
        name = self.prefix
        out = [f"{name}_main:",
               f'  pkt "lui t3, %hi({name}_trap)", "lui s0, %hi({name}_data)"',
               f'  pkt "addi t3, t3, %lo({name}_trap)", "addi s0, s0, %lo({name}_data)"',
               f'  pkt "lui s1, %hi(DKD_DEV_BASE + {0x1000 * (self.context + 1):#x})", nop, nop, "csrw mtvec, t3"',
               f'  pkt "addi s1, s1, %lo(DKD_DEV_BASE + {0x1000 * (self.context + 1):#x})"']
        for first, second in zip(POOL[0::2], POOL[1::2] + ["x0"]):
            a, b = self.rng.getrandbits(32), self.rng.getrandbits(32)
            out.append(f'  pkt "lui {first}, {a >> 12:#x}", "lui {second}, {b >> 12:#x}"')
            out.append(f'  pkt "ori {first}, {first}, {a & 0x7FF}", "ori {second}, {second}, {b & 0x7FF}"')
        for index in range(4):
            out.append(f'  pkt nop, nop, "accw acc{index}, {self.rng.choice(POOL)}"')
            out.append(f'  pkt nop, nop, "accwh acc{index}, {self.rng.choice(POOL)}"')
        out.append("")
        out += self.body()
        out.append("")
        if last:
            out += self.finish()
        else:
            out += [f"{name}_end:", f'  pkt nop, nop, nop, "jal x0, {name}_end"']
        out += [""] + self.functions
        out += ["",
                "# every trap resumes at the next packet",
                f"{name}_trap:",
                '  pkt nop, nop, nop, "csrr t3, mepc"',
                '  pkt "addi t3, t3, 16"',
                '  pkt nop, nop, nop, "csrw mepc, t3"',
                '  pkt nop, nop, nop, "mret"', ""]
        return out

    # the secondaries never end, so the primary gives them slots for a while
    # with one-operation packets before it writes the test-end word
    def finish(self):
        name = self.prefix
        out = []
        if self.spin:
            out += [f'  pkt "lui s11, {self.spin >> 12:#x}"',
                    f'  pkt "addi s11, s11, {self.spin & 0x7FF}"',
                    f"{name}_spin:",
                    '  pkt "addi s11, s11, -1"',
                    f'  pkt nop, nop, nop, "bne s11, x0, {name}_spin"']
        out += ['  pkt "addi t6, x0, 1", "lui t5, %hi(DKD_TEST_END)"',
                '  pkt "addi t5, t5, %lo(DKD_TEST_END)"',
                '  pkt nop, nop, nop, "sw t6, 0(t5)"',
                f"{name}_end:",
                f'  pkt nop, nop, nop, "jal x0, {name}_end"']
        return out

    def data(self):
        out = [f"{self.prefix}_data:"]
        for _ in range(0, DATA_BYTES, 16):
            words = ", ".join(f"{self.rng.getrandbits(32):#010x}" for _ in range(4))
            out.append(f"  .word {words}")
        return out


# user mode under a region map. The data block of each context has a read-only,
# a write-only and a no-access slice and an unmapped tail, half of the device
# block is mapped, and one function has no execute permission
MPU_R, MPU_W, MPU_X, MPU_EN = 1, 2, 4, 8
USER_REGIONS = [
    ("s0", 0x500, 0x560, MPU_EN),
    ("s0", 0x600, 0x660, MPU_EN | MPU_R),
    ("s0", 0x700, 0x760, MPU_EN | MPU_W),
    ("s0", 0x000, 0x760, MPU_EN | MPU_R | MPU_W),
    ("s1", 0x000, 0x060, MPU_EN | MPU_R | MPU_W),
]


class UserGenerator(Generator):
    def trap_op(self, used):
        kind = self.rng.randrange(5)
        if kind == 0:
            return f"lr.w {self.reg(used)}, (s1)"
        if kind == 1:
            return f"{self.rng.choice(['dclean', 'dinval', 'dflush'])} {self.rng.choice(['s0', 's1', 'x0'])}"
        if kind == 2:
            return f"jal ra, {self.prefix}_noexec"
        return super().trap_op(used)

    def memory(self, used, traps):
        if self.rng.random() < 0.05:
            rd = self.reg(used)
            return rd, self.rng.choice([f"lr.w {rd}, (s0)", f"sc.w {rd}, {self.src()}, (s0)"])
        return super().memory(used, traps)

    def program(self, last):
        name = self.prefix
        out = super().program(last)
        start = out.index(f'  pkt "addi s1, s1, %lo(DKD_DEV_BASE + {0x1000 * (self.context + 1):#x})"') + 1
        setup = [f'  pkt "lui t4, %hi({name}_user)"',
                 f'  pkt "addi t4, t4, %lo({name}_user)"',
                 '  pkt nop, nop, nop, "csrw mepc, t4"',
                 '  pkt "lui t4, 2"',
                 '  pkt "addi t4, t4, -0x800"',
                 '  pkt nop, nop, nop, "csrc mstatus, t4"']
        regions = list(USER_REGIONS)
        regions.append((None, f"{name}_noexec", f"{name}_noexec", MPU_EN | MPU_R))
        regions.append((None, "0", "0xFF60", MPU_EN | MPU_X))
        if last:
            regions.append((None, "DKD_TEST_END & ~31", "DKD_TEST_END & ~31", MPU_EN | MPU_W))
        for index, (base, first, limit, permissions) in enumerate(regions):
            if base:
                setup += [f'  pkt "addi t3, {base}, {first:#x}", "addi t4, {base}, {limit:#x}"',
                          f'  pkt "ori t4, t4, {permissions}"']
            else:
                setup += [f'  pkt "lui t3, %hi({first})", "lui t4, %hi({limit})"',
                          f'  pkt "addi t3, t3, %lo({first})", "addi t4, t4, %lo({limit})"',
                          f'  pkt "ori t4, t4, {permissions}"']
            setup += [f'  pkt nop, nop, nop, "csrw {0x7D0 + index:#x}, t3"',
                      f'  pkt nop, nop, nop, "csrw {0x7E0 + index:#x}, t4"']
        setup += ['  pkt nop, nop, nop, "mret"', f"{name}_user:"]
        out[start:start] = setup

        # a fetch fault returns to the caller, every other trap to the next packet
        handler = out.index(f"{name}_trap:") + 1
        out[handler:handler] = ['  pkt nop, nop, nop, "csrr t3, mcause"',
                                '  pkt "addi t4, x0, 1"',
                                f'  pkt nop, nop, nop, "bne t3, t4, {name}_trap_next"',
                                '  pkt nop, nop, nop, "csrw mepc, ra"',
                                '  pkt nop, nop, nop, "mret"',
                                f"{name}_trap_next:"]
        out += ["  .balign 256",
                f"{name}_noexec:",
                '  pkt "addi t3, x0, 1"',
                '  pkt nop, nop, nop, "jalr x0, 0(ra)"',
                "  .balign 256"]
        return out

    def data(self):
        return ["  .balign 256"] + super().data()


# data in the cacheable region. s0 of context c is 0x8000_0000 + 64 KB * c, and
# tp a second block 8 KB * (c + 1) above it, so every set of the D-cache sees
# eight lines from the four contexts and evicts. The blocks start as zeros,
# as the bus memory model does
CACHE_DATA = 0x80000000
CACHE_WAY_BYTES = 0x2000


class CacheGenerator(Generator):
    def reg(self, used=()):
        choices = [r for r in POOL if r not in used and r != "tp"]
        return self.rng.choice(choices)

    def memory(self, used, traps):
        rd, text = super().memory(used, traps)
        if "(s0)" in text and self.rng.random() < 0.5:
            text = text.replace("(s0)", "(tp)")
        elif self.rng.random() < 0.03:
            return None, f"{self.rng.choice(['dclean', 'dflush'])} {self.rng.choice(['s0', 'tp'])}"
        return rd, text

    def program(self, last):
        name = self.prefix
        out = super().program(last)
        base = CACHE_DATA + 0x10000 * self.context
        start = out.index(f'  pkt "addi t3, t3, %lo({name}_trap)", "addi s0, s0, %lo({name}_data)"')
        out[start - 1] = f'  pkt "lui t3, %hi({name}_trap)", "lui s0, {base >> 12:#x}"'
        out[start] = f'  pkt "addi t3, t3, %lo({name}_trap)"'
        init = out.index("", 5)
        out[init:init] = [f'  pkt "lui tp, {(base + CACHE_WAY_BYTES * (self.context + 1)) >> 12:#x}"']
        return out

    def finish(self):
        return ['  pkt nop, nop, nop, "dflushall"', '  pkt nop, nop, nop, "fence"'] + super().finish()


# debug and interrupt traffic on split packets. The primary takes slot 3 in
# most packets and in loops that hold it for a while, and moves the primary
# role away for a few packets now and then. The secondaries run dense
# packets in an endless loop and take edge interrupts on two sources each,
# vectored from their trap base. Context 3 runs a chain of threads, each of
# which creates the next one, which is queued, and exits
DEBUG_SOURCES = 8
DEBUG_SOURCES_PER_CONTEXT = 2
DIVIDES = ["div", "divu", "rem", "remu"]
# with --program-halts the primary halts and resumes this context with stores
PROGRAM_HALTED = 3


def debug_sources(context):
    first = DEBUG_SOURCES + DEBUG_SOURCES_PER_CONTEXT * (context - 1)
    return list(range(first, first + DEBUG_SOURCES_PER_CONTEXT))


class HoldGenerator(Generator):
    alu_rate = 0.5
    mac_rate = 0.4
    memory_rate = 0.85
    program_halts = False

    def hold_block(self):
        self.blocks += 1
        label = f".L{self.prefix}hold{self.blocks}"
        body = [f'  pkt "addi s11, x0, {self.rng.randint(3, 16)}"', f"{label}:"]
        # slots 0 to 2 stay mostly free, so that secondary packets issue in part and wait
        for _ in range(self.rng.randint(1, 4)):
            rd, op = self.memory(set(), traps=False)
            first = "nop"
            if self.rng.random() < 0.3:
                rd, first = self.alu({rd} if rd else set())
                first = f'"{first}"'
            body.append(f'  pkt {first}, nop, nop, "{op}"')
        body.append('  pkt "addi s11, s11, -1", nop, nop, "lw t5, 0(s0)"')
        body.append(f'  pkt nop, nop, nop, "bne s11, x0, {label}"')
        return body

    # t5 is free until the test end
    def primary_move(self):
        out = [f'  pkt "addi t5, x0, {self.rng.randint(1, 3)}"',
               '  pkt nop, nop, nop, "csrw primary, t5"']
        for _ in range(self.rng.randint(1, 8)):
            out.append(self.packet(traps=False))
        out.append('  pkt nop, nop, nop, "csrw primary, x0"')
        return out

    # t5 and t6 are free until the test end
    def program_halt(self):
        base = f"DKD_SYS_BASE + {0x2000 + 0x100 * PROGRAM_HALTED:#x}"
        out = [f'  pkt "lui t5, %hi({base})", "addi t6, x0, 1"',
               f'  pkt "addi t5, t5, %lo({base})"',
               '  pkt nop, nop, nop, "sw t6, 0(t5)"']
        for _ in range(self.rng.randint(4, 20)):
            out.append(self.packet(traps=False))
        out += ['  pkt "addi t6, x0, 2"',
                '  pkt nop, nop, nop, "sw t6, 0(t5)"']
        return out

    def body(self):
        out = []
        count = self.packets
        for index in range(count):
            out.append(f".L{self.prefix}p{index}:")
            roll = self.rng.random()
            if self.program_halts and self.rng.random() < 0.04:
                out += self.program_halt()
            elif roll < 0.08:
                out += self.hold_block()
            elif roll < 0.11:
                out += self.primary_move()
            elif roll < 0.13:
                out.append(self.packet(control=f"jal ra, {self.function()}"))
            elif roll < 0.14:
                out += self.illegal_packet()
            elif roll < 0.24 and index + 4 < count:
                target = f".L{self.prefix}p{index + self.rng.randint(1, 4)}"
                branch = f"{self.rng.choice(BRANCHES)} {self.src()}, {self.src()}, {target}"
                out.append(self.packet(control=branch))
            else:
                out.append(self.packet())
        out.append(f".L{self.prefix}p{count}:")
        return out

    # rounds of a loop that holds slot 3 in every packet and one that frees it
    # every other cycle, before the test end
    def finish(self):
        name = self.prefix
        self.spin = 0
        out = ['  pkt nop, nop, nop, "csrw primary, x0"',
               '  pkt "addi s10, x0, 60"',
               f"{name}_round:",
               f'  pkt "addi s11, x0, {self.rng.randint(40, 80)}"',
               f"{name}_hold:",
               '  pkt "addi s11, s11, -1", nop, nop, "lw t5, 0(s0)"',
               f'  pkt nop, nop, nop, "bne s11, x0, {name}_hold"',
               f'  pkt "addi s11, x0, {self.rng.randint(20, 40)}"',
               f"{name}_free:",
               '  pkt "addi s11, s11, -1"',
               f'  pkt nop, nop, nop, "bne s11, x0, {name}_free"',
               '  pkt "addi s10, s10, -1"',
               f'  pkt nop, nop, nop, "bne s10, x0, {name}_round"']
        return out + super().finish()


class DenseGenerator(Generator):
    alu_rate = 0.92
    mac_rate = 0.9
    memory_rate = 0.9

    def mac(self, used):
        if self.rng.random() < 0.25:
            rd = self.reg(used)
            return rd, f"{self.rng.choice(DIVIDES)} {rd}, {self.src()}, {self.src()}"
        return super().mac(used)

    def memory(self, used, traps):
        if self.rng.random() < 0.03:
            return None, "tjoin x0"
        return super().memory(used, traps)

    def vectors(self):
        name = self.prefix
        out = []
        # the handler above takes four packets and each vector two, so the
        # vectors are placed by counting packets
        offset = 64
        for source in debug_sources(self.context):
            acc = self.rng.randint(0, 3)
            second = self.rng.choice([f"divu t5, t4, t6", f"dmac acc{acc}, t4, t3", f"rem t5, t6, t4"])
            third = self.rng.choice(["nop", f'"sw t4, {self.rng.randrange(0, DATA_BYTES, 4)}(s0)"',
                                     f'"lw t6, {self.rng.randrange(0, DATA_BYTES, 4)}(s0)"'])
            out += ["  pkt_nop"] * ((64 * (16 + source) - offset) // 16)
            offset = 64 * (16 + source) + 32
            out += [f"{name}_irq{source}:",
                    f'  pkt "addi t4, t4, 1", "slli t3, t4, 3", "{second}", {third}',
                    '  pkt "addi t6, t6, 7", nop, nop, "mret"']
        return out

    def chain(self):
        name = self.prefix
        return [f"{name}_end:",
                self.packet(control="csrr a1, tid", used=("a1",)),
                f'  pkt "lui a2, %hi({name}_again)"',
                f'  pkt "addi a2, a2, %lo({name}_again)"',
                self.packet(control=f"tcreate a3, a2, a1, {self.rng.randint(0, 15)}", used=("a1", "a2", "a3")),
                self.packet(control="texit"),
                f"{name}_again:",
                '  pkt nop, nop, nop, "csrsi mstatus, 8"',
                self.packet(control="tjoin a0", used=("a0",)),
                f'  pkt nop, nop, nop, "jal x0, .L{name}p0"']

    def program(self, last):
        name = self.prefix
        out = super().program(last)
        vectored = out.index(f'  pkt "lui s1, %hi(DKD_DEV_BASE + {0x1000 * (self.context + 1):#x})", nop, nop, "csrw mtvec, t3"')
        out[vectored:vectored] = ['  pkt "ori t3, t3, 1"']
        start = out.index(f".L{name}p0:")
        out[start:start] = ['  pkt "addi t5, x0, 3", "addi t6, x0, 5"',
                            '  pkt "lui t4, 1"',
                            '  pkt "addi t4, t4, -0x800"',
                            '  pkt nop, nop, nop, "csrw mie, t4"',
                            '  pkt nop, nop, nop, "csrsi mstatus, 8"']
        end = out.index(f"{name}_end:")
        if self.context == 3:
            out[end:end + 2] = self.chain()
        else:
            out[end + 1] = f'  pkt nop, nop, nop, "jal x0, .L{name}p0"'
        out += self.vectors() + [""]
        return out


def program(seed, contexts, packets, secondary_packets, device_primary, cached=(), user=False,
            cacheable=False, debug=False, program_halts=False):
    rng = random.Random(seed)
    generators = []
    for context in range(contexts):
        kind = UserGenerator if user else Generator
        # a primary that stays off the bus keeps its data in the d-tcm
        if cacheable and (device_primary or context != 0):
            kind = CacheGenerator
        count = packets if context == 0 else secondary_packets
        if debug:
            kind = DenseGenerator if context else HoldGenerator
            # a short body, so that the thread chain of context 3 goes round often
            if context == 3:
                count = secondary_packets // 4
        generator = kind(rng, context, count, device=device_primary or context != 0)
        if debug and context == 0:
            generator.program_halts = program_halts
        generator.spin = 3000 if context == 0 and contexts > 1 else 0
        generators.append(generator)

    out = ['.include "dkd_pkt.inc"', "", f"# random program, seed {seed}", "",
           '  .section .text.boot, "ax"', "  .globl _start", "_start:"]
    for context in range(contexts):
        start = f"c{context}_far" if context in cached else f"c{context}_main"
        out.append(f'  pkt nop, nop, nop, "jal x0, {start}"')
    out += ["", "  .text"]

    # code in the cacheable region is out of jal range, so it is entered through t3
    for context in sorted(c for c in cached if c < contexts):
        out += [f"c{context}_far:",
                f'  pkt "lui t3, %hi(c{context}_main)"',
                f'  pkt nop, nop, nop, "jalr x0, %lo(c{context}_main)(t3)"']
    out.append("")

    # secondaries first, so that the primary ends its own code section
    for generator in generators[1:] + generators[:1]:
        section = ['  .section .cached, "ax"'] if generator.context in cached else ["  .text"]
        out += section + generator.program(last=generator.context == 0) + [""]
    out.append("  .text")
    out += ["  .data", "  .balign 16"]
    for generator in generators:
        out += generator.data()
    return "\n".join(out) + "\n"


# thread programs: context 1 is started by the testbench and creates, joins
# and exits children in rounds, contexts 2 and 3 are free for them, and
# children may leave a grandchild behind that nobody joins
THREAD_FUNCTIONS = 6
LEAF_FUNCTIONS = 2
THREAD_ROUNDS = 8


def thread_child(generator, label, grandchild=None):
    name = generator.prefix
    out = [f"{label}:"]
    out += generator.program(last=False)[1:]
    end = out.index(f"{name}_end:")
    tail = []
    if grandchild:
        prio = generator.rng.randint(0, 15)
        tail += [f'  pkt "lui a1, %hi({grandchild})"',
                 f'  pkt "addi a1, a1, %lo({grandchild})"',
                 f'  pkt nop, nop, nop, "tcreate a2, a1, a0, {prio}"']
    tail.append('  pkt nop, nop, nop, "texit"')
    return out[:end] + tail + out[end + 2:]


def thread_master(rng, children):
    out = ["master_main:",
           '  pkt "lui s0, %hi(master_ids)"',
           '  pkt "addi s0, s0, %lo(master_ids)"']
    for round_index in range(THREAD_ROUNDS):
        chosen = rng.sample(children, rng.randint(1, 4))
        for slot, child in enumerate(chosen):
            prio = rng.randint(0, 15)
            out += [f'  pkt "lui a1, %hi({child})", "addi a2, x0, {slot}"',
                    f'  pkt "addi a1, a1, %lo({child})"',
                    f'  pkt nop, nop, nop, "tcreate a3, a1, a2, {prio}"',
                    f'  pkt nop, nop, nop, "sw a3, {4 * slot}(s0)"']
        order = list(range(len(chosen)))
        rng.shuffle(order)
        for slot in order:
            out += [f'  pkt nop, nop, nop, "lw a3, {4 * slot}(s0)"',
                    '  pkt nop, nop, nop, "tjoin a3"']
        extra = rng.random()
        if extra < 0.3:
            out.append('  pkt nop, nop, nop, "tjoin x0"')
        elif extra < 0.6:
            out.append('  pkt nop, nop, nop, "tjoin a3"')
    out += ["master_end:", '  pkt nop, nop, nop, "jal x0, master_end"']
    return out


def thread_program(seed, packets, secondary_packets, device_primary):
    rng = random.Random(seed)
    primary = Generator(rng, 0, packets, device=device_primary)
    primary.spin = 3000
    leaves = [Generator(rng, 4 + THREAD_FUNCTIONS + n, secondary_packets // 8, device=False)
              for n in range(LEAF_FUNCTIONS)]
    children = [Generator(rng, 4 + n, secondary_packets // 3) for n in range(THREAD_FUNCTIONS)]

    out = ['.include "dkd_pkt.inc"', "", f"# random thread program, seed {seed}", "",
           '  .section .text.boot, "ax"', "  .globl _start", "_start:",
           '  pkt nop, nop, nop, "jal x0, c0_main"',
           '  pkt nop, nop, nop, "jal x0, master_main"', "", "  .text"]
    out += thread_master(rng, [f"child{n}" for n in range(THREAD_FUNCTIONS)]) + [""]
    for n, child in enumerate(children):
        grandchild = f"leaf{rng.randrange(LEAF_FUNCTIONS)}" if rng.random() < 0.5 else None
        out += thread_child(child, f"child{n}", grandchild) + [""]
    for n, leaf in enumerate(leaves):
        out += thread_child(leaf, f"leaf{n}") + [""]
    out += primary.program(last=True) + [""]
    out += ["  .data", "  .balign 16", "master_ids:", "  .word 0, 0, 0, 0"]
    for generator in [primary] + children + leaves:
        out += generator.data()
    return "\n".join(out) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--contexts", type=int, default=1, choices=(1, 2, 3, 4))
    parser.add_argument("--packets", type=int, default=600)
    parser.add_argument("--secondary-packets", type=int, default=300)
    parser.add_argument("--no-primary-device", action="store_true")
    parser.add_argument("--threads", action="store_true")
    parser.add_argument("--cached", default="",
                        help="comma-separated contexts whose code goes in the cacheable region")
    parser.add_argument("--user", action="store_true", help="run every context in U mode under the MPU")
    parser.add_argument("--cacheable", action="store_true", help="data in the cacheable region, except for a primary kept off the bus")
    parser.add_argument("--debug", action="store_true",
                        help="four contexts for debug and interrupt traffic: a primary that holds slot 3, dense secondaries")
    parser.add_argument("--program-halts", action="store_true",
                        help="with --debug, the primary halts and resumes context 3 with stores to its DBG_CTRL")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()
    cached = {int(context) for context in args.cached.split(",") if context}
    if args.threads:
        text = thread_program(args.seed, args.packets, args.secondary_packets, not args.no_primary_device)
    else:
        text = program(args.seed, 4 if args.debug else args.contexts, args.packets, args.secondary_packets,
                       not args.no_primary_device, cached, args.user, args.cacheable, args.debug,
                       args.program_halts)
    with open(args.output, "w") as handle:
        handle.write(text)


if __name__ == "__main__":
    main()
