Interface
=========

The complex has one clock (``clk``) and one synchronous active-low reset
(``rst_n``). Every input is sampled and every output is driven on the rising
edge of ``clk``. The reset is also the reset of the three bus ports, so the SoC
asserts it together with the reset of the interconnect they attach to.

Ports
-----

=================== ====== ===== ==================================================================
Port                Dir    Width Description
=================== ====== ===== ==================================================================
``clk``             in     1     clock, 400 MHz target
``rst_n``           in     1     synchronous reset, active low
``boot_addr``       in     32    first packet of context 0, 16-byte aligned, held stable in reset
``boot_run``        in     1     1: context 0 runs from ``boot_addr`` after reset. 0: it stays
                                 halted until resumed over APB
``irq_src``         in     64    interrupt sources, synchronous to ``clk``
``m_axi_*``         both         AXI4 master, 128-bit data, 3-bit ID, 32-bit address
``s_axi_*``         both         AXI4 slave, 64-bit data, 4-bit ID, 32-bit address
``s_apb_*``         both         APB slave (APB4 with ``pstrb``), 16-bit address, 32-bit data
``ecc_corrected``   out    1     high while ``ECC_STATUS`` bit 0 or bit 2 is set
``ecc_uncorrected`` out    1     high while ``ECC_STATUS`` bit 1 or bit 3 is set
=================== ====== ===== ==================================================================

The AXI master carries all five channels with ``awid``, ``awaddr``, ``awlen``,
``awsize``, ``awburst``, ``awlock``, ``awcache``, ``awprot``, ``wdata``,
``wstrb``, ``wlast``, ``bid``, ``bresp`` and the same read signals. The AXI
slave has no lock, cache or prot inputs. The APB slave has ``psel``,
``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``, ``pready``,
``prdata`` and ``pslverr``.

Memory map
----------

================= ================= ======= ===========================================================
Region            Base              Size    Reached by
================= ================= ======= ===========================================================
I-TCM             ``0x0000_0000``   64 KB   fetch and the AXI slave. A core load or store faults
D-TCM             ``0x0002_0000``   128 KB  core loads and stores and the AXI slave
System registers  ``0x0004_0000``   64 KB   core loads and stores (device accesses) and APB
Device            ``0x4000_0000``   1 GB    core loads and stores, uncached, through the AXI master
Cacheable         ``0x8000_0000``   2 GB    fetch through the I-cache, core loads and stores through the D-cache
================= ================= ======= ===========================================================

Every other address raises an access fault. The AXI slave uses the same
offsets for the two TCMs and answers DECERR elsewhere. APB offsets are the
system register offsets below.

AXI4 master
-----------

Device accesses are single-beat INCR bursts (``awlen`` and ``arlen`` 0) of 1,
2 or 4 bytes, with the size in ``awsize`` or ``arsize`` and the data on the
byte lanes of the address. Cache line reads and D-cache write-backs are INCR
bursts of four 16-byte beats (``arlen`` or ``awlen`` 3, size 4) from the
64-byte aligned line address, and a write-back has every strobe set.
``awcache``, ``arcache``, the prot and lock signals are 0.

==== ====================================================================
ID   Use
==== ====================================================================
0-3  reads: D-cache line refills, ID n for MSHR n
4-5  reads: I-cache line fills, ID 4 + n for fill slot n
6    reads: device reads of the primary context, in order
7    reads: device reads of the secondary contexts and of debug, in order
0    writes: device writes of every context, in order
4-7  writes: D-cache write-backs, ID 4 + n for write-back tag n
==== ====================================================================

Read IDs 0 to 5 carry at most one line each, and IDs 6 and 7 up to four device
reads each, so all eight read IDs can be outstanding at once. The master takes
every R and B beat in the cycle it is offered (``rready`` and ``bready`` are 1
outside reset). Responses of different IDs may return in any order, and the
beats of line reads with different IDs may interleave. Up to four device
writes are outstanding, and a write-back may be outstanding together with them
and with other write-backs. Write data follows the order of the write
addresses, and write responses are matched by ID.

