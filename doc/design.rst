Design
======

Dunkeld-DSP is a core complex in which four hardware contexts share one
four-slot VLIW pipeline. One context holds the primary role and issues each of
its packets whole, in the cycle its operands are ready. The other running
contexts are secondaries. Their operations fill the slots that the primary
leaves empty, possibly spread over several cycles, and the next secondary
packet is seen only once all of the current one has issued. The merging of
secondary operations into the primary's empty slots follows "A VLIW Processor
Using Both Thread-level and Instruction-level Parallelism" (Shimajiri and
Yoshida, sections 3 and 4.5). The create, join and exit operations, the ready
queue and the sleeping joiners follow the thread scheduler of "A proposal of
a processor for multi-threading using interleaving threads mechanism"
(Kobayashi et al., section 3.3).

The complex has one clock and one synchronous reset. Every module carries the
prefix ``dkd_`` and the top is ``dkd_top``.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Job
   * - Fetch
     - ``dkd_fetch``, ``dkd_fetch_port``, ``dkd_itcm``, ``dkd_icache``, ``dkd_bpred``, ``dkd_ras``, ``dkd_pktbuf``, ``dkd_decode``
     - two fetch ports, I-TCM, I-cache, prediction, packet buffers, decode
   * - Merge and issue
     - ``dkd_merge``, ``dkd_scoreboard``, ``dkd_arb``
     - per-slot arbitration, hazards
   * - Pipeline
     - ``dkd_pipe``, ``dkd_pipe_rd``, ``dkd_pipe_ex1``, ``dkd_pipe_ex2``, ``dkd_opcap``, ``dkd_bypass``, ``dkd_trap``, ``dkd_trap_ctx``, ``dkd_trap_commit``
     - RD to WB, operand capture, bypass, commit, flush, traps
   * - Register files
     - ``dkd_regbank``, ``dkd_accbank``
     - per-context registers and accumulators
   * - Execution
     - ``dkd_alu``, ``dkd_mac``, ``dkd_div``, ``dkd_bru``
     - two ALUs, the MAC, the shared divider, branches
   * - Control
     - ``dkd_csr``, ``dkd_sched``, ``dkd_sched_rq``, ``dkd_intc``, ``dkd_debug``
     - CSRs, context states and thread operations, interrupts, halt and resume
   * - Load/store
     - ``dkd_lsu``, ``dkd_lsu_ex``, ``dkd_lsu_resv``, ``dkd_dtcm``, ``dkd_stbuf``, ``dkd_dcache``, ``dkd_dcache_c1``, ``dkd_dcache_c2``, ``dkd_dcache_err``, ``dkd_mshr``
     - D-TCM banks, D-cache, store buffers, device path, LR/SC
   * - Bus interface
     - ``dkd_axi_master``, ``dkd_axi_master_rd``, ``dkd_axi_master_wr``, ``dkd_axi_slave``, ``dkd_apb_regs``, ``dkd_counters``
     - AXI4 master, AXI4 TCM slave, system registers, counters
   * - Primitives
     - ``dkd_ram_sp``, ``dkd_fifo``
     - RAM wrapper, FIFO

Pipeline
--------

============ ===========================================================================
Stage        Work
============ ===========================================================================
F1           fetch-port arbitration, I-TCM or I-cache address, predictor lookup, next fetch PC
F2           I-TCM data, or I-cache tag compare and way select, predecode
PB           decode, write the context's packet buffer
MG           hazard check, primary issue, per-slot arbitration among secondaries
RD           register read with write-through, operand capture for split packets
EX1          ALUs, branch resolution, load/store address and bank request, MAC partial
             products, divider start
EX2          MAC accumulate, load/store MPU check, D-TCM data and alignment, store buffer
             entry, CSR read
WB           commit, register and accumulator writes, traps, retire events
============ ===========================================================================

Nothing stalls after MG. An operation issued in cycle t is in RD at t+1, EX1
at t+2, EX2 at t+3 and WB at t+4, so a packet that issues in one cycle commits
in one cycle. Operations leave the pipeline early only when a flush kills
them. The packets of one context therefore reach WB in the order in which they
started to issue, each four cycles after its first operation issued, and a
killed packet never reaches WB. A packet of four nops is passed over in MG, so
it never issues and never reaches WB.

=============================================== ==================================
Producer                                        Earliest consumer issue
=============================================== ==================================
ALU result                                      t+1
multiply, MAC result to a register, D-TCM load  t+2
jump link (JAL, JALR)                           t+2
accumulator, into the next MAC                  t+1
divide                                          after the result is written
CSR read                                        after the packet commits
=============================================== ==================================

The ALU result is forwarded from the EX2 stage register into the EX1 operand
multiplexer, and MAC results, loads and jump links from the WB stage register.
RD reads the bank with write-through of the write in WB, so a consumer issued
three cycles after its producer reads the new value from RD.

Merge and issue
---------------

The merge unit looks at the head packet of every running context in MG.

The primary's packet issues whole when every register it reads or writes is
free of pending long-latency writes, its serializing rules are met, its
context has a free store-buffer entry for a store and the divider's per-context
result register for a divide, and no interrupt or halt is waiting for its next
packet boundary. Each operation issues on the slot of its own position. This
decision is a function of the primary's own head packet, scoreboard and events
only. No signal derived from a secondary reaches it.

Each slot that the primary leaves free is offered to the secondaries. An ALU
operation can issue on slot 0 or slot 1, a MAC-kind operation only on slot 2
and an LS/branch operation only on slot 3. A secondary packet can start to
issue only when the register operands of all its operations are ready. In its
first issue cycle all of its source registers are read into its context's
capture registers, and operations that issue later take the captured values,
so no operation sees a write of its own packet. A context with a partly
issued packet keeps its claim until the last operation issues or a flush of
the context drops the packet. A secondary's
slot-3 operation issues only in the cycle that completes its packet, because a
mispredict or a load that waits at WB redirects the context and empties its
packet buffer. A flush of a context therefore drops its partly issued packet,
and the packet is fetched again.

A secondary operation is ready from the cycle in which its packet may start
to issue, or has started, until it issues. The slot-3 operation is ready only
once every other operation of its packet has issued or issues in the same
cycle. The age of a ready operation is the number of cycles in which it lost
its slot kind while that kind was free to secondaries. It clears when the
operation issues or stops being ready, and saturates at 31.

Each slot is arbitrated among the ready operations in three classes, and
equal keys are served round-robin.

========================= ==========================================================
Class                     Rank within the class
========================= ==========================================================
starved (age 16 or more)  boosted first, then by effective priority
boosted                   by age
other                     by effective priority, the thread's 4-bit base priority
                          plus the age
========================= ==========================================================

An operation is boosted when it belongs to the first packet of an interrupt
handler, from the interrupt entry until that packet has fully issued. Every
interrupt entry boosts, whether its source is external or local (bus error,
scheduler).

A starved operation ranks above every operation that is not starved. Each
other requester of its arbiter can pass it at most once more, because a winner's
age restarts from zero and needs 16 more losses to starve again. With N
requesters an operation therefore loses at most 16 + (N - 1) free cycles,
under any traffic and any sequence of interrupt entries. That is 19 cycles on
slots 2 and 3 (four contexts) and 23 on the ALU pair (four contexts with two
positions each), within the required 32. The bound is proved for the
single-grant arbiter and for a two-grant arbiter with four requesters.

