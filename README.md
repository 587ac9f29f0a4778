# Dunkeld-DSP

Dunkeld-DSP is a four-context, four-slot multithreaded VLIW DSP core complex in
Verilog-2005. One primary context issues each of its 128-bit packets whole, and
up to three secondary contexts fill the slots that the primary leaves empty.
Slots 0 and 1 are integer ALUs, slot 2 is the multiply-accumulate slot and slot
3 is load/store and branch. Operations use RV32IM encodings plus a fixed-point
set in the custom opcode space.

This is release 1.0. Every unit is built and tested at the top level, and
every block of `make pnr` but the RD stage passes its layout at 400 MHz. The
RD stage's layout is a listed miss of the layout flow, with no effect on the
logic (see Known issues).

Since release 1.0 both TCMs carry SECDED error checking. It runs at the top
level against the reference model and the full top meets 400 MHz after
synthesis, and its netlist passes the gate-level run from unknown state. Of
the blocks it changed, the AXI slave, system registers, I-TCM, fetch port,
trap unit, store buffer and load/store submodules are laid out on the current
RTL and pass, and the D-TCM is not (see Known issues).

```
              boot_addr, boot_run, irq_src[63:0]
                           |
   +-----------------------+--------------------------------------------+
   |  dkd_top                                                           |
   |                                                                    |
   |  +-----------+   +-----------+   +-----------------------------+   |
   |  | dkd_fetch |-->| dkd_merge |-->| dkd_pipe                    |   |
   |  |  I-TCM, I$|   |  MG stage |   |  RD  EX1  EX2  WB           |   |
   |  |  ports P,S|   |  scorebd  |   |  regbanks x4, accbanks x4   |   |
   |  |  bpred x2 |   |  aging arb|   |  ALU x2, MAC, DIV, BRU      |   |
   |  |  pktbuf x4|   +-----------+   |  CSRs, commit, traps        |   |
   |  +-----^-----+                   +-------------+---------------+   |
   |        |                                       | slot 3            |
   |        |         +-----------+   +-------------v---------------+   |
   |        |         | dkd_sched |   | dkd_lsu                     |   |
   |        |         +-----------+   |  D-TCM, D-cache, store bufs |   |
   |        |                         +------+---------------+------+   |
   |        | itcm dma        dtcm dma ^     | device        | sysreg   |
   |  +-----+-------------------------+-+  +-v-------------+ +v------+  |
   |  | dkd_axi_slave (64-bit)          |  | dkd_axi_master| |apb_regs| |
   |  +--------------^------------------+  |  (128-bit)    | | intc   | |
   |                 |                     +-------+-------+ | debug  | |
   |                 |                             |         | cnt    | |
   |                 |                             |         | ecc    |-+--> ecc_corrected,
   +-----------------+-----------------------------+---------+---^----+-+     ecc_uncorrected
                  s_axi_*                       m_axi_*        s_apb_*
```

## Features

- Four hardware contexts, each with 31 general registers, four 40-bit
  accumulators, CSRs and M and U modes.
- Primary packets issue whole in one cycle. Secondary operations fill free
  slots of matching kind with per-slot arbitration by priority plus aging,
  operand capture for packets that split across cycles, and commit of a packet
  as a whole.
- Eight-stage pipeline (F1 F2 PB MG RD EX1 EX2 WB) with bypass from EX2 and WB,
  two-cycle MAC, D-TCM load and jump link use, and back-to-back accumulation.
- 64 KB I-TCM with two fetch ports, split gshare and BTB predictor in flops,
  and per-context return stacks.
- 32 KB two-way I-cache with 64-byte lines over the cacheable region, two
  fills outstanding, a miss that stalls only the contexts waiting for its
  line, and invalidation by IINVALALL and FENCE.I.
- 128 KB D-TCM in four banks with the primary first, per-context four-entry
  store buffers with forwarding, LR/SC, and read-modify-write that loses no
  concurrent DMA write.
- 32 KB four-way write-back D-cache with 64-byte lines, two-cycle hit
  load-to-use, four MSHRs so that a miss stalls only its own context, a
  four-entry eviction buffer, cache maintenance by address and whole cache,
  and LR/SC on cacheable lines.
- SECDED error checking on both TCMs: a Hsiao (39,32) code on every D-TCM
  word and a Hsiao (74,66) code on every I-TCM lane pair. Single errors are
  corrected for every reader (a load waits at WB and completes with the
  corrected word, a fetch delivers the corrected packet two cycles late) and
  written back by one scrub register per TCM at the DMA's rank. Double errors
  give a load or instruction access fault, a dropped partial store reported as
  a bus error, SLVERR on the AXI slave or `pslverr` on debug. System registers
  enable checking, hold sticky status, the last error address and a corrected
  count per TCM, inject one or two bit flips into the next write, and start a
  2048-cycle walk that initializes a TCM. The outputs `ecc_corrected` and
  `ecc_uncorrected` follow the status bits. The I-TCM's DMA port carries a
  64-bit lane pair, so a whole AXI beat writes a codeword in one access.