The primary's device read has the first claim on the read address channel.
The D-cache, the I-cache and the secondary device reads take turns for the
rest, in that order, starting after the last one served. A request presented
on ``arvalid`` stays unchanged until it is accepted, so a primary read can
wait behind one read already presented. It also waits one cycle while a
secondary device read is handed from the load/store unit to the master. Device writes go before write-backs,
except that a write-back waiting while a device write is accepted goes next.
A read response of SLVERR or DECERR gives a device load a precise
load-access-fault trap (cause 5) and an I-cache fill a fetch bus error. A
write response of SLVERR or DECERR to a device write sets the context's bit
in ``BUSERR``, records the address in ``BUSERR_ADDR`` and raises the
bus-error local interrupt of that context while the bit is set.

A store other than SC.W to a cacheable line whose refill ends with an error is
dropped, and a write-back answered with an error loses the line's data. Both
are reported like a device write error. A dropped store is charged to its own
context with its address. A failed write-back is charged with its line address
to the context whose cache maintenance operation started it, or, for a victim,
to the context whose miss evicted the line. Every error is reported exactly
once, one per cycle, with a device write error first in its cycle, and errors
that meet wait for their turn. Every context's bit is therefore set however
many errors arrive together, and ``BUSERR_ADDR`` holds the address of the last
error reported. The dropped stores of one context are reported in program
order, so when several of them are dropped ``BUSERR_ADDR`` holds the youngest
one's address unless another error is reported after it. The order of the
reports of different contexts is free. A dropped store leaves its store buffer
only when it is reported, so the context's bit is set before its FENCE
completes.

A device load is sent only when it is the oldest operation of its context,
the context's store buffer holds no device or system-register store and every
device write of the context has its response. Once ``arvalid`` is asserted for
a device read, the read completes and its packet commits, even if an
interrupt or halt arrives. Device stores of one context reach the bus in
program order. A system-register store takes effect when it drains, which can
be before an earlier device store of its context is on the bus. FENCE between
them orders them. Device accesses of different contexts are not ordered with
each other, except through FENCE.

The D-cache does not send the read of a line while a write-back of that line
is unanswered.

Loads, stores, SC.W and CMOs of different contexts that meet on one cacheable
line are served in the order in which they reach the D-cache port, one per
cycle, and a store is visible to other contexts from the cycle its word is
written into the cache. Which of two contexts reaches the port first is not
specified. A store or SC.W of one context that writes a granule clears the
other contexts' reservations on that granule. The AXI slave does not reach the
cacheable region, and debug memory accesses to it go to AXI without looking
into the D-cache, so the host cleans the D-cache before it reads, and
invalidates it after it writes, memory that a context caches.

AXI4 slave
----------

The slave gives the SoC's DMA access to both TCMs. It accepts INCR, WRAP and
FIXED bursts of 1 to 256 beats, narrow transfers and any write strobe. A
burst whose size is wider than the bus (``awsize`` or ``arsize`` above 3) is
carried out as size 3, eight bytes a beat. In the I-TCM every beat, of any
size, is one access to the lane pair at its aligned 8-byte address, and a
write beat with all eight strobes set writes the pair whole. In the D-TCM a
beat is one or two 32-bit word accesses. An access whose strobes are all zero
is skipped, and every other partial write is a read-modify-write of its word
or pair. Writes into the I-TCM recompute the valid bit stored beside each
operation. One read burst and one write burst are in progress at a time.

================================================ =====================================
Case                                             Response
================================================ =====================================
Read beat from a word or lane pair with an       SLVERR on that beat, data undefined
uncorrectable error (either word of a 64-bit
D-TCM beat)
Write burst in which a partial write read an     SLVERR write response. That word or
uncorrectable word or pair                       pair is left as it is, and the other
                                                 writes of the burst take effect