A context woken from WFI has nothing in flight, so its handler's first packet
waits only for free slots. Its operations lose to starved operations, at most
once to each other requester, and to older boosted operations, at most once to
each other context, because a later entry of the same context starts again
at age zero. With three secondaries the first packet's slot-3 operation loses
at most four free cycles once its other operations have issued. The latency
tests measure the remaining time from sampling to the first issue.

The scoreboard of each context holds the destinations of loads, MAC-unit
results and jump links in RD, of divides until their result is written, and of
a load that waits at WB. A packet that reads or writes one of them waits. ALU
results never cause a wait. The check takes the packet's register-use mask, in
which bit r is set when a valid operation reads register r with its read enable
or writes it with its write enable, and bit 0 is always clear. The packet waits
while the mask and the pending destinations share a bit. The mask comes from
the packet buffer, so no register number is decoded in MG.

Register files and bypass
-------------------------

Each context has a bank of 31 writable 32-bit registers with eight read ports
and four write ports, and four 40-bit accumulators. Read ports 2k and 2k+1 and
write port k belong to the operation at packet position k, whichever ALU slot
it issued on, so no packet needs two writes through one port. Results of a
split packet that reach WB before its last operation wait in the context's
hold registers and are written together with the last one. The bypass network
matches on context and register, takes the youngest result from EX2, WB and
the hold registers of older packets, and never forwards a result to a later
operation of its own packet.

Accumulators are read only by the slot-2 operation, in EX2, with the
accumulator result in WB forwarded to it. Consecutive MACs into one
accumulator therefore issue on consecutive cycles.

Execution
---------

The two ALUs finish in EX1. The MAC forms two 16x16 products, or the partial
products of a 32x32 multiply, in EX1 and adds and accumulates in EX2. The
branch unit resolves in EX1 and its result is registered. In the next cycle a
mispredict kills the younger packets of its context, which by then have reached
EX1 at the latest, redirects fetch and updates the predictor. A mispredict
therefore costs seven cycles from the branch's issue to the issue of the
correct next packet.

The divider is shared by all contexts and takes a fixed number of cycles of
divider time. A divide does not hold up its packet. Its destination stays in
the scoreboard until the result is written, and a finished result waits in the
owner's result register until write port 2 of the owner's bank is idle. A
divide carries its packet's sequence number and is dropped if the packet does
not commit. A divide of the primary starts at once. A secondary divide that it
displaces keeps its partial quotient and remainder and resumes when the
divider is free of primary divides.

Commit, flush and traps
-----------------------

A packet commits in WB when every one of its operations has reached WB without
a fault. A packet that cannot execute (an illegal packet or a fetch fault)
reaches WB as a single trap operation in slot 3. Only the slot-3 operation can
fault after issue. A packet that faults writes nothing, and the trap is taken
with the packet's address in ``mepc``.

Each packet of a context carries a sequence number. A flush kills either every
uncommitted operation of the context (traps, interrupts, halts) or every
operation younger than a given packet (mispredicts, loads that wait at WB). It
also removes the killed packets' store-buffer entries and divides, empties the
packet buffer and redirects fetch.

The merge unit receives the flush from a register, one cycle after the other
stages. Operations that it issues in the flush cycle are dropped when RD takes
them, and the trap logic does not count them as issued. The packet buffer of
the flushed context is empty in the next cycle, so no packet of the new path is
held back.

A load that cannot finish in EX2 (a secondary load that lost its bank, a load
that partly overlaps a buffered store, a device or system-register load, SC.W
and FENCE) keeps its packet at WB while the younger packets are flushed and
refetched. The packet commits when the operation completes. A device read
becomes irrevocable in the first cycle its address is presented on AXI, and
SC.W from the cycle it writes, so an interrupt waits for them.

Interrupts and halts are taken at packet boundaries. The entry or halt flushes
every uncommitted packet of the context, and ``mepc`` or ``DBG_PC`` holds the
oldest of them. A partly issued secondary packet does not hold it off, because
the primary can keep the slot that the rest of the packet needs for as long as
it runs. Such a packet has committed nothing, since its slot-3 operation issues
last. The flush drops its results in the hold registers, its held accumulator
write and its divide, and the packet is fetched again and issues from its start
after MRET or the resume. The boundary is decided in the cycle in which the
interrupt or halt is present at the trap logic and taken in the next cycle,
unless a packet waits at WB with an operation that can no longer be revoked.

Timing isolation
----------------

The primary retires every packet on the same cycle whatever the secondaries,
the DMA port and the debug port do, provided it runs from the I-TCM and D-TCM.
No arbiter gives anything precedence over the primary, and no state that
decides the primary's timing is written by a secondary.

======================= ==================================================================
Shared resource         Rule
======================= ==================================================================
Slots                   The primary takes its valid slots first.
Registers, bypass       Private to each context.
Fetch                   Port P serves only the primary and wins every I-TCM bank and
                        I-cache conflict. I-cache fills never touch the I-TCM.
Branch predictor        Separate halves for port P and port S.
Divider                 A primary divide starts at once, a secondary divide is parked.
D-TCM banks             The primary's load, then the primary's drain, then DMA and
                        the secondaries, taking turns.
AXI read IDs            One read ID is reserved for the primary's device reads.
Write ports             A late divide result of context c uses only bank c.
TCM error checking      Scrubs take D-TCM and I-TCM banks at the DMA's rank. Port P has its
                        own fetch correction, and the walk runs only while no context runs.
======================= ==================================================================

A primary that reads devices or system registers depends on the bus, and its
timing is then only as stable as the bus. Its device read can also wait behind
a secondary read that is already presented on the read address channel, as
the interface description says.

Load/store
----------

Slot 3 is the only memory slot. The address is formed and decoded in EX1, and
a D-TCM load requests its bank there so that the data arrives in EX2.

The address is registered at the end of EX1, and the MPU regions of the
context are compared with the registered address in EX2. Before the check an
access starts only a D-TCM bank read or a D-cache lookup, because neither
changes state that another context sees. Every other effect waits for the
check:

=============================== =================================================
Access                          Effect when the MPU denies it
=============================== =================================================
load, LR.W                      The data is discarded and nothing waits at WB.
store                           The store buffer write is cancelled in EX2, as
                                for a store killed by a flush there.
LR.W on the D-TCM               No pending reservation is set.
SC.W                            Nothing waits at WB, so nothing is written and
                                the reservation is kept.
device or system-register load  Nothing waits at WB, so no read is sent.
CMO by address                  No D-cache operation starts.
=============================== =================================================

The packet then traps at WB with the cause and ``mtval`` that the instruction
set gives for an MPU fault. A watchpoint hit is decided in EX1
and takes the place of the MPU fault.