- Shared radix-4 divider that parks a secondary divide when the primary needs
  it.
- Precise traps at packet granularity, vectored interrupts from a 64-source
  controller and WFI.
- A 16-region MPU per context, checked beside the I-TCM read for fetch and in
  EX2 for loads and stores, with locked regions that bind M mode.
- Debug over APB: halt, resume and packet step per context, four breakpoints
  and two watchpoints, EBREAK halts, register, accumulator and CSR access of a
  halted context, and word access to the TCMs and the bus.
- AXI4 128-bit master with eight reads outstanding on distinct IDs for cache
  lines and device accesses, AXI4 64-bit slave into both TCMs that moves a
  read burst at one beat a cycle from the I-TCM, APB system registers and
  cycle, issue, retire and stall counters.
- The primary's device reads have their own read ID and the first claim on the
  read address channel. They can still wait behind a secondary read that is
  already presented there, because that read must stay valid until accepted.

The specification is in `doc/`: the design (`doc/design.rst`), the
instruction set (`doc/isa.rst`), the ports and registers (`doc/interface.rst`)
and the review cases (`doc/design_review.rst`). Software sees the block through
`sw/dkd_regs.h`.

## Building and testing

```
make test
```

runs the unit testbenches and the top-level tests of `dv/tests/list.txt`
against the reference model and ends with the line `N passed, M failed`.
Under `make -j N` the compile jobs of all testbench builds share the N job
slots. Without `-j`, `NPROC` sets the compile jobs of each unit testbench build
and `TOP_NPROC` those of the top-level testbench. `TEST_JOBS` sets the
simulations that run side by side. Each of them defaults to the number of
cores. The code that runs every cycle is compiled at `-O1` (`SIM_OPT`), and the
constructors and `initial` processes at `-O0`, as the Verification document
describes under Top-level testbench. Compiles go through `ccache` when it is
installed. `make lint` runs
Verilator `-Wall` and slang on the design. It also fails on any RTL file
reached through `rtl/*.f` or in `rtl/include` that `verible-verilog-format`
would change in its default style (column limit 100), and when the formatter
is not installed. `make elab` checks the Yosys elaboration for latches,
combinational loops and undriven or multiply driven nets. `make formal` fails
unless every proof passes or is listed as known in `formal/formal.mk`, and
under `-j` it runs the proof files side by side. `make coverage` builds every testbench with coverage
counters, runs every test and fails below 90% of line or branch points, on an
unhit cover point or on a shipped RTL file without points. The tools come from
Debian and the machine image: Verilator 5.052, slang, Verible, Yosys,
SymbiYosys with ABC and Boolector, Icarus Verilog, `gcc-riscv64-unknown-elf`, QEMU and ccache.

CI runs `bash .ci/run` in a fresh clone. It installs its Debian packages, then
runs six stages with make's `-j` at the number of cores, and ends with the
time of each stage and the `N passed, M failed` line of the tests. It exits
non-zero when any stage fails. The tests run once, on the builds with coverage
counters, and the coverage and mutant stages reuse that run and those builds.
The mutant stage runs one row per core, the top-level rows first.

| Stage | Command | Work |
| --- | --- | --- |
| lint | `make lint` | Verilator `-Wall`, slang and the Verible format check |
| test | `make COVERAGE=1 test` | every test on the builds with coverage counters |
| elab | `make elab gates-xsim` | Yosys elaboration checks, and the gate-level testbench from unknown state on the elaborated RTL |
| coverage | `make COVERAGE=1 coverage` | figures of the test stage's counts against the targets |
| formal | `make formal` | every proof |
| mutants | `make COVERAGE=1 mutants-ci` | the mutants of the units in `dv/mutants_enabled.txt` |

| Target | Work |
| --- | --- |
| `make coverage` | line, branch and cover-point coverage of the RTL over every test, against `dv/coverage_waivers.txt` and `dv/cover_points.txt` |
| `make formal` | SymbiYosys proofs of the merge unit, the aging arbiter, the scheduler, the D-cache MSHRs and eviction buffer, the AXI master, the store buffer and the two TCM codecs, one make target per `.sby` file |
| `make model` | Murphi models of the D-TCM load/store pipeline and of the D-cache messages and port (apt package rumur) |
| `make mutants` | every row of `dv/mutants.rst`, each on a copy of the RTL |
| `make synth` | synthesis and timing of the full top on ASAP7 at 2500 ps |
| `make pnr` | layout of each block of `PNR_BLOCKS` with the stock OpenROAD flow |
| `make gates` | `make synth`, then its netlist in Icarus: reset from unknown state and one program against the reference model |
| `make gates-xsim` | the same Icarus testbench on the RTL elaborated by Yosys with every if, case, enable and memory as multiplexers, so an unknown select stays unknown as in the netlist (about five minutes, no synthesis) |