Address outside both TCM ranges                  DECERR, for a write after all of the
                                                 burst's W beats have been taken
Every other beat or burst                        OKAY
================================================ =====================================

Each TCM answers the slave's accesses in the order it took them, and the slave
keeps at most four accesses open in each TCM. With its bank free, the D-TCM
takes one word in every cycle and answers a read or a full-word write two
cycles later, so a burst to free D-TCM banks moves one word per cycle. A read
answer carries the corrected word, decoded beside the read path in the same
cycle. A partial-word write is answered four cycles after it is taken: its
read, one cycle to correct, merge and encode, and its write. The I-TCM answers
a pair access three or more cycles after it takes it and takes one in every
cycle while its banks are free, so a read burst to free I-TCM banks moves one
beat per cycle while ``s_axi_rready`` is high. Read beats leave in the
order of their bursts, whichever TCM or DECERR they come from, so the first
access of a burst to one TCM waits until the other TCM has answered every read
of the bursts before it. The write response of a burst leaves only once its
TCM has answered every write of the burst.

The TCM banks serve the DMA after the primary. In each D-TCM bank the
primary's load, its retried load and then its store drain or SC.W write come
first, and never wait for DMA, a secondary or a scrub. DMA comes next when its
turn bit is set or no secondary wants the bank, and the turn passes to the
loser whenever DMA and a secondary compete, so in the cycles the primary leaves
free DMA loses at most once in a row to the secondaries. Secondary drains and
secondary loads take turns in the same way among themselves, round-robin over
the contexts. The scrub takes DMA's place, turn included, in a cycle in which
DMA does not want the bank. It never takes a cycle that DMA wants, and DMA
traffic to its bank holds it off.

A partial-word drain or DMA write reads its word, and writes it two or more
cycles later from a register that holds the corrected, merged and encoded word.
The next partial write of the same drain or of DMA reads only after the earlier
one has written. A partial write whose word another drain, DMA or the walk
writes between its read and its write starts again from its read. A scrub
restarts nothing. A secondary partial drain does not read a word while another
drain holds a read of it. In the cycle after the primary's read no other drain and no
DMA writes that word, so the primary's partial drain is never restarted and writes
in the first cycle at least two cycles after its read that its own loads leave
free. A secondary read-modify-write that DMA has restarted once keeps DMA off
its word in the cycle after its next read, and its write then goes ahead of a
DMA access to the same word, after the primary's accesses. DMA therefore
restarts a secondary read-modify-write at most once, and a DMA access loses at
most three times in a row in the cycles the primary leaves free. A store drain
of another context that writes the word restarts a read-modify-write as often
as that context writes it. A partial write whose read is uncorrectable ends
two cycles after the read without using the bank. A secondary load that loses
its bank is retried from WB. While the walk runs no D-TCM access gets a bank,
the primary's included, and the DMA port takes at most two accesses.

In the I-TCM DMA takes a bank in a cycle in
which neither fetch port uses it. A primary that fetches from one I-TCM bank
in every cycle, as a loop of a single packet does, holds off DMA to that bank
for as long as it runs, because the primary's timing never depends on DMA.
Software parks such a context in WFI instead of a one-packet loop.

APB slave
---------

The APB slave reaches the system register block. An access to an unmapped
offset, or a write to a read-only register, completes with ``pslverr``. The
block may insert wait states with ``pready``, because core accesses to the
system registers are served first. Byte strobes are honoured on writable
registers. A read of a write-only register returns 0.

A write of 1 to an ``ECC_WALK`` bit while any context is running, sleeping in
a join or waiting in WFI also completes with ``pslverr``, and no walk starts.
While a walk of either TCM runs, a ``DBG_CTRL`` write that resumes or steps a
context (bit 0 clear, bit 1 or 2 set) and a ``PRIMARY`` write hold ``pready``
low until the walk has ended, and they take effect after it. Every other APB
access, a halt request included, goes ahead. A core write of ``PRIMARY`` is
never held and takes effect at once. No context runs during a walk, so such
a write can only come from a store that its context issued before it halted
and that drains during the walk.