The D-TCM is four banks interleaved on word address, each 32 KB of 39-bit
codewords, 32 data bits and 7 check bits. Each bank is four tiles of one
2048x39 macro, the tile selected by word address bits 14:13 and the row by
bits 12:2 (instances ``g_bank[b].g_tile[t].u_ram``). Every bank has its own
decoder on its RAM output and its own encoder, and no encoder sits between a
request register and the macro pins. A full-word drain writes the check bits
that the store buffer entry carries, a full-word DMA write those made at the
DMA port ahead of the skid register, and a read-modify-write the word that it
encoded into its own register.

A load reads in EX1 and gets the raw word in EX2 as before, with the corrected
word and the error flags from the bank's decoder beside it, so the load-use
distance is unchanged. The flags are 0 while checking is off, and then the
corrected word equals the raw word.

The RAM has no write mask, so every sub-word write, from a store or from DMA, is
a read-modify-write. It reads at cycle t. In cycle t+1 the bank's decoder
corrects the read word, merges the new bytes and encodes the result into the
requester's register, so no path runs from a RAM output through a decoder back
into a RAM input within one cycle. The write goes out at t+2 or in the first
later cycle the bank is free to it. An uncorrectable read word sets a drop
bit instead, and at t+2 the request completes without using the bank and
leaves the word as it was, a drain with ``wr_drop`` and DMA with
``dtcm_dma_werr`` in its answer. A write
by another requester in t+1 or later discards the register, and the
read-modify-write starts again from its read. The cycle after the primary's
read is locked against other writers of the word, and so is the cycle after
the read of a secondary read-modify-write that DMA restarted once, against DMA.
A secondary drain does not read a word while another drain holds a read of it,
so at most one secondary read-modify-write of a word can be restarted by DMA.
The order on a bank, the turns between DMA, the scrub, secondary loads and
secondary drains, and the resulting bounds are given with the AXI slave in the
interface description. The rules of the D-TCM pipeline are model-checked, as
the load/store pipeline model description says.

The scrub register holds a bank, a row index and a codeword. It is loaded,
while empty, by a load, a retried load or a DMA read whose word has a
correctable error, from the lowest bank with one, with the word corrected and
encoded again. The read of a read-modify-write does not load it, because that
write stores the corrected word itself, and nothing is loaded when a store
reaches the word in the cycle of the decode. The scrub asks for its bank in DMA's place
when the DMA request does not want that bank, and any drain, DMA or walk write
to its word cancels it. Its write is not a DMA write for the reservations and
never takes the injection.

Each cycle the decoders of the banks read in the cycle before report to the
system registers through registers: the number of corrected codewords, whether
one was uncorrectable, and the word address of an uncorrectable one in the
lowest bank, or else of the corrected one in the lowest bank.

The walk writes zero codewords into one row of all sixteen macros in each of
2048 cycles. No other access gets a bank meanwhile, and a read-modify-write or
scrub that was waiting starts over. A reset stops the walk.

While the injection is armed, the store drain, SC.W or DMA write that reaches
the lowest-numbered bank in the first cycle with such a write inverts bits 0
(and 1) of its codeword on the way to the macro. ``inject_done`` pulses in the
next cycle, and no second write is injected until the arm bit has dropped.

The D-TCM's error checking ports, beside its load, drain and DMA ports:

=================== ====== ===== ==========================================================
Port                Dir    Width Description
=================== ====== ===== ==========================================================
``ld_rdata_fixed``  out    32    corrected word of the load read in the cycle before
``ld_ecc_corr``     out    1     that read had a correctable error
``ld_ecc_uncorr``   out    1     that read had an uncorrectable error
``rl_*``            out          the same for the retried load
``wr_check``        in     7 x 4 check bits of each context's drain word, used for a full word
``wr_drop``         out    4     with ``wr_done``: the drain's read was uncorrectable
``dtcm_dma_rerr``   out    1     with ``dtcm_dma_rvalid``: the word is uncorrectable
``dtcm_dma_werr``   out    1     with ``dtcm_dma_wdone``: the partial write was dropped
``ecc_en``          in     1     checking enabled
``inject_arm``      in     1     inject into the next write
``inject_double``   in     1     invert codeword bits 0 and 1 instead of bit 0
``inject_done``     out    1     pulse, a write took the injection in the cycle before
``walk_start``      in     1     pulse, starts the walk unless it runs
``walk_busy``       out    1     the walk runs
``ecc_corr_count``  out    3     codewords corrected in the cycle before
``ecc_uncorr``      out    1     an uncorrectable codeword was decoded in the cycle before
``ecc_addr``        out    15    word address of the reported error
=================== ====== ===== ==========================================================

The DMA request is registered in the D-TCM ahead of the bank arbitration,
with a skid register behind the grant, so ``dtcm_dma_gnt`` depends only on the
request and the skid register. Every accepted access is answered once, in the
order accepted, either by ``dtcm_dma_rvalid`` with the word or by
``dtcm_dma_wdone`` in the cycle after the write is in its bank, or with
``dtcm_dma_werr`` three cycles after the uncorrectable read of a partial-word
write. With
the bank free the answer comes two cycles after the grant, or four for a
partial-word write. At most three accesses are accepted and not yet answered. The
reservations see a DMA write in the cycle it reaches its bank.

Each context has a four-entry store buffer. A store issues only when its
context has a free entry. It enters the buffer in EX2 as an uncommitted entry,
becomes drainable when its packet commits and is removed by a flush. The free
count seen by issue counts a store in EX2 before its MPU check, to keep the
region compare off the issue path. A denied store therefore holds back a
younger store of its context for one cycle, which the trap flushes anyway. The
buffer drains in order. A younger load of the same context takes its data from
the youngest overlapping entry when that entry covers every byte of the load,
and waits at WB when entries overlap it only in part. Stores become visible to
other contexts when they drain.

Device stores leave through the AXI master in order. A device or
system-register load is sent only from WB, when the context's buffer holds no
device or system-register store and every device write of the context has its
response. FENCE completes at WB under the same condition and with an empty
store buffer.

LR.W sets a reservation of its context on a 16-byte granule. A drain of
another context or a DMA write to that granule clears it, as does every SC.W of
the context. LR.W reads its bank in EX1 and sets a pending reservation in EX2, after its
MPU check. A write to the granule in the cycle of the read or later clears the
pending reservation. It takes effect only when its packet commits, so an LR.W
flushed by an interrupt, a halt or its own fault leaves the context's earlier
reservation as it was. SC.W runs from WB when its packet is the oldest of the context,
waits for an empty store buffer, and then checks and writes in one bank
access.

The reservation of a context is also cleared when the context enters a trap
or an interrupt handler, returns with MRET, starts a thread (TCREATE into a
free context, or a queued thread at an exit) or has its PC written over the
debug registers while halted, which is how the host starts a context. A
program therefore never inherits a reservation it did not take. A debug halt,
resume or step keeps the reservation, so that a debugger can step through an
LR.W and SC.W pair.

The store buffer keeps the check bits of each entry. They are encoded from the
store's byte lanes when the store enters its entry in EX2, and SC.W keeps its
own in its WB record, so the drain port and the SC.W write present registered
check bits and no encoder sits between them and the D-TCM macros. The D-TCM
uses them when all four strobes are set and otherwise encodes the merged word
of its read-modify-write.