The full top is past 40,000 cells, so `make pnr` lays it out unit by unit from
one configuration and one SDC (`syn/`). The load/store unit, the fetch unit
and the pipeline are past 40,000 cells too and are laid out as their
submodules, which `syn/README.rst` lists with what this leaves out. The
operand bypass is laid out at eight operands, the size of its RD stage
instance (16,042 cells after synthesis), and stands for its 32-operand
instance in the capture path (63,983 cells), which is the same logic per
operand. It has no clock, so the SDC times it against a virtual clock of the
same period.

Spike is not packaged for the project's machines, so the RV32IM programs are
compared with `qemu-riscv32`, the nearest packaged RISC-V simulator.

## Results

Figures from the runs of release 1.0 and, where a row says so, of the error
checking added since. Each names the make target that
measured it. The targets are the customer's requirements.

| Measurement | Target | Result | Make target (test) |
| --- | --- | --- | --- |
| Unit testbenches and top-level tests against the reference model | all pass | 238 passed, 0 failed, none listed as known (run on the coverage builds) | `make COVERAGE=1 test` |
| RV32IM C programs, register writes against qemu-riscv32 | identical | identical for checksum, sort and fir, from the I-TCM and from the cacheable region | `make test` (`checksum`, `sort`, `fir` and their `_cached` runs) |
| Lint and elaboration | clean | clean, 63,499 cells after flattening, every RTL file unchanged by `verible-verilog-format` | `make lint elab` |
| Line and branch coverage of the RTL, unit and top-level tests merged | at least 90% each | 100% of line points (1049 of 1049), 99.9% of branch points (1682 of 1684), eleven waivers | `make COVERAGE=1 coverage` |
| Cover points of the test plan (`dv/cover_points.txt`) | every point hit | 34 of 34 hit, the ten marked top (`c_watch_halt`, `c_step`, `c_exit_joiner_queue_full`, `c_queue_full_create_zero`, `c_lr_drain_meet`, `c_wb_err_wait`, `c_wb_retry`, `c_retry_corrected`, `c_retry_uncorrectable`, `c_drain_dropped`) also in top-level tests | `make COVERAGE=1 coverage` |
| Primary interrupt latency, sampling to first handler issue | at most 14 cycles | 8 cycles | `make test` (`irq_latency`, `target_irq_pri`, `target_irq_pri_bp`, `target_irq_pri_miss`) |
| Latency on a secondary asleep in WFI, other contexts busy | at most 20 cycles | 7 to 12 cycles | `make test` (`target_irq_sec`, `target_irq_sec_bp`, `target_irq_sec_dma`, `target_progress_irq`, `target_irq_sec_miss`) |
| AXI read IDs outstanding at once while an interrupt latency is measured | at least 5 | 5 to 6, at least 5 during 18 of 24 interrupts on a secondary and 12 of 24 on the primary | `make test` (`target_irq_sec_miss`, `target_irq_pri_miss`) |
| Latency on a secondary asleep in a join, other contexts busy | at most 20 cycles | 8 to 11 cycles | `make test` (`target_irq_join`, `target_irq_join_bp`) |
| Bus-error local interrupt latency on a secondary, running or asleep in WFI, other contexts busy | at most 20 cycles | 5 to 6 cycles from the local request and 8 to 9 cycles from the error response, running and asleep | `make test` (`target_irq_local`, `target_irq_local_wfi`) |
| Scheduler local interrupt on joiners while the primary runs, from the first cycle of its condition to the entry and to the first handler issue | 2 cycles, and at most 20 | 2 cycles in all 30 entries, 6 to 11 cycles | `make test` (`sched_irq_latency`, `thread_sched_irq`, `review_r7`) |
| Latency on a running secondary whose packet waits for slot 3 behind the primary | at most 20 cycles | 8 to 9 cycles over 6 interrupts | `make test` (`split_hold_irq`) |
| Slot utilization, FIR primary and three control secondaries | at least 70% | 92.6% | `make test` (`target_util_mix`) |
| Longest wait of a ready secondary operation in free cycles | at most 32 | 2 | `make test` (`target_progress`, `target_progress_dma`, `target_progress_irq`) |
| Primary retire cycles that differ with secondaries, DMA and backpressure | 0 | 0 of about 3,000 packets, also with the secondaries missing in the I-cache | `make test` (`isolation`, `isolation_2`, `isolation_3`, `isolation_icache`) |
| All eight AXI read IDs outstanding at once under backpressure, and primary retire cycles that differ from its run alone | 8, and 0 | 8, in 26 cycles, 0 of 2,015 packets, with the primary's device reads answered at a fixed latency | `make test` (`isolation_reads`) |
| The same with the secondaries creating, joining and exiting threads | 0 | 0 of about 2,950 packets | `make test` (`isolation_thr_1`, `isolation_thr_2`) |
| The same with single and double TCM errors planted in the secondaries' and the DMA's words and code, injected over APB, corrected, scrubbed, faulted and dropped while the primary runs (error checking) | 0 | 0 of 2,912 to 3,176 packets in each `isolation_ecc` test and 0 of 16,003 in each `ecc_iso` test | `make test` (`isolation_ecc`, `isolation_ecc_2`, `isolation_ecc_debug`, `ecc_iso_dtcm_single`, `ecc_iso_dtcm_double`, `ecc_iso_itcm`, `ecc_iso_mixed`) |
| TCM error checking against the reference model: every reader with single and double errors, review cases E1 to E3, scrub, walk, injection, checking off, reset in a walk, a split packet and a debug step | all pass | pass | `make test` (`ecc_dtcm_readers`, `ecc_dtcm_forward`, `ecc_dtcm_rmw`, `ecc_dtcm_init`, `ecc_itcm_readers`, `ecc_ctrl_*`, `ecc_split_step`, `ecc_random_*`) |
| The same with a secondary halted, stepped or interrupted while its packet waits for slot 3 | 0 | 0 of 21,054 packets in each test | `make test` (`split_hold_halt`, `split_hold_irq`) |
| Two-packet loop, cycles per iteration in steady state | 2 | 2 | `make test` (`loop_rate`) |
| Mutants of `dv/mutants.rst`, each against its test | every row killed, at most two waived | 48 killed, 2 waived (2.01, and 8.04 proved equivalent by eqy) and 7.03 a known survivor of 51 rows | `make COVERAGE=1 mutants-ci` |
| Aging bound of an arbiter, boosted requesters included | at most 32 | 19 with four requesters, one or two grants, proved unbounded | `make formal` |
| Every operation issues once, primary issue independent of secondaries | proved | proved unbounded on two contexts | `make formal` |
| Ready queue head is the highest priority and the oldest among equals, a push or pop adds or removes exactly one entry | proved | proved unbounded, four entries | `make formal` |
| Scheduler: identifiers distinct over contexts and queued threads, a create makes exactly one thread held until its exit, a joiner is answered exactly once, by its target's exit | proved, a bounded proof with its depth | holds to depth 10, two contexts, ready queue of four entries, five-bit identifiers | `make formal` |
| D-cache: one MSHR per line and per set, one write-back of a line in flight, refill beats into the way and set their MSHR reserved | proved, a bounded proof with its depth | holds to depth 16, two sets and eight tags, whole-cache walks left out | `make formal` |
| AXI master: a line read ID reused only after its last beat, R beats and B responses to the owner of their ID, a primary device read passed on AR by at most one read already taken and by no later secondary read | proved, a bounded proof with its depth | holds to depth 12 | `make formal` |
| Store buffer: drain in program order, forwarding from the youngest match, no committed entry lost on a kill | proved | proved unbounded, one context's buffer of four entries | `make formal` |
| TCM codecs, each decoder against its encoder for every data word: a clean word comes back unflagged, every single-bit error is corrected and flagged correctable, every double-bit error is flagged uncorrectable and never correctable, check bits follow the H-matrix rule | proved | proved for both codes, complete because the codecs hold no state | `make formal` |
| D-TCM load/store rules with the read-modify-write merge cycle and the scrub, nine configurations | no violation or deadlock | pass, 51,607 to 810,930 states each | `make model` |
| D-cache message and port rules, three configurations | no violation or deadlock | pass, 121k to 1.3M states each | `make model` |
| Setup slack at 2500 ps after synthesis, worst corner, per unit | 0 ps or more | 142.5 ps (merge) to 1331.0 ps, the pipeline as its submodules of `make pnr` (211.2 ps for the trap unit) on the release 1.0 RTL | `make synth-B` |
| Full top after synthesis at 2500 ps: cells, setup slack at WC and BC | 0 ps or more | 663,036 cells and 36 macros, 77.1 ps (WC), 1302.0 ps (BC) | `make synth` |
| Routed blocks at 2500 ps: DRC, setup and hold slack at WC and BC, with the extracted wires | no DRC, no negative slack | 25 blocks pass: the system registers, AXI slave, AXI master, merge unit and scheduler, the D-cache, the D-TCM and five other load/store submodules, the I-cache, I-TCM, packet buffer and fetch port (with its predictor half) of the fetch unit, and the operand bypass, register bank, operand capture, MPU, MAC, divider, EX1 and EX2 stages and trap unit of the pipeline (worst setup 4.6 ps, D-cache; worst hold 3.8 ps, packet buffer). 24 of them are laid out on the current source of the block, among them the merge unit (70.6 ps setup at WC), AXI slave, system registers, I-TCM, fetch port, trap unit, reservation unit and LR.W wait unit. The D-TCM row is of an older source | `make pnr-B` |
| Every block of `make pnr` routed at 2500 ps, setup and hold at WC and BC | every net routed, no DRC, no negative slack | not passed: 25 of 26 blocks pass, and `dkd_pipe_rd` (the RD stage as its own logic, 11,838 ports) has no routed result, its last two runs stopped for memory in detailed routing at 24.3 and 24.4 GB (see `syn/README.rst`) | `make pnr` |
| Synthesized netlist: one top-level test, and reset from X in Icarus | the test passes, every control output known after reset | passed on the netlist of run 10 (the current RTL): no control output unknown in any cycle from the first edge in reset, and the `memory` program ends after 1,969 cycles with its end code, device write and 15 D-TCM words equal to the model | `make gates-run` |