System registers
----------------

Offsets are from ``0x0004_0000`` for core accesses and from 0 for APB.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x0000
     - ``ID``
     - RO
     - 0x444B0100
     - block identifier
   * - 0x0004
     - ``PRIMARY``
     - RW
     - 0
     - bits 1:0 primary-select register
   * - 0x0008
     - ``BUSERR``
     - W1C
     - 0
     - bit c: a device write, a dropped cacheable store or a failed write-back
       of context c
   * - 0x000C
     - ``BUSERR_ADDR``
     - RO
     - 0
     - address of the last error reported
   * - 0x0010
     - ``CTX_STATE``
     - RO
     - see text
     - bits 4c+2:4c state of context c
   * - 0x0014
     - ``RQ_COUNT``
     - RO
     - 0
     - entries in the ready queue
   * - 0x0018
     - ``CTX_TID``
     - RO
     - 0x1
     - bits 8c+7:8c thread identifier of context c, 0 for a free context
   * - 0x0100
     - ``CNT_CTRL``
     - RW
     - 1
     - bit 0 counters enabled, bit 1 write 1 to clear all
   * - 0x0108
     - ``CNT_CYCLE_LO``
     - RO
     - 0
     - cycle counter, low word
   * - 0x010C
     - ``CNT_CYCLE_HI``
     - RO
     - 0
     - cycle counter, high word
   * - 0x0110+4s
     - ``CNT_ISSUE[s]``
     - RO
     - 0
     - operations issued on slot s
   * - 0x0120+4c
     - ``CNT_RETPKT[c]``
     - RO
     - 0
     - packets retired by context c
   * - 0x0130+4c
     - ``CNT_RETOP[c]``
     - RO
     - 0
     - operations retired by context c
   * - 0x0140
     - ``CNT_PSTALL``
     - RO
     - 0
     - cycles the primary had a packet but did not issue it
   * - 0x0200
     - ``ECC_CTRL``
     - RW
     - 0x3
     - bit 0 D-TCM checking on, bit 1 I-TCM checking on
   * - 0x0204
     - ``ECC_STATUS``
     - W1C
     - 0
     - bit 0 D-TCM error corrected, bit 1 D-TCM uncorrectable error, bit 2
       I-TCM error corrected, bit 3 I-TCM uncorrectable error
   * - 0x0208
     - ``ECC_DTCM_ADDR``
     - RO
     - 0
     - address of the D-TCM word of the last error reported
   * - 0x020C
     - ``ECC_ITCM_ADDR``
     - RO
     - 0
     - address of the I-TCM lane pair of the last error reported, bits 2:0 read 0
   * - 0x0210
     - ``ECC_DTCM_COUNT``
     - RW
     - 0
     - bits 15:0 D-TCM codewords corrected, saturating at 0xFFFF
   * - 0x0214
     - ``ECC_ITCM_COUNT``
     - RW
     - 0
     - bits 15:0 I-TCM codewords corrected, saturating at 0xFFFF
   * - 0x0218
     - ``ECC_INJECT``
     - RW
     - 0
     - bit 0 arm an injection into the D-TCM, bit 1 into the I-TCM, bit 4 the
       D-TCM injection flips two bits, bit 5 the I-TCM injection flips two bits
   * - 0x021C
     - ``ECC_WALK``
     - RW
     - 0
     - write 1 to bit 0 to start the D-TCM walk, to bit 1 to start the I-TCM
       walk. Reads give bit 0 D-TCM walk running, bit 1 I-TCM walk running
   * - 0x1000+4n
     - ``INTC_CFG[n]``
     - RW
     - 0
     - source n: bits 3:0 priority (0 off), bit 4 edge, bit 5 enable, bits 9:8 target context
   * - 0x1100
     - ``INTC_PEND_LO``
     - W1C
     - 0
     - pending sources 31:0 (W1C clears edge sources)
   * - 0x1104
     - ``INTC_PEND_HI``
     - W1C
     - 0
     - pending sources 63:32
   * - 0x1110+4c
     - ``INTC_THRESH[c]``
     - RW
     - 0
     - bits 3:0 threshold of context c
   * - 0x1120
     - ``INTC_LEVEL_LO``
     - RO
     - 0
     - sampled source levels 31:0
   * - 0x1124
     - ``INTC_LEVEL_HI``
     - RO
     - 0
     - sampled source levels 63:32
   * - 0x2000+256c
     - ``DBG_CTRL[c]``
     - WO
     - 0
     - bit 0 halt, bit 1 resume, bit 2 step one packet (of a halted context)
   * - 0x2004+256c
     - ``DBG_STATUS[c]``
     - RO
     - see text
     - bit 0 halted and quiet, bits 6:4 state
   * - 0x2008+256c
     - ``DBG_PC[c]``
     - RW
     - 0
     - PC of the context, writable while halted
   * - 0x200C+256c
     - ``DBG_CAUSE[c]``
     - RO
     - 0
     - cause of the last halt, one bit set: bit 0 request, bit 1 boot, bit 2 step,
       bit 3 breakpoint, bit 4 watchpoint, bit 5 EBREAK
   * - 0x2010+256c
     - ``DBG_SEL[c]``
     - RW
     - 0
     - bits 15:0 item of a halted context: 0 to 31 register x0 to x31, 0x20+2a
       bits 31:0 and 0x21+2a bits 39:32 of accumulator a, 0x1000+n CSR n
   * - 0x2014+256c
     - ``DBG_DATA[c]``
     - RW
     - 0
     - the item named by ``DBG_SEL[c]``. Writes to x0 and to read-only CSRs
       are ignored, and MPU lock rules apply
   * - 0x2018+256c
     - ``DBG_CFG[c]``
     - RW
     - 0
     - bit 0 EBREAK halts the context, bit 1 interrupts are taken during a step
   * - 0x2400+8i
     - ``BP_ADDR[i]``
     - RW
     - 0
     - breakpoint i (0 to 3), packet address, bits 3:0 read 0
   * - 0x2404+8i
     - ``BP_CTRL[i]``
     - RW
     - 0
     - bits 3:0 context mask, 0 disables the breakpoint
   * - 0x2420+8j
     - ``WP_ADDR[j]``
     - RW
     - 0
     - watchpoint j (0 or 1), data word address, bits 1:0 read 0
   * - 0x2424+8j
     - ``WP_CTRL[j]``
     - RW
     - 0
     - bits 3:0 context mask, bit 8 loads, bit 9 stores
   * - 0x2440
     - ``DBG_MEM_ADDR``
     - RW
     - 0
     - word address of a debug memory access, bits 1:0 read 0
   * - 0x2444
     - ``DBG_MEM_DATA``
     - RW
     - 0
     - a read returns the word at ``DBG_MEM_ADDR``, a write stores to it with
       ``pstrb`` as byte enables. The access holds ``pready`` low until the
       word has been read, or written into memory, and ends with ``pslverr``
       for the system-register region, an unmapped address, an AXI error
       response, or an uncorrectable error found by a read or by the read of
       a partial write in a TCM. Such a write leaves the word or lane pair as
       it is. A write with every ``pstrb`` bit set writes a D-TCM word whole,
       and every write into the I-TCM is a read-modify-write of its lane pair