A D-TCM load decodes its word beside the data path. Its raw word is used in
EX2 as before, so an error-free load keeps its two-cycle load-to-use, and the
error flags of the read are registered into WB. A load that read at least one
byte from the bank and found an error is then turned into a wait at WB
(``ls_wb_retry``): its packet does not commit, its destination is not written,
and the younger packets of its context are flushed, exactly as for a load that
lost its bank. A correctable error retries the load, which completes with the
corrected word of its retry read. An uncorrectable one completes its wait with
a load access fault (cause 5, ``mtval`` the load address) through the path of
a device read error, once ``ls_wb_go`` allows it. A retry read decodes in the
same way, so a retry with a correctable error completes with corrected data and
one with an uncorrectable error faults. A load that takes every byte from its
store buffer ignores the flags of its read, and one that only partly overlaps
buffered stores already waits and reads again from the bank. The errors of all
these reads are still reported and scrubbed by the D-TCM. With checking off the
flags stay low and nothing retries.

An LR.W that is retried for a correction sets its pending reservation again at
the bank read of its retry, with the check for writes to the granule starting
in that cycle. A store or DMA write that reached the granule after the first
read and before the retry therefore clears nothing, and one that reaches it
from the retry read until the packet commits clears the pending reservation.
An LR.W that faults on an uncorrectable error never commits, so it leaves the
context's earlier reservation as it was.

A partial drain whose read is uncorrectable is answered by ``wr_drop`` with
``wr_done``. The store leaves the buffer, the word stays as it was and no
reservation is cleared, because nothing was written. The store's address is
kept per context and reported as a dropped cacheable store is, through
``buserr_set``, which sets the context's ``BUSERR`` bit, loads ``BUSERR_ADDR``
and raises its bus-error local interrupt. A device write error is reported
first, then the dropped D-TCM drains, round-robin over the contexts, then the
D-cache's errors. Until its drop is reported a context drains nothing more,
its store buffer does not read as empty and its FENCE waits, so no drop is
lost and a FENCE sees the report.

==================== ====== ============ ==============================================
Port of ``dkd_lsu``  Dir    Width        Description
==================== ====== ============ ==============================================
``ls_wb_retry``      out    1            the slot-3 load in WB found a D-TCM read error
                                         and waits at WB
``dtcm_ecc_*``,      both                checking enable, injection, walk and error
``dtcm_inject_*``,                       report of ``dkd_dtcm``, passed through to the
``dtcm_walk_*``                          system registers
``dtcm_dma_rerr``,   out    1 each       with ``dtcm_dma_rvalid`` or ``dtcm_dma_wdone``,
``dtcm_dma_werr``                        an uncorrectable read of a DMA read or partial
                                         write
==================== ====== ============ ==============================================

D-cache
-------

The D-cache holds the cacheable region (``0x8000_0000``, 2 GB). It is 32 KB,
four-way set associative, write-back and write-allocate, with 64-byte lines
and 128 sets (set = address bits 12:6, tag = bits 30:13). Data is in four
2048x39 RAMs, one 32-bit word lane each. Word ``w`` of way ``k`` is placed in
RAM ``(k + w) mod 4`` at row ``set * 16 + w``, so a lookup reads word ``w`` of
all four ways in one cycle and a refill beat writes its four words in one
cycle. The tags are in two 128x64 RAMs, ways 0 and 1 in the first and ways 2
and 3 in the second, 32 bits per way. Valid and dirty bits are flops, so the
cache is empty after reset.

The cache has one RAM port stage C1 and one compare stage C2. In each cycle
C1 serves one request, in this order:

#. a refill beat, which writes four words and, on the last beat, the tag row
   and the valid bit,
#. the pending write of a store or SC.W,
#. the cacheable load or LR.W in EX1,
#. one queued request, round-robin: the waiting operations of the contexts,
   the store-buffer drains, the victim reads of the MSHRs, the whole-cache
   walk and the write-back reads of cleans.

The load in EX1 gives C1 up to the queue after it has taken C1 from a waiting
queued request in seven cycles in a row, so that a stream of hits cannot
starve misses and drains.

A load granted in EX1 compares in EX2, and a hit gives its data there, so a
cacheable hit has the two-cycle load-to-use of the D-TCM. A load that misses,
or that loses C1 to a higher-priority request, waits at WB while the younger
packets of its context are flushed, and retries through the queue once no
buffered store of its own context overlaps it. A store-buffer drain reads in
C1, compares in C2 and writes its merged word in a later cycle in which no
refill beat takes the port. Only one store or SC.W is in flight from its C1
read to its write, and no victim read or CMO step starts while one is in
flight. The entry leaves the store buffer when the cache is written. A drain
that hits writes in the cycle after its C2, and the next drain can have C1 in
the cycle after that write, so a store buffer drains into the D-cache at one
store per three cycles while a committed store waits at its head, every store
hits and no other request takes C1 (``make test``, ``dcache_drain_rate``).
Drains and loads of the D-cache never use a D-TCM bank, so the primary's timing from
the TCMs does not depend on D-cache traffic.

A miss in C2 joins the MSHR that already holds its line. Otherwise it takes a
free MSHR when no MSHR holds another line of the same set, and else retries
when an MSHR finishes. A miss that matches an MSHR finishing in the same cycle
retries instead of joining it. The MSHR chooses its victim in C2: the lowest
invalid way, else the way named by a two-bit counter that advances at every
allocation that finds every way valid. The victim's valid and dirty bits are sampled and its valid bit
cleared at the victim's first read. A dirty victim is read in four cycles
into a free entry of the four-entry eviction buffer and written back as one
burst. The MSHR then sends its read, one INCR burst of four 128-bit beats on
read ID 0 to 3 (the MSHR number), once the eviction buffer holds no entry for
its line and no write-back of the line is unanswered. Beats are written as
they arrive, and the last beat makes the line valid and clean and wakes every
operation that waits on the MSHR to retry.

A write-back of a line waits while another write-back of the same set and way
is unanswered, because two write-backs on different AXI IDs can reach memory
in either order. Write-backs use write ID 4 plus the eviction-buffer entry.

A refill whose beats carry an error leaves the line invalid. A load that
waits on it takes a load access fault (cause 5) with ``mtval`` the load
address. A drain that waits on it is dropped. The dropped store stays at the
head of its store buffer until its error is reported, and leaves the buffer in
the cycle of the report. A write-back answered with an error keeps its
eviction-buffer entry until its error is reported. The error of a CMO's
write-back is charged to the context of the CMO. The error of a victim's
write-back is charged to the context whose miss allocated the MSHR that
evicted the line, because that miss caused the write-back and the line may
have been written by any context. Every error sets the ``BUSERR`` bit of its
context, records its address in ``BUSERR_ADDR`` (the store address of a
dropped drain, the line address of a write-back) and raises that context's
bus-error local interrupt.

The cache reports one error per cycle (``err_valid``, ``err_ready``), and the
load/store unit takes it in every cycle in which no device write error is
reported. The waiting errors take turns round-robin: the dropped drains of the
four contexts and the failed write-backs, of which the lowest eviction-buffer
entry goes first. A waiting error holds its store or its eviction-buffer
entry, so no error is lost however many meet in one cycle, and a drain of one
context cannot be dropped again before its last drop is reported.