The test figures are from one run of `.ci/run` on the final RTL. The latency
and progress figures come from a checker bound to the merge unit
(`dv/assert/dkd_merge_wait_chk.sv`). It follows every ready secondary
operation until it issues, counting the cycles in which its slot kind was free
to secondaries, asserts that the count never passes 32, and records the first
issue after every interrupt entry. A bus-error interrupt is timed from the
context's local request and from the error response before it, and a
scheduler interrupt from the first cycle in which the reference model finds
its condition. The utilization test prints each kernel's
per-slot rate when it runs alone before it measures the mix. The synthesis figures are before
placement, and `syn/README.rst` has the full table.

## Known issues

Each line is a feature not yet built, a target not yet met, or a weakness
found by a test, a proof or by reading.

- Of the blocks that TCM error checking changed, the D-TCM has not been
  laid out on the current RTL. Its row in `syn/README.rst` is marked older
  source. A run of the D-TCM on the
  current RTL was started and did not finish in three and a half hours. The D-TCM passed
  its release layout only with setup repaired to 300 ps, and its injection
  now adds an XOR and a lowest-bank pick on the RAM write data after the
  bank arbitration.
- A load whose bytes all come from its store buffer still reads its D-TCM
  word and reports that word's error, as the Interface specification says
  (TCM error checking, Reads with an error). A program that stores a whole
  word and loads it before the store drains therefore has the word's
  power-up contents checked. Without a walk, a correct program can set
  `ECC_STATUS`, add to the count and load a scrub from a word that it has
  written. The `memory` program does this at `0x0002043C`. In the
  gate-level run without the walks, and in `make gates-xsim` without them,
  the unknown codeword made the D-TCM's error flags, scrub request and bank
  arbitration unknown, and then the bus outputs. With the walks the run
  passes. The report is not yet suppressed for a fully forwarded load. The
  case was found by tracing the gate-level run, and the project's own
  testbench has no test of it yet.