The context states are 0 free, 1 running, 2 sleeping in a join, 3 waiting in
WFI and 4 halted. After reset context 0 is running, or halted with ``DBG_PC``
at ``boot_addr`` when ``boot_run`` is 0, and the other contexts are free.
``DBG_STATUS`` of context 0 then reads 0x10, or 0x41 when it is halted, and
that of the other contexts 0. The counters wrap.

A halt request to a free context halts it at once. The host starts a context
by halting it, writing ``DBG_PC`` and resuming it. A write to ``DBG_PC`` of a
context that is not halted is ignored. A step of a context that is not halted,
or a ``DBG_SEL`` or ``DBG_DATA`` access to a context that is not halted and
quiet (``DBG_STATUS`` bit 0), completes with ``pslverr``.

A core load from an unmapped system register offset raises a load access
fault. A core store to an unmapped or read-only system register is ignored.
Core loads and stores of one or two bytes read or write the addressed bytes
of a register.

``ECC_DTCM_ADDR`` and ``ECC_ITCM_ADDR`` hold the address of the word or lane
pair in the core's address map (a D-TCM address is ``0x0002_0000`` or above).
A write of a count register sets its value, and a correction reported in the
same cycle is not added to it. A report in the cycle in which a write clears
its ``ECC_STATUS`` bit leaves the bit set, as an error does for ``BUSERR``. An
``ECC_INJECT`` write in the cycle in which the TCM takes the earlier injection
keeps the arm bits written.

