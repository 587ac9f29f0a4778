# Dunkeld-DSP

Dunkeld-DSP is a four-context, four-slot multithreaded VLIW DSP core complex in
Verilog-2005. One primary context issues each of its 128-bit packets whole, and
up to three secondary contexts fill the slots that the primary leaves empty.
Slots 0 and 1 are integer ALUs, slot 2 is the multiply-accumulate slot and slot
3 is load/store and branch. Operations use RV32IM encodings plus a fixed-point
set in the custom opcode space.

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
   +-----------------+-----------------------------+---------+---^----+-+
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
  two-cycle MAC and D-TCM load use, and back-to-back accumulation.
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
- Shared radix-4 divider that parks a secondary divide when the primary needs
  it.
- Precise traps at packet granularity, vectored interrupts from a 64-source
  controller and WFI.
- A 16-region MPU per context, checked beside the I-TCM read for fetch and in
  EX1 for loads and stores, with locked regions that bind M mode.
- Debug over APB: halt, resume and packet step per context, four breakpoints
  and two watchpoints, EBREAK halts, register, accumulator and CSR access of a
  halted context, and word access to the TCMs and the bus.
- AXI4 128-bit master with eight reads outstanding on distinct IDs for cache
  lines and device accesses, AXI4 64-bit slave into both TCMs, APB system
  registers and cycle, issue, retire and stall counters.
- The primary's device reads have their own read ID and the first claim on the
  read address channel. They can still wait behind a secondary read that is
  already presented there, because that read must stay valid until accepted.

The specification is in `doc/`: the design (`doc/design.rst`), the
instruction set (`doc/isa.rst`), the ports and registers (`doc/interface.rst`)
and the review cases (`doc/design_review.rst`). Software sees the block through
`sw/dkd_regs.h`.

## Building and testing

```
make lint test elab formal
```

This is the command that CI runs (`.ci/run`), with `-j` set to the number of
cores, followed by `make mutants-ci`. `make lint` runs Verilator `-Wall` and
slang on the design, `make test` runs the unit testbenches and the top-level
tests of `dv/tests/list.txt` against the reference model, and `make elab`
checks the Yosys elaboration for latches, combinational loops and undriven or
multiply driven nets. `make formal` fails unless every proof passes, and under
`-j` it runs the proof files side by side. `make coverage` runs every test
again on builds with coverage counters and fails below 90% of line or branch
points or on an unhit cover point. The tools come from Debian and the machine
image: Verilator 5.052, slang, Yosys, SymbiYosys with ABC and Boolector,
`gcc-riscv64-unknown-elf` and QEMU.

| Target | Work |
| --- | --- |
| `make coverage` | line, branch and cover-point coverage of the RTL over every test, against `dv/coverage_waivers.txt` and `dv/cover_points.txt` |
| `make formal` | SymbiYosys proofs of the merge unit and the aging arbiter, one make target per `.sby` file |
| `make model` | Murphi models of the D-TCM load/store pipeline and of the D-cache messages and port (apt package rumur) |
| `make mutants` | every row of `dv/mutants.rst`, each on a copy of the RTL |
| `make synth` | synthesis and timing of the full top on ASAP7 at 2500 ps |
| `make pnr` | layout of each unit with the stock OpenROAD flow |

The full top is past 40,000 cells, so `make pnr` lays it out unit by unit from
one configuration and one SDC (`syn/`).

Spike is not packaged for the project's machines, so the RV32IM programs are
compared with `qemu-riscv32`, the nearest packaged RISC-V simulator.

## Results

Figures from the runs of this release. Each names the make target that
measured it. The targets are the customer's requirements.