- The D-TCM scrub and the I-TCM scrub have no wait bound of their own. They
  take a bank only in cycles that DMA leaves free, so a DMA stream to a bank
  holds a scrub off, while the word stays correctable for every reader.
- A secondary read-modify-write can be restarted without limit by drains of
  other contexts that keep writing its word, as in release 1.0. Only the
  restarts by DMA are bounded.
- The D-TCM Murphi model leaves out uncorrectable errors, checking off,
  injection, the walk, error reports and the I-TCM. The rule that a
  read-modify-write restarted once by DMA writes ahead of DMA is not in the
  model. The DMA side of review case E3 rests on the single DMA request
  register, and is checked by the unit and top-level tests only.
- Of the directed cases that the D-TCM Murphi model's planted faults give
  (the LSU model description lists them), only back-to-back byte stores to
  one word run as a top-level test (`ecc_dtcm_rmw`). The primary's byte store
  met by a secondary's full-word store in the next cycle, a byte store
  followed by a full-word store of the same context, and the three scrub
  cases are not yet top-level tests.
- No test forces a secondary load to lose its bank and then meet an error on
  its retry. The random error tests reach it only by chance. Nothing measures
  how long the I-TCM's DMA port can wait while port S fetches.
- The isolation tests with errors inject over APB into the I-TCM only. A
  D-TCM injection is taken by the next drain to any bank, which can be a
  primary drain into a word the primary reads again, and the isolation
  target does not cover the primary's own errors.
- `target_irq_pri_miss` needs five read IDs open before each of its 24
  interrupts. With its program starting a few cycles earlier, because the
  lane-pair DMA port loads the image faster, its 2000 FIR iterations ended
  after 22 interrupts, and release 1.0 also failed at several nearby start
  cycles. The program now runs 3100 iterations, enough for every interrupt
  to wait the testbench's limit of 2000 cycles.
- Two branch points are not hit: the saturation of `ECC_ITCM_COUNT` from a
  sum past 0xFFFF in one cycle (`dkd_ecc_regs.v:157`), and the clean of a
  line whose write-back finishes in that cycle (`dkd_dcache.v:574`), which
  release 1.0 reached and the programs' new timing no longer does.
- Mutant 7.03 survives. It drops the answer term of `thr_fin` in the trap
  unit's commit, which writes a thread operation's result register while the
  operation still waits for the scheduler and holds off interrupt entry for
  the whole wait. Neither `traps` nor `thread_basic` sees it, and no test yet
  reads that register or times an interrupt during such a wait.