TCM error checking
------------------

Both TCMs store every codeword with SECDED check bits. Every single-bit error
of a codeword is corrected and every double-bit error is detected. The I-cache
and the D-cache have no error checking.

========= ================================================= ===============
TCM       Codeword                                          Code
========= ================================================= ===============
D-TCM     one word, 32 data bits and 7 check bits           Hsiao (39,32)
I-TCM     one lane pair of a packet (slots 0 and 1, or      Hsiao (74,66)
          slots 2 and 3), two operations with their valid
          bits and 8 check bits
========= ================================================= ===============

Check bit j is the XOR of the data bits whose column in the H-matrix has bit
j set, and the column of check bit j itself has only bit j set. In the
(39,32) code, data bit i has the column with the i-th smallest 7-bit value
of weight 3 (7, 11, 13, 14, 19 and so on). In the (74,66) code, data bits 0
to 55 have the 8-bit values of weight 3 in increasing order, and data bits 56
to 65 the ten smallest 8-bit values of weight 5. The syndrome is the stored
check bits XOR the check bits of the stored data. A syndrome equal to a column
names the bit in error, and any other nonzero syndrome is uncorrectable.

============= ===================================================================
Codeword bits Content
============= ===================================================================
D-TCM 31:0    data
D-TCM 38:32   check bits
I-TCM 31:0    operation of the lower lane (slot 0 or 2)
I-TCM 32      its valid bit
I-TCM 64:33   operation of the upper lane (slot 1 or 3)
I-TCM 65      its valid bit
I-TCM 73:66   check bits
============= ===================================================================

The address is not part of either code. The I-TCM lane pair at byte offset 0
of a packet holds slots 0 and 1, the one at offset 8 slots 2 and 3, so an
aligned 64-bit AXI beat covers exactly one codeword.

Initialization
~~~~~~~~~~~~~~

TCM contents after power-up are undefined, and a partial write must merge into
a valid codeword. A word must therefore be written whole before it is read or
partly written. Whole writes are a D-TCM word written by a full-word DMA
write, a debug write with every ``pstrb`` bit set, SW or a successful SC.W,
and an I-TCM lane pair written by a 64-bit AXI beat with every strobe set.
Alternatively the host starts the walk of a TCM through ``ECC_WALK`` before it
loads it. A partial write into a word never written reads random check bits
and is reported as the error table below says. Check bits are written also
while checking is off, so checking can be turned on at any time.

The walk writes every row of every bank of its TCM in 2048 cycles: zero words
in the D-TCM, and packets of four canonical nops with clear valid bits in the
I-TCM. A write of 1 to an ``ECC_WALK`` bit starts the walk only while every
context is free or halted. Otherwise the write completes with ``pslverr`` and
no walk starts. A start of a walk that is already running is ignored. While a
walk runs, DMA, debug memory accesses and store drains to that TCM wait, and a
``DBG_CTRL`` resume or step, or a ``PRIMARY`` write, from APB holds ``pready``
low until the walk has ended. A reset ends a walk at once and leaves the rows
not yet written as they were.