The CMOs run from WB once the context's store buffer is empty. DCLEAN,
DFLUSH and DINVAL look up their line and wait while it has an MSHR or an
unanswered write-back. DCLEAN writes a dirty line back and keeps it valid and
clean, DFLUSH writes it back and invalidates it, and DINVAL invalidates it and
drops its data. The operation completes once the write-back has started. A
write-back reads the line in four cycles after its start, and no store or
SC.W is served meanwhile, so the line is written back as it stood in its
first read cycle. For DCLEAN and DFLUSH that is the cycle of ``rq_done``, and a
store done from that cycle on is not in the write-back. A victim is read after
every store to its line, because a later store misses and waits for the
write-back to be answered. A line of DCLEANALL or DFLUSHALL is read in some
cycle of the walk. A flushed line stays valid until its last group is
read, so that no refill takes the way before then. No store or SC.W is
granted C1 while a CMO is in C2, because the CMO may start a write-back of the
line that the store would hit. DCLEANALL and DFLUSHALL walk the sets in order, and within a
set clean or flush each valid way in way order. DINVALALL clears every valid
and dirty bit in one cycle. FENCE waits, besides its other conditions, until
every write-back that a CMO of its context started has its response and, if
the response was an error, its report.

LR.W on a cacheable line reads through the cache like a load, and its
reservation is tracked from that read and takes effect at commit as for the
D-TCM. A store or SC.W of another context that writes the cache clears the
reservation, or the tracked one, when its granule matches. An LR.W that waits
at WB reads in C1 two cycles before ``rq_done`` and sets its pending
reservation at ``rq_done``, so the write of the cycle between is kept for each
context and clears the pending reservation as it is set. SC.W runs from WB like the D-TCM one, looks its line up, and
on a hit writes if the reservation holds. A miss allocates and retries. A
cacheable SC.W cannot be flushed once it has asked the cache, and it returns 1
when its refill ends with an error and is not reported as a bus error.

The D-cache is not reached by DMA, and debug memory accesses bypass it.

================ ====== ======= ===============================================================
Port             Dir    Width   Description
================ ====== ======= ===============================================================
``lk_valid``     in     1       cacheable load or LR.W in EX1
``lk_ctx``       in     2       its context
``lk_addr``      in     30      its word address, bits 31:2
``lk_gnt``       out    1       the lookup has C1 in this cycle
``lk_hit``       out    1       in the next cycle (EX2), the granted lookup hit
``lk_rdata``     out    32      in the next cycle, the addressed word
``rq_valid``     in     4       per context, the waiting operation asks the cache
``rq_kind``      in     4 x 3   load or LR.W, SC.W, DCLEAN, DINVAL, DFLUSH, DCLEANALL,
                                DINVALALL, DFLUSHALL
``rq_addr``      in     4 x 32  its address
``rq_wdata``     in     4 x 32  SC.W data
``rq_resv``      in     4       the context's reservation covers ``rq_addr``
``rq_done``      out    4       the operation is done, for one cycle
``rq_rdata``     out    4 x 32  the addressed word, or the SC.W result
``rq_fault``     out    4       the load's refill ended with an error
``sd_valid``     in     4       per context, the store-buffer head is cacheable
``sd_addr``      in     4 x 32  its address
``sd_data``      in     4 x 32  its data on the byte lanes of the address
``sd_strb``      in     4 x 4   its byte strobes
``sd_done``      out    4       the head was written into the cache
``sd_drop``      out    4       the head was dropped after a refill error
``cw_valid``     out    1       a store or SC.W wrote the cache
``cw_ctx``       out    2       its context
``cw_addr``      out    28      its granule, address bits 31:4
``wb_busy``      out    4       a write-back started by a CMO of the context is unanswered
                                or its error is not yet reported
``err_valid``    out    1       a write-back error or a dropped drain waits to be reported
``err_ready``    in     1       the error is taken in this cycle
``err_ctx``      out    2       the context charged with it
``err_addr``     out    32      the line address of a write-back, the store address of a drain
``dc_rd_*``      out            refill reads to the AXI master
``line_beat_*``  in             refill beats from the AXI master
``dc_wb_*``      both           write-backs and their responses
================ ====== ======= ===============================================================

The cache rules were model-checked before the RTL was written, as the D-cache
protocol models description says.

Fetch
-----

Port P fetches for the primary and port S for one secondary per cycle,
round-robin. Both ports read the I-TCM, which has two banks interleaved on
packet address, each with four operation lanes. Sequential primary code uses
each bank at most every other cycle. Port P wins every bank conflict, and the
DMA port takes a bank only in a cycle in which neither fetch port uses it.

The predictor has two equal halves, one for each port, each a 1K-entry gshare
table and a 128-entry BTB in flops, so the lookup and the next-PC choice fit
in F1 and a predicted-taken packet costs no bubble. Each context keeps its own
global history and eight-entry return stack, repaired on a redirect. An update
goes to the half that made the prediction.

A BTB tag holds address bit 31 and bits 15:11, which tell every packet of the
I-TCM apart. Packets of the cacheable region whose addresses differ only in
bits 30:16 share a tag. A false hit costs a dropped prediction in PB or a
mispredict, never a wrong result. The two-bit counter read at the lookup
travels with the packet in its prediction info, and the update counts from
that value, so the counter table is read only once per cycle. An update of
the same counter made while the packet was in flight is overwritten.

Each context has a four-packet buffer, written in PB after decode. A
secondary has prefetched packets in it, but the merge unit sees only the head.
A buffer entry holds the packet and predicted addresses without their four
zero low bits, and only the uop fields that the operations of a position can
use (``dkd_uop_carry.vh``). The decode forces the other fields to zero, and
the buffer gives them back as zeros. The register-use mask of the packet is
formed in PB from the decoded operations and stored in the entry, and the head
presents it to the merge unit beside the operations (``fe_head_rmask``).

A context fetches from the I-TCM or from the cacheable region. A fetch from
any other address, or from a line whose fill failed, yields a fault packet
that traps at WB with cause 1 (instruction access fault) and the packet
address in ``mtval``, and the context fetches nothing more until it is
redirected.

I-cache
~~~~~~~

The I-cache holds 32 KB of the cacheable region in two ways of 256 sets with
64-byte lines. Address bits 31:14 are the tag, bits 13:6 the set and bits 5:4
the packet within the line. Each way has two data macros, one for packets 0
and 1 of every line and one for packets 2 and 3, and a tag macro whose entry
holds the tag and the 16 valid bits of the line's four packets. The valid bit
of each line and the way each set used last are flops, so the cache is empty
after reset.

One lookup is made per cycle. In F1 a fill that writes the arrays comes
first, then port P, then port S, so a secondary that fetches from the
cacheable region is not chosen in a cycle in which the primary or a fill uses
the cache. The lookup reads the data macro of the packet's half in both ways
and both tag macros. In F2 the tags are compared, and the packet and its
valid bits are taken from the way that hits. A hit reaches PB two cycles after
F1, exactly as an I-TCM packet does.