- `dkd_dtcm.v` and `dkd_fetch.v` hold about 646 and 645 lines of logic,
  past the 600 at which a module is split. The DMA answer queue that the
  D-TCM and load/store unit testbenches both contain is still written twice.

- The model does not check the identifier 0 of a context started over APB.
  It accepts any value of that context's `tid` CSR, and any `CTX_TID` read
  while the context is not free. The directed thread tests start every thread
  with TCREATE, and only the random thread programs have a context started
  over APB.
- The model times a scheduler local interrupt entry to the cycle only when no
  APB halt, resume, step or primary write came in the 64 cycles before, because
  it does not see the cycle in which such a write changes a context's state.
  Near them it accepts an entry when the condition held in the last 32 cycles.
- At the top level, an exit while a joiner sleeps and the ready queue is full
  (`thread_exit_full`, `thread_queue`) and joins on a halted thread
  (`thread_join_halt`, `review_r18`) are run only at points that the programs
  choose. A halt that meets the target's exit step, or a create or exit that
  meets a halt of the joiner, is left to the random halts of the scheduler's
  unit testbench.
- Drains into the D-cache run at one store per three cycles, as specified and
  as `dcache_drain_rate` measures, because one store or SC.W is in flight from
  its read to its write. A context that stores to the cacheable region faster
  than that waits for free store-buffer entries.
- The model does not know which context's miss or CMO starts a D-cache
  write-back. A test that fails a write-back names the context to charge
  (`+writeback_error_ctx`), and its program lets no other context touch the
  line's set (`dcache_wb_err`).
- The model takes `BUSERR_ADDR` to hold the address of the last error in
  retire order, while the specification leaves the order of the errors of
  different contexts free. Programs therefore read `BUSERR_ADDR` only after
  errors of one context, and the reports themselves are compared with the
  model's, as a set, only in the `buserr` tests.
- A primary that runs from the cacheable region shares the I-cache, its fills
  and the read address channel with the secondaries and loses a fetch cycle to
  each array write of their fills, so its timing depends on them. A missing
  context is released only once its whole line is written, 10 cycles plus the
  bus latency after the miss.
- The four line blocks of `dkd_fetch.v` at lines 110, 114, 122 and 127 are
  waived in `make coverage`, because they are bodies of functions that are
  called only with constant arguments and so are evaluated at elaboration and
  never at run time.
- The model checks the four-cycle bound of a requested halt in `DBG_STATUS`
  only when no packet or interrupt entry of the context retires from the
  cycle in which the halt reaches the trap logic. After such a packet or
  entry the halt is decided only once a cycle neither retires nor flushes,
  and the model does not time that chain, so those halts are checked only
  for where they stop. The random debug tests (`randdbg_*`) make this case
  often, and an interrupt that is due there is accepted up to two cycles
  after the packet that the halt lets through.
- A step of a secondary ends only once its packet has issued whole, and that
  packet needs slots the primary leaves free. A primary that takes the same
  slot every cycle, such as a one-packet loop with a load, store or branch,
  therefore holds the step off for as long as it runs. A halt written during
  such a step is taken at the next boundary and drops the partly issued
  packet (`split_hold_halt`). Likewise a debug read or write of an I-TCM word
  waits, with `pready` low, while the primary fetches from its bank every
  cycle. The debug tests give the primary loops that leave slot 3 and each
  I-TCM bank free at times, and the debug traffic of `isolation_debug` reads
  D-TCM words only.
- A context keeps at most three AXI read IDs busy at once, so
  `target_irq_sec_miss` reaches five read IDs only because the primary joins
  the two busy secondaries and misses in both caches itself. All eight read
  IDs are outstanding at once only in `isolation_reads`, whose memory model
  answers the primary's device reads at a fixed latency and never holds
  `arready` low, because the specification lets a primary device read wait
  behind a read already presented. Its timing comparison therefore says
  nothing of a primary whose device reads meet AR backpressure.
- A halt that a program requests through the system registers and releases
  again before its store drains is not checked at its boundary, because the
  model clears the request when the resume commits. The model does not check
  that a device read which completes after a halt was presented on AXI before
  the halt reached the trap logic.
- The model times an interrupt entry of a secondary against the 20-cycle
  bound only when the context has retired nothing and its interrupt state has
  been left alone for 32 cycles, as when its packet waits for a slot. It
  checks a requested halt in every `DBG_STATUS` read from four cycles after
  the write, but on the state field only, and skips the check while the
  context's oldest packet is a device or system-register load or an SC.W.
  The halted and quiet bit is checked against that bound only in
  `split_hold_halt`, whose secondary has nothing outstanding.
- Debug reads of TCM words are compared with the model only where the tests
  read data of a halted context.
- The top-level random programs use DCLEAN and DFLUSH but not DINVAL, whose
  result depends on whether the line was evicted first.