Reads with an error
~~~~~~~~~~~~~~~~~~~

With checking on, every read decodes its codeword. The outcome depends on the
reader.

=============================== ============================================ ============================================
Reader                          Correctable error                            Uncorrectable error
=============================== ============================================ ============================================
Core load or LR.W from the      The packet does not commit at its first      Load access fault (cause 5) on the packet,
D-TCM, first try or retry, with try. It waits at WB as a load that lost its  ``mtval`` the load address
at least one byte not           bank does, the context's younger operations
forwarded from the store        are flushed, and the load completes with the
buffer                          corrected word
Core load whose bytes all come  The load takes the forwarded bytes and       The load takes the forwarded bytes and
from its store buffer           neither waits nor faults                     neither waits nor faults
Fetch from the I-TCM, port P or The packet enters the packet buffer with the The packet takes an instruction access fault
port S                          corrected pair two cycles later than an      (cause 1) when it reaches WB, as a fetch bus
                                error-free fetch would. Port P never waits   error does
                                for a correction of port S
Read of a partial store drain   The merge uses the corrected word            The store is dropped and the word is left as
                                                                             it is. The drop is reported as a dropped
                                                                             cacheable store is, by the context's
                                                                             ``BUSERR`` bit, ``BUSERR_ADDR`` and the
                                                                             bus-error local interrupt
AXI read                        The beat carries the corrected data          The beat has SLVERR
Read of a partial AXI write     The merge uses the corrected word or pair    The word or pair is left as it is and the
                                                                             burst's write response is SLVERR
Debug memory read, or the read  Corrected data                               The access ends with ``pslverr``, and a
of a debug write                                                             debug write is not done
=============================== ============================================ ============================================

An LR.W whose first read needs correction sets its reservation when its
retried read completes, so a store to the granule that lands before the retry
clears nothing. An AXI read beat of the I-TCM has SLVERR when either of its
words is in an uncorrectable pair. With checking off, data is used as read,
nothing is reported and no scrub is loaded.

Every read that finds an error reports it, including a read whose packet is
later flushed, a fetch ahead of the context's path, and a load whose bytes all
come from the store buffer. A report sets the status bit of its TCM and kind
in ``ECC_STATUS`` and writes the address register of its TCM, except that an
uncorrectable error's address is kept until ``ECC_STATUS`` bit 1 (D-TCM) or
bit 3 (I-TCM) is cleared. A corrected codeword adds one to the TCM's count.
When several codewords of one TCM report in one cycle, the count adds all the
corrected ones, and the address register takes an uncorrectable one if there
is one, otherwise any one of them. The outputs ``ecc_corrected`` and
``ecc_uncorrected`` follow the status bits.

Scrub
~~~~~

Each TCM has one scrub register. A correctable error found by any reader loads
it, when it is empty, with the address and the corrected value of the word or
lane pair, and the scrub writes that value back through the TCM's
arbitration at the DMA's rank. Any other write that reaches the word or pair
between the read and the scrub's write cancels the scrub. A scrub is not a
store: it clears no reservation, restarts no read-modify-write and does not
take an injection. While the register is full, a further correctable error is
corrected for its reader and counted, but not written back.

Read-modify-write order
~~~~~~~~~~~~~~~~~~~~~~~

A partial write (a byte or halfword store drain, a narrow DMA write, a debug
write) reads its word or pair, corrects it, merges and encodes, and writes it
at least two cycles after its read. Its write is always based on a read made
after every earlier write to that word or pair. The next partial write of the
same requester reads only after the earlier one has written, and a partial
write restarts from its read when any other write, a scrub excepted, reaches
its word or pair between its read and its write.

Injection
~~~~~~~~~