A miss is marked at F2. At PB the missed packet is not written into the
buffer, the younger fetches of its context are dropped, the context's fetch
PC is set back to the missed packet and the context waits. The miss then
joins a fill of the same line if one is in flight, or takes a free fill slot.
A new fill picks its victim way (the way a fill of the same set in flight
leaves free, else an invalid way, else the way not used last), clears that
way's valid bit and reads the line on read ID 4 plus its slot. When both slots
are busy with other lines the context waits for either to end and then
fetches again. Up to two fills are outstanding, and only the contexts waiting
for a line are stalled. A redirect of a waiting context, such as an interrupt
entry, ends its wait, and the fill completes without it.

The line arrives as four beats in order. Beats 0 and 1 are written as one
data row and beats 2 and 3 as the other, and the second write also writes the
tag entry with the valid bits predecoded from the beats (an operation is
valid unless it is the canonical nop). Each write holds off both ports'
lookups for that cycle. The line's valid bit is set with the tag, unless a
beat had an error or the fill was marked by an invalidation. In the next
cycle the waiting contexts are released and fetch again.

With the read address channel free and the four beats back to back, a miss
costs 10 cycles plus the bus latency from the acceptance of the read address
to the first beat, counted from the cycle in which the packet would have
reached PB to the cycle in which it does.

FENCE.I and IINVALALL commit like other packets. In the cycle in which either
commits, every valid bit is cleared and every fill in flight is marked, so it
completes its bus read but leaves its line invalid, and the contexts waiting
for it fetch again. The younger packets of the committing context are
dropped and fetched again after the invalidation. The I-cache does not snoop
writes, and the interface description gives the rule for software that
writes code.

A fill with an error response on any beat leaves its line invalid. Each
context that waited for that fill because of its own miss fetches the missed
packet as a fault packet. The fault is therefore reported for any packet of a
line whose fill fails, whichever beat had the error, and a later fetch of the
line tries the fill again.

I-TCM error checking
~~~~~~~~~~~~~~~~~~~~

Each bank row holds two (74,66) codewords, lanes 0 and 1 and lanes 2 and 3.
Every lane pair of both banks has its own decoder on the RAM output, so
whichever reader took a bank in the cycle before finds its corrected pair and
flags in the next cycle. Port P, port S, a DMA read and the read of a
read-modify-write all use the decoders of the bank they read, and port P never
waits for anything that port S or DMA finds.

A fetch port registers the raw packet, the corrected packet and the flags at
the end of F2. A packet with a correctable error is not written in PB. Its
context goes on at the address predicted for it, with the history and return
stack pointer after the packet, the way a dropped prediction is repaired, and
its younger packets in F1 and F2 are dropped. In the same cycle the corrected
packet goes back into F2 of its port from a register, and the port's F1 makes
no request, so the packet is decoded and written in PB two cycles after the
error-free fetch would have been. The next packet of the context, fetched from
the predicted address in the following cycle, follows one cycle behind it.
Prediction drops are decided again on the corrected packet.

Port P keeps a corrected packet only while its context is still the primary.
When the primary has moved in that cycle, the packet is not written and its
context fetches it again from its own address, so a correction of another
context never holds port P. A packet with an uncorrectable pair is written as
a fault packet and traps with cause 1 at WB. An error in a packet that is
already a fault packet, or whose context is redirected in PB, is only
reported.

The DMA port has one request register. A request is granted when the
register is free or issues in the same cycle, and a full pair write is
encoded on its way into it. The register issues to its bank in a cycle in
which no fetch port, walk, read-modify-write or scrub uses the bank, and the
answer leaves two cycles after the bank access, at least three cycles after
the grant. Answers therefore leave in grant order, and full pairs move at one
per cycle while their banks are free.

A write with fewer than eight strobes, including every debug write, is a
read-modify-write. It reads its pair from the request register, registers the
corrected pair in the next cycle, merges the strobed bytes, sets the valid bit
of each lane that a strobe reaches (an operation is valid unless it is the
canonical nop) and encodes in the cycle after, and writes when the bank is
next free. The request register does not issue again until the write is done,
so the read of the next read-modify-write always follows the write of the one
before. A walk that starts between the read and the write sends the
read-modify-write back to its read after the walk. An uncorrectable read
leaves the pair as it is and answers the write with ``werr``.

Bank rank, from first to last:

=============================== =====================================================
Access                          Condition
=============================== =====================================================
port P fetch                    every request is served
port S fetch                    a bank that port P does not use
walk                            a cycle in which neither fetch port reads either bank
read-modify-write read or write a bank free of fetch, while no walk runs
scrub write                     a bank free of the above
DMA request register            a bank free of the above, no read-modify-write open
=============================== =====================================================

A DMA access, read-modify-write or scrub that waits for a fetch port makes
port S leave that bank in the next cycle, except to a context's first fetch
after a redirect, and port S leaves both banks while the walk runs. Each scrub
delays a DMA access to its bank by one cycle at most.

The scrub register is loaded at the end of the decode cycle from the first
corrected pair of that cycle, with its check bits corrected as well. A walk, a
full pair write or a read-modify-write write to the same pair, in that cycle
or while the scrub waits, cancels it. Nothing loads it while checking is off or
a walk runs.

The walk writes the same row of all eight RAMs in each cycle in which no fetch
port reads the I-TCM, so it takes 2048 cycles when nothing fetches. An armed
injection inverts codeword bit 0, or bits 0 and 1, at the RAM inputs of the
next DMA write that reaches its bank (a full pair at its issue, a
read-modify-write at its write), and ``inject_done`` is high in the next
cycle. The
report registers take the number of corrected pairs, the uncorrectable flag
and a pair address (an uncorrectable one if there is one) of the reads
decoded in a cycle, so a fetch can report two pairs at once.

Thread scheduler
----------------

A context is free, running, sleeping in a join, waiting in WFI, or halted.
After reset context 0 is the primary and runs from ``boot_addr`` when
``boot_run`` is 1. Otherwise it is halted so that the host can load the TCMs
through the AXI slave and resume it over APB. The primary-select register can
be written from any context through the ``primary`` CSR and from APB, and the
change takes effect in the next cycle. If the named context is not running,
every slot is free to the secondaries.

TCREATE takes an entry address (rs1), an argument (rs2) and a 4-bit priority
(funct7 bits 3:0). It first waits until the caller's store buffer is empty and
every device write of the caller has its response, so the new thread sees
everything the caller stored. In the scheduler step it allocates a thread
identifier and starts the thread at once in the lowest-numbered free context,
or appends it to the 16-entry ready queue when no context is free. ``rd``
receives the identifier. When no context is free and the queue is full, ``rd``
receives 0, no thread is made, and the operation never waits for an entry.

A started thread runs at its entry with ``a0`` set to the argument, its
priority as the context's base priority (``prio``), its identifier in ``tid``
and the privilege of its creator. ``mstatus`` and ``level`` are cleared. The
other registers, the accumulators and the other CSRs, the MPU regions among
them, are as the context's previous thread left them, or at their reset values.

Identifiers are eight bits and never 0. The boot thread has identifier 1. Each
create takes the next value after the last one issued, wrapping from 255 to 1,
that no queued thread and no context holds. An identifier is therefore never
issued again while its thread is queued or holds a context. A context started
over APB holds identifier 0, as a free context does. It cannot be joined, and
no create starts a thread in it until it exits.