- The D-cache unit testbench checks the write-back of a DCLEAN, DFLUSH or
  victim against the line in the one cycle that the design description gives,
  but a line of DCLEANALL or DFLUSHALL only against the line as it stood in some
  single cycle of the walk, because the walk's read cycles are not seen at the
  ports.
- The fetch and load/store unit testbenches hold the I-cache and D-cache
  line-read ports idle, so the mutant rows in `dkd_icache.v`, `dkd_dcache.v`
  and `dkd_mshr.v` are run with top-level tests. Each of them rebuilds the
  top-level testbench in `make mutants-ci`, which makes up most of its time.
- Breakpoints are compared in the packet buffers, and MG takes the result from
  a register (`fe_head_bp`). The synthesis of the scheduler, trap unit and
  merge unit together, which put the earlier compare in MG at -158.3 ps with
  500 ps port budgets, has not been run again with the compare moved. In the
  full-top runs since the move no path passes the compare.
- `make pnr` does not pass as a whole. 25 of its 26 blocks are routed and
  pass with the routed wires timed. `dkd_pipe_rd`, the RD stage laid out as
  its own logic with the 11,838 pins of its register banks, bypasses and
  operand capture as ports, has no routed result. Its first run stopped on
  a clock net that the flow had buffered at an output, which `rd_glue.tcl`
  now avoids. Its second and third runs, on cores of 133,313 and
  57,110 um², were stopped in detailed routing at the machine's 24 GB,
  the third also when resumed with 2 threads. Synthesis and layout,
  section Layout, has the figures.
- The routed check of `make pnr` once timed every routed net with its pin
  loads alone, because the extracted wires were not read back into the
  timer. The hold margins of the I-TCM (80 ps), the caches' macro pins
  (80 ps) and the system registers (32 ps) were chosen from those figures.
  They stay, as they only tighten and the passing runs were made with them,
  but they cost hold buffers, and whether those blocks pass at the default
  8 ps with the wires timed was not tried. The D-TCM passes at 8 ps.
- The D-TCM passes setup at WC only with its setup repaired to 300 ps,
  because its routed wires to the far macros of bank 3 take about 170 ps of
  the global route estimate, and with its macros clocked about 400 ps after
  its registers. Its remaining paths from the store drain inputs through
  the bank arbitration to those macros have 79.1 ps of setup slack at WC.
  A register stage at the macro inputs would end both, at the cost of a
  cycle of D-TCM load latency, and was not tried.