A set arm bit in ``ECC_INJECT`` makes the next write to its TCM invert codeword
bit 0, or bits 0 and 1 when its double bit is set, after encoding. Those are
data bits 0 and 1 of the D-TCM word, and bits 0 and 1 of the operation in the
lower lane of the I-TCM pair. The write that takes the injection clears the
arm bit. Scrubs and the walk never take it. In the D-TCM the first store
drain, SC.W, DMA or debug write that reaches a bank after the arm bit is set
takes it, and of several in one cycle the one in the lowest-numbered bank. In
the I-TCM it is the next DMA or debug write.

Isolation
~~~~~~~~~

Scrubs, corrections and the walk never delay the primary's accesses. An error
in the primary's own fetch or load delays the primary, so the timing-isolation
target applies to runs in which the primary's own reads find no error.

Interrupt sources
-----------------

``irq_src`` is sampled every cycle. A level source is pending while its
sampled level is 1. An edge source becomes pending on a rising edge and stays
pending until its entry is taken or software clears it through
``INTC_PEND_LO`` or ``INTC_PEND_HI``. The pending bit of an edge source is cleared in the cycle in
which the entry for it is taken, the cycle in which fetch is redirected to the
vector, and an edge sampled in that cycle or later makes it pending again. An
entry that waits for a device read of its context therefore merges every edge
that arrives during the wait. For each context the controller presents
the enabled pending source routed to it with the highest priority above the
context's threshold and above its current level, the lowest source number
winning among equal priorities. The latency from the cycle in which a source
is sampled to the issue of the handler's first packet is at most 14 cycles on
the primary and 20 on a sleeping secondary, with the handler in the I-TCM. The
local interrupts (bus error, scheduler) are entered and given slots in the
same way, and their latency counts from the cycle in which the local request
rises.

Reset
-----

While ``rst_n`` is low every output valid and ready is 0, ``s_apb_pready`` is
0, and no transfer is accepted on any port. The first transfer is accepted in
the cycle after ``rst_n`` rises. Reset clears the caches' and predictors'
state, the store buffers, the counters and every register above. TCM contents
are not changed by reset.

Requests that meet
------------------

======================================================== =========================================================
Case                                                     Outcome
======================================================== =========================================================
Core store drain and DMA write to one D-TCM word         Both take effect in the order in which they reach the
                                                         bank. A read-modify-write of either one that another
                                                         writer overtakes is restarted, so no byte is lost
Core load and DMA write to one D-TCM word                the load returns the old or the new word, never a mix
DMA write to an I-TCM packet that is being fetched       the fetch returns the old or the new word of each lane.
                                                         Software must not write code that a context can run
Stores of two contexts to one address                    they reach memory in the order in which their store
                                                         buffers drain, which is free
Store of one context and load of another                 the load sees the store once it has drained
APB and core access to one system register in one cycle  the core access is served first
Debug halt and an interrupt for one context              the interrupt entry is taken first if it is due at the
                                                         same boundary, and the halt stops at the handler
Breakpoint write and a matching packet of a context in   a packet that has not issued when the write completes
its mask                                                 halts before it commits, with cause breakpoint. One
                                                         that has issued is not stopped
LR.W reservation and a DMA or other-context store or     the store clears the reservation, and SC.W fails
SC.W written to its granule in or after the cycle of
the LR.W's read
LR.W reservation and a trap entry, MRET, thread start    the reservation is cleared, and the next SC.W of the
or debug PC write of its context                         context fails unless an LR.W comes first
A write by DMA, the D-cache or another bus master to     fetch keeps returning the old packet until the line is
cacheable code that the I-cache holds                    replaced or invalidated. Software that writes code
                                                         cleans the D-cache lines it wrote, waits for their
                                                         write-backs with FENCE, and then runs IINVALALL or
                                                         FENCE.I before the code is fetched
IINVALALL or FENCE.I while I-cache fills are in flight   the fills complete on the bus but leave their lines
                                                         invalid, and their contexts fetch again
Two contexts miss on one line                            the second joins the fill of the first, and both are
                                                         released when it ends
======================================================== =========================================================