| Measurement | Target | Result | Make target (test) |
| --- | --- | --- | --- |
| Unit testbenches and top-level tests against the reference model | all pass | 168 passed, 0 failed, none listed as known | `make test` |
| RV32IM C programs, register writes against qemu-riscv32 | identical | identical for checksum, sort and fir, from the I-TCM and from the cacheable region | `make test` (`checksum`, `sort`, `fir` and their `_cached` runs) |
| Lint and elaboration | clean | clean, 59,897 cells after flattening | `make lint elab` |
| Line and branch coverage of the RTL, unit and top-level tests merged | at least 90% each | 99.7% of line points (960 of 963), 99.6% of branch points (1420 of 1426), one line waived | `make coverage` |
| Cover points of the test plan (`dv/cover_points.txt`) | every point hit | 11 of 11 hit (the eleventh, `c_irq_during_step`, read from the same run's counts) | `make coverage` |
| Primary interrupt latency, sampling to first handler issue | at most 14 cycles | 8 cycles | `make test` (`irq_latency`, `target_irq_pri`, `target_irq_pri_bp`, `target_irq_pri_miss`) |
| Latency on a secondary asleep in WFI, other contexts busy | at most 20 cycles | 7 to 12 cycles | `make test` (`target_irq_sec`, `target_irq_sec_bp`, `target_irq_sec_dma`, `target_progress_irq`, `target_irq_sec_miss`) |
| AXI read IDs outstanding at once while an interrupt latency is measured | at least 5 | 5 to 6, at least 5 during 18 of 24 interrupts on a secondary and 12 of 24 on the primary | `make test` (`target_irq_sec_miss`, `target_irq_pri_miss`) |
| Latency on a secondary asleep in a join, other contexts busy | at most 20 cycles | 8 to 11 cycles | `make test` (`target_irq_join`, `target_irq_join_bp`) |
| Bus-error local interrupt latency on a running secondary, other contexts busy | at most 20 cycles | 5 to 6 cycles | `make test` (`target_irq_local`) |
| Slot utilization, FIR primary and three control secondaries | at least 70% | 92.8% | `make test` (`target_util_mix`) |
| Longest wait of a ready secondary operation in free cycles | at most 32 | 2 | `make test` (`target_progress`, `target_progress_dma`, `target_progress_irq`) |
| Primary retire cycles that differ with secondaries, DMA and backpressure | 0 | 0 of about 3,000 packets, also with the secondaries missing in the I-cache | `make test` (`isolation`, `isolation_2`, `isolation_3`, `isolation_icache`) |
| The same with the secondaries creating, joining and exiting threads | 0 | 0 of about 2,950 packets | `make test` (`isolation_thr_1`, `isolation_thr_2`) |
| Two-packet loop, cycles per iteration in steady state | 2 | 2 | `make test` (`loop_rate`) |
| Mutants of `dv/mutants.rst`, each against its test | every row killed, at most two waived | 39 killed, 1 waived, 15 minutes on 8 cores | `make mutants-ci` |
| Aging bound of an arbiter, boosted requesters included | at most 32 | 19 with four requesters, one or two grants, proved unbounded | `make formal` |
| Every operation issues once, primary issue independent of secondaries | proved | proved unbounded on two contexts | `make formal` |
| D-TCM load/store rules, four configurations | no violation or deadlock | pass, 70k to 277k states each | `make model` |
| D-cache message and port rules, three configurations | no violation or deadlock | pass, 121k to 1.3M states each | `make model` |
| Setup slack at 2500 ps after synthesis, worst corner, per unit | 0 ps or more | 71.7 ps (fetch) to 1383 ps | `make synth-B` |
| Full top after synthesis at 2500 ps: cells, setup slack at WC and BC | 0 ps or more | 671,604 cells and 36 macros, -158.2 ps (WC, missed), 1189.6 ps (BC) | `make synth` |
| Routed AXI slave at 2500 ps: DRC, setup and hold slack at WC and BC | no DRC, no negative slack | 0 DRC, setup 1036.4 ps (WC) and 1255.1 ps (BC), hold 20.9 ps (WC) and 2.6 ps (BC) | `make pnr-dkd_axi_slave` |

The latency and progress figures come from a checker bound to the merge unit
(`dv/assert/dkd_merge_wait_chk.sv`). It follows every ready secondary
operation until it issues, counting the cycles in which its slot kind was free
to secondaries, asserts that the count never passes 32, and records the first
issue after every interrupt entry. The utilization test prints each kernel's
per-slot rate when it runs alone before it measures the mix. The synthesis figures are before
placement, and `syn/README.rst` has the full table.

## Known issues

Each line is a feature not yet built, a target not yet met, or a weakness
found by a test, a proof or by reading.

- The specification does not say which thread identifier a context started
  over APB holds. The model leaves such a context out of identifier
  allocation and accepts any value of its `tid` CSR. The directed thread tests
  therefore start every thread with TCREATE, and only the random thread
  programs have a context started over APB.
- The model accepts a scheduler local interrupt entry when the condition held
  in the last 32 cycles, and puts a context to sleep in a join one packet
  early, so an entry that comes a few cycles too early or too late is not
  flagged.
- The corner case of an exit while a joiner sleeps and the ready queue is full,
  and a join on a halted thread, are covered only by the scheduler's unit
  testbench.
- A thread started in a freed context inherits that context's LR.W
  reservation, so an SC.W without an LR.W of its own can succeed.
- The D-cache serves one store or SC.W at a time, from its read to its write,
  so drains into the D-cache run at one per three cycles at best.
- A dropped D-cache drain reported in the same cycle as a D-cache write-back
  error or as another dropped drain, or a D-cache error that meets a device
  write error while another D-cache error waits, loses its `BUSERR` bit and
  address. Drains of several contexts that wait on one failed refill are
  dropped in one cycle, so all but one of them go unreported. The D-cache unit
  testbench counts these drops and accepts them.
- No top-level test resets the complex with D-cache fills and write-backs
  outstanding, and none injects an error on a write-back. The AXI memory model
  of the top-level testbench answers reads and writes of an error window alike,
  so a line in the window never becomes dirty. Both cases are covered only by
  the D-cache unit testbench.
- An error on the write-back of a victim sets the `BUSERR` bit of context 0,
  not that of the context whose miss evicted the line.
- A primary that runs from the cacheable region shares the I-cache, its fills
  and the read address channel with the secondaries and loses a fetch cycle to
  each array write of their fills, so its timing depends on them. A missing
  context is released only once its whole line is written, 10 cycles plus the
  bus latency after the miss.
- The cover points `c_watch_halt` and `c_step` are hit only in the system
  register unit testbench, because the debug unit's checker is not in the
  top-level testbench.
- `make coverage` leaves 9 line and branch points unhit after one waiver.
  Every one of them can be reached by some input, but no test reaches it. They
  are the size clamp of the AXI slave, because no DMA burst is wider than 64
  bits, the completion of an operation that waits past write-back in the commit
  hold of `dkd_trap_ctx.v`, a CMO of a dirty line that cannot start yet and an
  SC.W whose refill fails in `dkd_dcache.v`, and the default state of an MSHR
  in `dkd_mshr.v`.
- `dkd_trap_chk` checks only that the packet in WB is not older than its
  context's PC, because packets of four nops are passed over before WB. A
  packet that reaches WB past an ordinary packet of its context is caught only
  by the comparison of retired packets with the model.
- A halt or step of a secondary is taken only once its partly issued packet
  has finished, and that packet needs slots the primary leaves free. A primary
  that takes the same slot every cycle, such as a one-packet loop with a load,
  store or branch, therefore holds such a halt off for as long as it runs.
  Likewise a debug read or write of an I-TCM word waits, with `pready` low,
  while the primary fetches from its bank every cycle. The debug tests give
  the primary loops that leave slot 3 and each I-TCM bank free at times, and
  the debug traffic of `isolation_debug` reads D-TCM words only.
- The step tests split the four-operation packets of a secondary by running it
  beside a primary that alternates slot pairs, but no test observes that a
  stepped packet actually issued in two parts.
- A context keeps at most three AXI read IDs busy at once, so
  `target_irq_sec_miss` reaches five read IDs only because the primary joins
  the two busy secondaries and misses in both caches itself. No top-level test
  has more than five read IDs outstanding at once, and all eight are reached
  only in the AXI master's unit testbench.
- The model accepts a requested halt after at most six more retired packets,
  a bound that the specification does not state. A halt that a program
  requests through the system registers and releases again is not checked at
  its boundary, because the testbench never sees it.
- Debug reads of TCM words are compared with the model only where the tests
  read data of a halted context.
- The top-level random programs use DCLEAN and DFLUSH but not DINVAL, whose
  result depends on whether the line was evicted first.
- The D-cache unit testbench accepts write-back data that the line held at
  any time in the 256 cycles before the bus took it, because it does not see
  when the write-back read the line. The memory it compares after each flush
  of the whole cache is exact.
- The fetch and load/store unit testbenches hold the I-cache and D-cache
  line-read ports idle, so the mutant rows in `dkd_icache.v`, `dkd_dcache.v`
  and `dkd_mshr.v` are run with top-level tests. Each of them rebuilds the
  top-level testbench in `make mutants-ci`, which makes up most of its time.
- Breakpoints are compared with the head packet in MG, so the compare sits on
  the primary's issue path. A synthesis of the scheduler, trap unit and merge
  unit together puts it at -158.3 ps with 500 ps port budgets on both ends. In
  the full top run it is not among the failing paths.
- `make pnr` has not passed as a whole. The AXI slave routes and passes its
  checks (`make pnr-dkd_axi_slave`), the system register block was stopped in
  detailed routing after 51 minutes, the merge unit as described below, and
  the other units were not run. The synthesized netlist has not been run in a
  gate-level test.
- The full top misses 2500 ps at the WC corner after synthesis by 158.2 ps
  (`make synth`, second run on the complete design). All 1,369 failing
  endpoints lie on one path family: the RD stage's operand bypass, the
  load/store address adder in EX1 and the MPU region compare of the context in
  the same cycle, into the store buffer entries and the pending access
  registers of the load/store unit. The MPU check has not been moved out of
  that cycle. The first run on the complete design missed by 704.6 ps on the
  scheduler, trap unit and merge path, which registers in the trap unit have
  since removed. That run was made before the last fetch change, which
  `make synth-dkd_fetch` times at 71.7 ps of slack on its own.
- The merge unit's layout (`make pnr-dkd_merge`) was stopped in detailed
  routing after global routing reported -9.9 ps of setup slack at WC on a path
  from its inputs to its issue outputs, with 500 ps of each port budget
  spent outside the unit.
- The aging bound of 23 for the ALU pair with eight requesters is simulated
  only, in the merge unit testbench. The proof covers four requesters.
- The program that enters the other secondaries back to back during one wait
  (`target_progress_irq`) keeps every wait far below the bound, also with the
  earlier arbitration. The bound itself is shown by the merge unit testbench
  and the proof.
- A primary that runs a one-packet loop from the I-TCM holds off DMA to that
  bank for as long as it loops. This is specified, and software parks such a
  context in WFI.
- The latency of the scheduler local interrupt is not measured. The bus-error
  interrupt is measured only on a
  secondary that spins in a one-packet loop, and no test has a bus error
  arrive while its context sleeps in WFI.
- Traps and interrupts do not repair the predictor's global history and return
  stack, which costs prediction accuracy only.
- A D-TCM load of one context that retires within four cycles of another
  context's drain to the same word is accepted with the word from before or
  after that drain, because the testbench does not see the cycle in which the
  load read its bank. An SC.W close to such a drain is accepted either way
  for the same reason.
- The Murphi model bounds the operations of each source to finish within five
  minutes, models one bank, and leaves out device accesses, FENCE, faults and
  interrupt flushes.
- The D-cache models have one way per set and one data value per line, and
  leave out byte lanes, the whole-cache CMOs and store buffers deeper than one
  entry. The port model also leaves out LR/SC, CMOs, FENCE and errors.
- CI runs `make lint test elab formal` and the mutants of the units listed in
  `dv/mutants_enabled.txt`. `make coverage` is not in CI, because it builds
  the top-level testbench again with coverage counters and reruns every test.
  It took 56 minutes here beside other runs, against about 50 minutes for the
  rest of CI, which would bring CI close to its limit of 120 minutes.
- Mutant 2.01 is waived as equivalent, with the reason in the table.
- Verilator puts the top-level testbench's test process, with every directed
  test body, into one coroutine of about 157,000 lines of C++, which gcc needs
  about 25 minutes to optimize. It sets the length of every top-level build.
  The mutant copies are therefore built unoptimized.
- Images do not depend on the kernel fragments that the target programs
  include, so `make clean` is needed after editing one.