- The load/store unit, the fetch unit and the pipeline are laid out as their
  submodules, the RD stage as its own logic with the pins of its register
  banks, bypasses and operand capture as ports. The rest of the logic
  between the submodules (about 32,000 cells in all, most of it the fetch
  unit's return stacks and breakpoint compare and the CSRs around the MPUs)
  is not in any layout. The operand bypass (`dkd_bypass`) is laid out at
  the size of its RD stage instance (16,358 cells after the repairs), and its
  32-operand instance in the capture path (63,983 cells in the full top) is
  the same logic per operand and has no layout of its own.
- On the netlist of the fourth full-top synthesis, `s_apb_pready` stayed
  unknown in every cycle after reset in the gate-level run, while every other
  control output was known and the `memory` program passed. That netlist was
  not kept, and its RTL was never committed on its own, so it cannot be
  rebuilt. Unit netlists of the load/store unit and the system registers on
  the RTL before and after it show that an unknown `sr_valid` would also have
  left `s_apb_pslverr` and `m_axi_arvalid` unknown, so it does not explain the
  run, and no control register without reset was found on the paths. The
  remaining explanation is a mapping of the system registers in that netlist,
  most likely of the debug unit's long operation state, that was not safe for
  unknown values. It could not be confirmed, and no RTL fix is indicated. The
  runs on the netlists of later syntheses pass, that of the current RTL
  (run 10) included.
  Synthesis and layout, section Gate-level run, gives the unit runs.
- The proofs of the scheduler, the D-cache and the AXI master are bounded, at
  depths 10, 16 and 12, because `abc pdr` did not converge on them within
  minutes. The scheduler proof runs at two contexts with five-bit identifiers,
  and the D-cache proof on two sets and eight tags without the whole-cache
  walks (DCLEANALL, DFLUSHALL) and with reset in the first cycle only.
- A second write-back of one line needs two refills, stores and write-backs
  of it, far more than the 16 cycles of the D-cache proof, so the rule of one
  write-back per line is not exercised by the proof, only by the same
  assertion in the D-cache unit testbench and the top-level tests.
- The D-cache takes its set and tag from fixed address bits, so
  `DKD_DC_SET_W` cannot be reduced for a proof. The proof restricts the
  addresses instead and replaces the RAM wrapper with a model of two tag rows,
  which leaves the 512 valid and dirty bits in the model and limits the depth.
- The proofs of the scheduler and the D-cache connect to internal wires by
  name (`rq_valid` and `rq_tid` of `dkd_sched`, the allocation and valid
  wires of `dkd_dcache`, the RAM ports of `dkd_dcache_c1`, the state and line
  registers of `dkd_mshr`). A rename stops the proof with an error until its
  `.sby` file follows.
- The isolation proof of the merge unit (`merge_iso.sby`) keeps the primary
  context fixed for the whole run, so it does not cover the cycles after the
  primary select names another context, in which the new primary can finish
  a packet that it started as a secondary. In its reach task the primary
  select changes only between valid and not valid. A move of the primary select is covered by the reach
  task of `merge_once.sby`, which proves issue once but not isolation.
- The AXI master proof lets a write response arrive once its address is
  accepted, before its data, which is looser than AXI.
- The aging bound of 23 for the ALU pair with eight requesters is simulated
  only, in the merge unit testbench. The proof covers four requesters.
- The program that enters the other secondaries back to back during one wait
  (`target_progress_irq`) keeps every wait far below the bound, also with the
  earlier arbitration. The bound itself is shown by the merge unit testbench
  and the proof.
- A primary that runs a one-packet loop from the I-TCM holds off DMA to that
  bank for as long as it loops. This is specified, and software parks such a
  context in WFI.
- The scheduler local interrupt is timed from the condition cycle that the
  model derives, with the join sleep taken from the state monitor in the
  design, so a sleep reported late and an interrupt late by the same cycle
  would still measure two cycles. The bus-error interrupt is timed on context
  3 only, after a device write error whose response is held 40 cycles, with
  the context spinning or asleep in WFI, never asleep in a join and never
  after a D-cache error.
- Traps and interrupts do not repair the predictor's global history and return
  stack, which costs prediction accuracy only.
- Packets of the cacheable region whose addresses differ only in bits 30:16
  share a BTB tag, and a counter update made while another prediction from the
  same counter is in flight is lost. Both cost prediction accuracy only, and no
  test measures the accuracy of cached code that spans more than 64 KB.
- A D-TCM load of one context that retires within four cycles of another
  context's drain to the same word is accepted with the word from before or
  after that drain, because the testbench does not see the cycle in which the
  load read its bank. An SC.W close to such a drain is accepted either way
  for the same reason. Only `lrsc_meet` takes that cycle from the load/store
  unit, and it requires the SC.W to fail after a drain that came in the cycle
  of its LR.W's bank read.
- The Murphi model bounds the operations of each source to finish within five
  minutes, models one bank, and leaves out device accesses, FENCE, faults and
  interrupt flushes.
- The D-cache models have one way per set and one data value per line, and
  leave out byte lanes, the whole-cache CMOs and store buffers deeper than one
  entry. The port model also leaves out LR/SC, CMOs, FENCE and errors.
- Mutants 2.01 and 8.04 are waived as equivalent, with the reasons in the table.
- Images do not depend on the kernel fragments that the target programs
  include, so `make clean` is needed after editing one.

## CI stage times

`.ci/run` in a fresh clone of the current RTL and tests (later commits change
only documents), on five of the eight cores
(`taskset -c 3-7`, so `nproc` gives 5) with an empty `HOME` while a layout
ran on three others, took 1,452 seconds and exited 0.

| Stage | Time | Result |
| --- | --- | --- |
| lint | 12 s | passed, 67 RTL files unchanged by the formatter |
| test | 332 s | 238 passed, 0 failed |
| elab | 343 s | passed, 63,499 cells, and `make gates-xsim` passed |
| coverage | 7 s | 100% of lines, 99.9% of branches, 34 of 34 cover points |
| formal | 145 s | every proof passed |
| mutants | 609 s | 48 killed, 1 known survivor (7.03) and 2 waived of 51 rows |

The surviving row 7.03 runs its top-level test to the end. Release 1.0 took 732 seconds in a
four-core run (`taskset -c 4-7`) with less beside it: lint 10 s, test 301 s,
elab 11 s, coverage 5 s, formal 126 s and mutants 274 s.

The same script in another fresh clone restricted to two cores (`taskset -c
6,7`, so `nproc` gives 2), while two layouts in turn ran on the other
cores, took 2,415 seconds and exited 0: lint 10 s, test 819 s, elab
378 s, coverage 11 s, formal 254 s and mutants 941 s, with the same results
as above.

The testbenches are compiled at `-O1` (`SIM_OPT`), because at `-O2` gcc spent
minutes on each of the largest evaluation functions and the tests ran no
faster. Verilator's initial processes are moved to the unoptimized classes
(`dv/scripts/cold_classes.py`), and every compiler runs under the job server
of the calling make. With ccache installed, a mutant copy recompiles only the
files its mutant changes, because the copies share the compiler cache of the
tree and are built without Verilator's DFG pass, which renames its
temporaries after any change to the logic. The rows start after one
unmutated top-level testbench has filled the cache.