TJOIN (rs1 = identifier) completes at once when the identifier is 0, is the
caller's own, has exited or was never issued. Otherwise the caller sleeps in the
join table while the target is queued or holds a context in any state
(running, sleeping in a join, waiting in WFI or halted). The join packet
commits when the target exits.

TEXIT waits like TCREATE. Then, in one scheduler step, its packet commits, the
context's divide is cancelled, the context is freed (``tid`` reads 0), every
joiner of the thread wakes and commits its join, and the head of the ready
queue starts in the freed context. The queue releases the highest priority
first and the oldest among equal priorities. The primary-select register names
a context, so a thread started in the primary's context becomes the primary.
When the queue is empty the context stays free and, if it was the primary,
every slot is free to the secondaries.

The scheduler performs at most one thread operation per cycle. The primary's
operation goes first and the secondaries' take turns round-robin, so two
creates never compete for the last queue entry in one cycle, and a create and
an exit of two contexts take effect in the order in which they are served.
Create, exit and a join that completes at once take a fixed number of cycles
on the primary.

When the ready queue is not empty, no context is free and no context other
than the primary is running, every context that sleeps in a join on a queued
thread gets the scheduler local interrupt (code 80), so that software can free
a context. The scheduler raises the interrupt in the cycle after the first
cycle in which the condition holds for the context, and the trap logic takes
it and the wake one cycle later, two cycles after the condition first holds.
The condition is read from the state registers of that cycle: a context sleeps
in a join from the cycle after the scheduler step that puts it to sleep, a
create or an exit has its effect from the cycle in which its packet commits,
and WFI from the cycle after its commit. A halt that is due in that cycle is taken
first, and the wake is then dropped. An interrupt routed to a context sleeping in a join wakes it into
its handler with ``mepc`` at the join packet, so the join is retried on return.
An interrupt routed to a free context stays pending and is taken only once a
thread running there enables it. A debug halt of a sleeping joiner halts it
with its PC at the join packet, and a resume retries the join.

The scheduler state is readable over APB: ``CTX_STATE``, ``CTX_TID`` and
``RQ_COUNT``.

A thread operation waits at WB with its packet, like a load that cannot finish
in EX2, and from the next cycle it raises a request to the scheduler. A create
or exit request becomes eligible once the context's store buffer is empty and
every device write of the context has its response, the condition of FENCE. A
request is withdrawn while an interrupt or a halt waits for the context's
packet boundary, and that boundary is not taken in the cycle in which the
scheduler answers, so an operation takes effect exactly once or not at all.
The scheduler serves one eligible request per cycle and answers in the next
cycle, in which the packet commits.

=================================== ==========================================
Operation                           Commit, cycles after the packet is at WB
=================================== ==========================================
create, exit, join that completes   2 on the primary with an empty store
at once                             buffer and no device write outstanding
join that sleeps                    1 after the step of its target's exit
=================================== ==========================================

A joiner keeps its packet at WB and its context in the join state. An
interrupt that the joiner can take wakes it into its handler, and a pending
interrupt that it cannot take (its ``mie`` bit clear, or ``mstatus.MIE`` clear
in M mode) leaves it asleep. A debug halt of a free context is taken at once,
but a create that starts a thread there in the same cycle wins, and the halt
is then taken at the thread's first packet boundary.

A thread that a create starts in a free context starts in the cycle after the
step. A thread that an exit starts in the freed context starts one cycle
later, after the exit packet has committed. The start flushes the context,
redirects fetch to the entry, writes ``a0`` through write port 0 of the bank
and sets ``prio``, the privilege, ``mstatus`` and ``level``. The exit's commit
cancels the context's divide, including a divide whose packet has committed,
and a result that is ready in that cycle is not written.

The ready queue holds, in flops, the entry address bits 31:4, the argument,
the priority, the identifier and the creator's privilege of each of its 16
entries. An age matrix of 120 bits records which of two entries was appended
first. The head is the valid entry that no other valid entry beats on priority
or, at equal priority, on age, so the choice is one comparison per pair of
entries. A create appends to the lowest free entry.

The next identifier is kept ready in a register. A create that makes a thread
takes it and moves the register to the first of the 20 values after it that no
context and no queued thread holds. At most 19 values are held when a create
succeeds, so one of them is free. An exit whose identifier lies between the
last identifier issued and the prepared one makes the freed identifier the
prepared one.

Interrupts
----------

The controller samples its 64 sources every cycle. Resolution is pipelined and
is the same for all four contexts, so one context's sources never delay
another's. A context sleeping in WFI wakes when an interrupt for it becomes
pending. If the interrupt can be taken, the entry is made directly, because
nothing of the context is in flight. Vectors are four packets apart, so the
handler's first packet need not hold a jump.

A running secondary is bound by the same 20 cycles from sampling to the first
issue of the handler as a sleeping one, whether or not it has a partly issued
packet, unless its oldest packet waits at WB with an operation that can no
longer be revoked.

Debug
-----

Each context can be halted, resumed and stepped over APB. A halt is taken at a
packet boundary like an interrupt, and the context's PC is then the oldest
packet that had not committed. The context is quiet, and ``DBG_STATUS`` shows
it halted, once its divide and outstanding loads are done. A PC written while
halted is where the context resumes, and ``DBG_PC`` reads it back.
``DBG_CAUSE`` keeps the cause of the last halt until the next one.

A halt request written to ``DBG_CTRL`` reaches the trap logic of its context
two cycles after the write, which is the access cycle of an APB write or the
drain of a core store. A packet that commits up to that cycle retires. From
the next cycle no packet commits, except a packet at WB whose operation can no
longer be revoked: a device or system-register load whose read was presented,
an SC.W that writes, or a thread operation that the scheduler answers in that
cycle. The halt then flushes every packet that has not committed. An
interrupt that is due at the same boundary is entered first, as the interface
description says. Like an interrupt, the halt is decided in a cycle in which
no operation at WB blocks it and the context is not being flushed or
redirected, and it is taken in the next cycle. A context with no divide or
load outstanding therefore shows halted and quiet in ``DBG_STATUS`` from four
cycles after the write, when no packet or interrupt entry of the context
retires from the cycle in which the halt reaches the trap logic. After a
packet or interrupt entry that the halt lets through, or one that retires in
that cycle, the halt is decided in the first cycle after the last of them that
neither retires nor flushes, and taken in the next.

A step of a halted context runs exactly one packet and halts again with cause
step. A secondary packet that splits across cycles counts as one packet, and a
packet of four nops, which the merge unit passes over, does not count. No
further packet of the context issues until the halt. A halt written while a
step has not finished is a request halt (cause request), and it drops a partly
issued stepped packet like any other halt. A stepped packet that
waits at WB, such as a device load, completes first, and a trap taken by the
stepped packet counts as the step, so the context halts with its PC at the
handler's first packet. A stepped EBREAK that halts the context halts with
cause EBREAK and its PC at the EBREAK packet. The first packet after a resume
or a step is not checked against the breakpoints and watchpoints. Interrupts
are taken during a step only when ``DBG_CFG.STEPIE`` is set. The entry then
counts as the step, and the context halts with its PC at the handler's first
packet, which has not issued. Without ``STEPIE`` an interrupt stays pending
during the step and is taken after the next resume.

