Instruction set
===============

Packets
-------

A packet is 128 bits at a 16-byte aligned address and holds four 32-bit
operations. The operation at byte offset 4k is at position k. Each position has
a kind, and an operation may only be placed at a position of its kind.

======== ========= =====================================================================
Position Kind      Operations
======== ========= =====================================================================
0, 1     ALU       OP and OP-IMM (RV32I), LUI, AUIPC, custom-0, custom-1
2        MAC       RV32M multiply, divide and remainder, custom-2
3        LS/branch loads, stores, LR.W, SC.W, branches, JAL, JALR, FENCE, FENCE.I,
                   CSR access, ECALL, EBREAK, MRET, WFI, custom-3
======== ========= =====================================================================

The canonical nop ``0x00000013`` (``addi x0, x0, 0``) marks an empty position.
Any other operation, including one that writes ``x0``, is a valid operation.
A packet of four canonical nops is passed over by the merge unit in one cycle.
It issues nothing, is not counted as retired and produces no retire event,
and execution continues with the next packet.

Every operation of a packet reads its sources as they were before the packet,
and all writes happen after all reads. The result of a packet is therefore the
same as executing its valid operations one after the other in position order,
provided no operation reads a register that an earlier position writes. The
hardware does not check that condition, and a packet that breaks it still reads
the old values.

A packet is illegal, and raises an illegal-instruction trap before any of its
operations takes effect, when any of these holds:

* an operation has an encoding that is not defined below,
* an operation is placed at a position of the wrong kind,
* two operations write the same register other than ``x0``.

Addresses and control transfers
-------------------------------

PC-relative operations use the address of the operation itself, which is the
packet address plus 4k. AUIPC at position 1 therefore adds its immediate to the
packet address plus 4. A branch or jump, always at position 3, computes its
target from the packet address plus 12. The link value written by JAL and JALR
is the address of the next packet (packet address plus 16).

A taken branch or jump to an address whose low four bits are not zero raises an
instruction-address-misaligned trap with ``mtval`` set to the target, and the
packet does not commit. A not-taken branch never traps. Packet addresses are
always 16-byte aligned.

Because every control transfer is at position 3 and the link value is the next
packet, RV32IM code rewritten with one operation per packet (nops elsewhere)
runs with the same results on a RISC-V implementation.

RV32IM subset
-------------

All of RV32I and RV32M is supported with its standard encodings and results,
with these exceptions and additions:

* FENCE orders the context's memory accesses (see the load/store rules in the
  design description). Its predecessor and successor fields are ignored.
* FENCE.I has no effect other than serializing the context, because the I-TCM
  is not written by the core.
* ECALL raises environment-call-from-M (cause 11) or from U (cause 8). EBREAK
  raises breakpoint (cause 3).
* MRET and WFI are supported. Other SYSTEM encodings with funct3 = 0 are
  illegal. MRET and WFI in U mode are illegal.
* LR.W and SC.W (opcode ``0x2F``, funct5 ``00010`` and ``00011``, funct3 ``010``)
  are supported on the D-TCM and the cacheable region, and raise a load or
  store access fault elsewhere. LR.W requires rs2 = 0. The aq and rl bits are
  ignored. SC.W writes 0 to rd on success and 1 on failure. Every other AMO is
  illegal.
* Compressed instructions are not supported.

Custom operations
-----------------

The custom set uses the four custom major opcodes. ``sat32(x)`` clamps x to
[-2^31, 2^31-1], and ``sat16(x)`` to [-2^15, 2^15-1]. All arithmetic below is
exact (unbounded) unless a width is given.

ALU operations, custom-0 (``0x0B``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

R-type. funct7 must be 0.

====== ====== ============================================================================
funct3 Name   Result in rd
====== ====== ============================================================================
000    SADD   sat32(rs1 + rs2), signed
001    SSUB   sat32(rs1 - rs2), signed
010    SADDH  each signed 16-bit half: sat16(rs1.h + rs2.h)
011    SSUBH  each signed 16-bit half: sat16(rs1.h - rs2.h)
100    SRAR   s = rs2[4:0]. s = 0 gives rs1, else (rs1 + 2^(s-1)) >> s, arithmetic
101    SLLS   s = rs2[4:0]. rs1 << s if it fits in signed 32 bits, else 0x7FFFFFFF
              for rs1 >= 0 and 0x80000000 for rs1 < 0
110    SAT16  sat16(rs1), sign-extended. The rs2 field must be 0
111    ABSS   \|rs1\|, with 0x80000000 giving 0x7FFFFFFF. The rs2 field must be 0
====== ====== ============================================================================

ALU immediate operations, custom-1 (``0x2B``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

I-type. imm[11:5] must be 0 and imm[4:0] is the shift s.

====== ====== ===========================================
funct3 Name   Result in rd
====== ====== ===========================================
100    SRARI  as SRAR with the immediate shift
101    SLLSI  as SLLS with the immediate shift
====== ====== ===========================================

Other funct3 values are illegal.

MAC operations, custom-2 (``0x5B``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

R-type. funct7[1:0] selects accumulator a (acc0 to acc3 of the context).
funct7[2] is SUB for DMAC and DMUL and HALF for ACCEXT. funct7[3] is UNS for
DMAC and DMUL. funct7[6:4] must be 0, and funct7[3:2] must be 0 where they have
no meaning. Accumulators are 40 bits and wrap modulo 2^40.

For DMAC and DMUL, p0 = rs1[15:0] x rs2[15:0] and p1 = rs1[31:16] x rs2[31:16],
with both operands signed (UNS = 0) or both unsigned (UNS = 1), and
sum = p0 + p1.

====== ====== ========================================================= ==========================
funct3 Name   Effect                                                    Field rules
====== ====== ========================================================= ==========================
000    DMAC   acc = acc + sum, or acc - sum when SUB                    rd = 0
001    DMUL   acc = sum, or -sum when SUB                               rd = 0
010    ACCCLR acc = 0                                                   rd = rs1 = rs2 = 0
011    ACCW   acc = rs1 sign-extended to 40 bits                        rd = rs2 = 0
100    ACCWH  acc[39:32] = rs1[7:0], acc[31:0] unchanged                rd = rs2 = 0
101    ACCR   rd = acc[31:0]                                            rs1 = rs2 = 0
110    ACCRH  rd = acc[39:32] sign-extended                             rs1 = rs2 = 0
111    ACCEXT rd = sat32(v), or sat16(v) sign-extended when HALF,       rs1 = 0, rs2 field is s
              with s the rs2 field and v = acc when s = 0, else
              (acc + 2^(s-1)) >> s, arithmetic
====== ====== ========================================================= ==========================

Thread and cache operations, custom-3 (``0x7B``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====== ======= =============================================== ==============================
funct3 Name    Operands                                        Field rules
====== ======= =============================================== ==============================
000    TCREATE rd = thread id, rs1 = entry, rs2 = argument,    funct7[6:4] = 0
               priority = funct7[3:0]
001    TJOIN   rs1 = thread id                                 rd = rs2 = 0, funct7 = 0
010    TEXIT   none                                            all fields 0
011    CMO     funct7 selects the operation, rs1 = address     rd = rs2 = 0
====== ======= =============================================== ==============================

======= ========== ========================================================
funct7  Name       Operation
======= ========== ========================================================
0       DCLEAN     clean the D-cache line holding rs1
1       DINVAL     invalidate the D-cache line holding rs1
2       DFLUSH     clean and invalidate the D-cache line holding rs1
4       DCLEANALL  clean the whole D-cache (rs1 = 0)
5       DINVALALL  invalidate the whole D-cache (rs1 = 0)
6       DFLUSHALL  clean and invalidate the whole D-cache (rs1 = 0)
8       IINVALALL  invalidate the whole I-cache (rs1 = 0)
======= ========== ========================================================

TCREATE, TJOIN and TEXIT are described with the thread scheduler in the design
description. A TCREATE whose entry is not 16-byte aligned raises an
instruction-address-misaligned trap with ``mtval`` set to the entry, and no
thread is made. The thread operations are legal in U mode.

The cache maintenance operations by address are checked by the MPU as stores.
The whole-cache operations and IINVALALL are illegal in U mode.

Serializing operations
----------------------

CSR access, ECALL, EBREAK, MRET, WFI, FENCE, FENCE.I, LR.W, SC.W and the
custom-3 operations serialize their context. Their packet issues only when no
older packet of the context is in flight, and no younger packet of the context
issues until it has committed. This costs cycles but has no effect on results.

Registers and CSRs
------------------

Each context has 31 general registers (``x0`` reads as zero), four 40-bit
accumulators, and the CSRs below. Every CSR resets to 0 unless the table says
otherwise. A CSR number not in the table is illegal.

====== ========= ====== ========================================================================
Number Name      Access Content
====== ========= ====== ========================================================================
0x300  mstatus   M RW   MIE (bit 3), MPIE (bit 7), MPP (bits 12:11). Other bits read 0
0x301  misa      M RO   0x40001100 (RV32IM)
0x304  mie       M RW   bit 11 external interrupts, bit 16 scheduler, bit 17 bus write error
0x305  mtvec     M RW   bits 31:4 base, bits 1:0 mode (0 direct, 1 vectored, 2 and 3 read 0)
0x340  mscratch  M RW
0x341  mepc      M RW   bits 3:0 read 0
0x342  mcause    M RW
0x343  mtval     M RW
0x344  mip       M RO   pending bits in the positions of mie, independent of mie and MIE
0xB00  mcycle    M RW   cycles, low word (0xB80 high word)
0xB02  minstret  M RW   retired packets of the context, low word (0xB82 high word)
0xC00  cycle     U RO   shadow of mcycle (0xC80 high word)
0xC02  instret   U RO   shadow of minstret (0xC82 high word)
0xF14  mhartid   M RO   context number
0x7C0  prio      M RW   bits 3:0, base priority of the thread
0x7C1  primary   M RW   bits 1:0, the primary-select register shared by all contexts
0x7C2  level     M RW   bits 3:0 current interrupt level, bits 7:4 previous level
0x7D0  mpuaddr0  M RW   region 0 base, bits 31:5 (bits 4:0 read 0), 0x7D1 to 0x7DF regions 1 to 15
0x7E0  mpucfg0   M RW   region 0 limit and permissions, 0x7E1 to 0x7EF regions 1 to 15
0xFC0  tid       M RO   thread identifier (1 for the boot thread, 0 for a free context)
====== ========= ====== ========================================================================

In U mode only ``cycle``, ``instret`` and their high words can be read. A write
to a read-only CSR is illegal, except CSRRS and CSRRC with rs1 = ``x0`` or a
zero immediate, which do not write. A CSR write takes effect when its packet
commits. A write to ``mcycle`` or ``minstret`` replaces the increment of its
own cycle, so the packet that writes ``minstret`` is not counted. ``MPP`` holds
only M (11) and U (00), and a write of any other value is stored as U.

Traps
-----

A trap is taken at packet granularity. The packet that traps writes nothing,
``mepc`` receives its address, and fetch continues at the vector.

===== ============================================= ==============================
Cause Event                                         mtval
===== ============================================= ==============================
0     taken control transfer to a misaligned target the target
1     fetch outside the I-TCM or the cacheable      the packet address
      region, MPU execute fault, fetch bus error
2     illegal packet                                0
3     EBREAK                                        0
4     misaligned load, LR.W                         the address
5     load access fault, MPU read fault on a load   the address
      or LR.W, load bus error
6     misaligned store, SC.W                        the address
7     store access fault, MPU write fault on a      the address
      store, SC.W or CMO by address
8     ECALL from U mode                             0
11    ECALL from M mode                             0
===== ============================================= ==============================

Misalignment is checked before the access fault. On entry ``mstatus.MPIE``
takes ``MIE``, ``MIE`` is cleared, ``MPP`` takes the privilege, and the context
enters M mode. MRET restores the privilege from ``MPP``, sets ``MIE`` from
``MPIE``, sets ``MPIE`` and sets ``MPP`` to U, and continues at ``mepc``.

Memory protection
-----------------

Each context has 16 regions. Region n is described by ``mpuaddr<n>`` and
``mpucfg<n>``, both in granules of 32 bytes.

============ ====== =============================================================
CSR          Bits   Content
============ ====== =============================================================
mpuaddr<n>   31:5   first granule of the region (base address bits 31:5)
mpucfg<n>    31:5   last granule of the region, included (limit address bits 31:5)
mpucfg<n>    0      R, loads and LR.W allowed
mpucfg<n>    1      W, stores, SC.W and CMOs by address allowed
mpucfg<n>    2      X, fetch allowed
mpucfg<n>    3      EN, region enabled
mpucfg<n>    4      L, region locked. It binds M mode, and writes to both of its
                    CSRs are ignored until reset
============ ====== =============================================================

Region n matches an address when it is enabled and the address bits 31:5 lie
between its base and its limit, both included. The lowest-numbered matching
region decides the access. In U mode an access that matches no region faults.
In M mode only locked regions take part. The lowest-numbered matching locked
region decides, and an access that matches no locked region is allowed.
Fetch is checked once per packet, and loads and stores once per operation,
because an aligned access never crosses a granule.
Misalignment is checked before the MPU. Every region resets to disabled and
unlocked, so U mode can reach nothing until regions are set up.

A write to an MPU CSR serializes its context like every CSR write, so the next
packet and its fetch are checked against the new regions. DMA and debug
memory accesses are not checked.

Interrupts
----------

An interrupt has ``mcause`` = 0x80000000 + code and ``mtval`` = 0. Source n of the interrupt
controller has code 16 + n. The scheduler local interrupt has code 80 and the
bus-write-error local interrupt code 81. In direct mode every trap and
interrupt goes to the ``mtvec`` base. In vectored mode an interrupt goes to
base + 64 x code, four packets per vector, and an exception goes to the base.

An interrupt is taken by a context when the context is running, its
``mstatus.MIE`` is set (or it is in U mode), and the ``mie`` bit of the
interrupt is set. It is taken at a packet boundary, and ``mepc`` holds the
oldest packet of the context that has not committed. An interrupt entry also
sets the previous level in ``level`` to the current level and the current
level to the source priority (a local interrupt keeps the current level).
Exception entry leaves ``level`` alone. MRET always sets the current level to
the previous one and leaves the previous level as it is, so a handler that
can take an exception saves and restores ``level`` together with ``mepc``.
Local interrupts are taken ahead of the controller's sources. An external
interrupt is pending for a context (``mip`` bit 11) when the controller has an
enabled source routed to it above its threshold and current level.

A context that executes WFI commits the WFI packet and sleeps. It wakes when an
interrupt for it becomes pending, whether or not interrupts are enabled. If the
interrupt can be taken it is entered at once with ``mepc`` at the packet after
the WFI, otherwise execution continues with that packet.