Four breakpoints on packet address and two watchpoints on data word address
are shared by the contexts, each with a context mask. Breakpoints are compared
in the packet buffer, not in MG. Each cycle the buffer of a context compares
the packet that will be its head in the next cycle, whether it arrives from
fetch, moves up from behind or stays where it is, and registers the result
beside the head (``fe_head_bp``). A packet in MG thus carries the compare with
the breakpoint registers of the cycle before, and a breakpoint write also
reaches the packets that are already buffered. The register is written one
cycle before the APB write completes, so every packet that has not issued
when the write completes sees the new value. The matching packet does not
issue, and the halt is taken once every older packet of the context has left
WB, so the PC is the matching packet. A watchpoint on loads, stores or both is
compared in EX1 with the word address of a load, store, LR.W or SC.W. The hit
takes the place of any misalignment or access fault of the operation, and the
context halts when the operation reaches WB, without committing the packet. A
matching store therefore never enters the store buffer. The PC is then the
matching packet. When ``DBG_CFG.EBREAK`` is set, EBREAK halts the context with
its PC at the EBREAK packet instead of raising the breakpoint exception.

The registers, accumulators and CSRs of a halted and quiet context are read
and written through ``DBG_SEL`` and ``DBG_DATA``, with the context's own
register bank ports, which are idle while it is halted. Item 0x21+2a holds
bits 39:32 of accumulator a in bits 7:0, and the other bits read 0. A write
of one accumulator item leaves the other bits of the accumulator alone. CSR
writes follow the rules of the instruction set (read-only bits and CSRs are
not written, locked MPU regions ignore the write). An access to a context
that is not halted and quiet, or to a selector that does not exist, completes
with ``pslverr``.

Memory is reached through ``DBG_MEM_ADDR`` and ``DBG_MEM_DATA`` one 32-bit word
at a time. TCM words take the DMA port of their TCM between two words of the
AXI slave's bursts, and lose to the primary as DMA does. A debug memory access
completes on APB only once its word has been read, or written into its bank,
so a context that the host resumes after a debug write reads the new word.
Device and cacheable
addresses go over the AXI master, uncached, on the read ID shared with the
secondaries' device reads and on the device write path. Debug memory accesses
are not checked by the MPU, do not look into the store buffers or the D-cache,
and are not ordered against the stores that a context has buffered. The host
halts a context and cleans the D-cache before it reads data that the context
wrote.

``DBG_DATA`` and ``DBG_MEM_DATA`` are reached from APB only. A core load from
them raises a load access fault and a core store is ignored. No debug access
changes the timing of the primary. Register, accumulator and CSR accesses
touch only a halted context, and memory accesses wait for the ports that the
primary leaves free.

Bus interface
-------------

The AXI master carries the I-cache fills, the D-cache refills and
write-backs, and the device accesses of every context and of debug, on the
read IDs that the interface description lists. One address register drives
the read address channel. It takes the primary's device read whenever it is
empty or being accepted, so that read waits at most for one read already
presented, and otherwise serves the D-cache, the I-cache and the secondary
device reads in turn. Device read responses are matched with a queue of
requesters per ID. Line beats are passed to both caches one cycle after they
arrive, with their ID and their index in the line, in the order the bus
returns them, and the caches take every beat.

Device writes keep ID 0 and their order. A D-cache write-back is copied into a
one-line buffer and sent as a four-beat burst on ID 4 plus its tag, so it can
be outstanding together with device writes. When both wait for the write
address channel the device write goes first, and the write-back goes next.
A queue records the order of the write addresses so that the write data
follows it, and write responses are matched by ID.

The AXI slave sends each beat to the I-TCM as one lane pair access and to the
D-TCM as one or two 32-bit word accesses, and debug words take a port between
burst words. A four-entry record per TCM holds, for each access not yet
answered, whether it came from debug or from a burst, and each answer goes to
the access at its head. A port is requested only while its record has room,
so at most four accesses are open in each TCM whatever its latency. The first
read of a burst to one TCM starts only once the other TCM has answered every
burst read, and a DECERR beat only once both have, so the beats return in
order. A read beat starts only when the five-beat read response queue has
room for it, counting the beats still in flight. With its bank free an I-TCM
beat holds its place for five cycles, from its start to its pop in the cycle
after the answer, so a read burst with ``s_axi_rready`` held high moves one
beat a cycle from the I-TCM and one word a cycle from the D-TCM. The read
error of either word of a 64-bit D-TCM beat makes the beat SLVERR. The write
response waits for the write-done of every write of its burst in both TCMs,
and is SLVERR when any of them came with a write error.

TCM error checking
------------------

Each TCM code has one encoder and one decoder module in ``rtl/common``:

================= ==========================================================
Module            Function
================= ==========================================================
``dkd_ecc39_enc`` check bits of a D-TCM word
``dkd_ecc39_dec`` syndrome, flags and corrected data of a D-TCM word
``dkd_ecc74_enc`` check bits of an I-TCM lane pair
``dkd_ecc74_dec`` syndrome, flags and corrected data of an I-TCM lane pair
================= ==========================================================

The modules are combinational and know nothing of the checking enable, which
the TCMs apply to the flags. Each check bit is one XOR tree over the data bits
in its row of the H-matrix, and each syndrome bit is the same tree with the
stored check bit as one more leaf. The longest row of the (39,32) code has 15
data bits, so a syndrome bit is a 16-input XOR, four levels of two-input
gates when balanced. The longest row of the (74,66) code has 30 data bits,
which gives 31 inputs and five levels. The decoder compares the syndrome with the column of
every codeword bit and inverts the data bit whose column matches.
``correctable`` is the OR of all matches, check-bit columns included, and
``uncorrectable`` is a nonzero syndrome that matches no column. The flags are
therefore the deepest outputs. A Yosys synthesis into two-input gates gives 15
levels from the stored word to a flag of the (39,32) decoder and 18 for the
(74,66) decoder, and 5 and 6 levels through the encoders, with ABC mapping for
area and not for delay.

The rows of both codes are macros in ``rtl/include/dkd_ecc_hsiao.vh``.
``dv/scripts/ecc_hsiao.py`` writes that file from the column rule of the
Interface document, and the file is committed with the generator, so it is
written again only when the rule changes.

RAMs
----

Every array over 4,096 bits is a ``dkd_ram_sp`` instance that maps to an ASAP7
fakeram macro, one port with no write mask. Smaller arrays are flops.

======== ================================================= ================
Array    Organisation                                      Macros
======== ================================================= ================
I-TCM    two banks of four operation lanes, each word an   8 of 2048x39
         operation, its valid bit and six spare bits
D-TCM    four banks of 8192 words                          16 of 2048x39
I-cache  per way, packets 0 and 1 of each line in one      4 of 256x256
data     macro and packets 2 and 3 in the other
I-cache  per way, the tag (18 bits) and the line's 16      2 of 256x34
tags     valid bits
D-cache  data, one word lane per RAM                       4 of 2048x39
D-cache  tags, two ways per row                            2 of 128x64
======== ================================================= ================

The I-cache valid bits (2 x 256) and used-way bits (256) are flops.
