Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and once more later by reading the plan and the
requirements. Each case below was worked through the plan and the plan was
fixed. The last column names the test or run that covers the case, or says
that none does yet.

.. list-table::
   :header-rows: 1
   :widths: 5 30 10 35 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A load in the packet after a store to the same word reads memory while the store is still in WB.
     - data corruption
     - The store enters its store buffer in EX2 as an uncommitted entry that forwards to younger loads, is drained after commit and is removed by a flush.
     - ``review_r1``, ``memory``
   * - R2
     - A device read overtakes an earlier device write of the same context, or is answered from the store buffer.
     - data corruption
     - Device and system-register loads never forward and wait for an empty device store queue and every write response.
     - ``review_r2``, ``device``
   * - R3
     - A split secondary packet captures an accumulator while the previous MAC into it is still in flight.
     - data corruption
     - Accumulators are not captured. The MAC reads its accumulator at issue with forwarding in EX2.
     - ``review_r3``
   * - R4
     - A secondary read-modify-write holds a D-TCM bank and delays the primary's drain.
     - isolation
     - A primary access takes the bank. The read-modify-write keeps its read word and finishes later (see R13).
     - ``unit/dtcm``, ``isolation``, ``isolation_2``, ``isolation_3``
   * - R5
     - A finished divide and a held split-packet result write port 2 of one bank in the same cycle.
     - data corruption
     - A finished divide waits in its context's result register until port 2 of the bank is idle.
     - ``div_port``
   * - R6
     - A divide whose packet is flushed still writes its destination, or writes into a new thread after exit.
     - data corruption
     - A divide carries its packet identity and is cancelled when the packet does not commit or the context exits.
     - ``div_flush``, ``div_flush_bp``, ``review_r6``, ``thread_chain``, ``unit/div``
   * - R7
     - Secondaries that create and join with no free context wait forever while the primary runs.
     - hang
     - The scheduler wakes joiners of queued threads with a local interrupt when no context can free.
     - ``review_r7``, ``thread_sched_irq``, ``unit/sched``, and timed from the condition to the entry and the first handler issue ``sched_irq_latency``
   * - R8
     - A joiner reads results still in the exiting thread's store buffer.
     - data corruption
     - Create and exit wait for an empty store buffer and every device write response.
     - ``review_r8``, ``review_r8_bp``, ``thread_chain``, ``thread_basic``, ``thread_exit_full``
   * - R9
     - A predicted-taken packet costs a bubble because the BTB is a one-cycle RAM.
     - target missed
     - The BTB and gshare halves are flops read in F1.
     - ``loop_rate``, ``unit/fetch``
   * - R10
     - A FIR loading every cycle leaves no slot 3 for secondaries, so utilization stays near 50%.
     - target missed
     - The FIR kernel is register-blocked and each kernel's per-slot bound is computed before measurement.
     - ``target_util_mix``
   * - R11
     - The first handler packet needs slot 3 for a jump, and the primary's device read queues behind secondaries.
     - target missed
     - Vectors are four packets apart. The primary's device reads have their own read ID and the first claim on AR.
     - ``target_irq_pri``, ``target_irq_pri_bp``, ``target_irq_sec``, ``target_irq_sec_bp``, ``review_r15_arstall``, ``unit/axi_master``, and with five read IDs outstanding during the measurement ``target_irq_pri_miss``, ``target_irq_sec_miss``
   * - R12
     - A displaced secondary divide restarts from scratch and never finishes under a periodic primary divide.
     - hang
     - A displaced divide keeps its partial quotient and remainder and resumes.
     - ``div_starve``, ``unit/div``
   * - R13
     - A DMA write to a word whose byte store is between its read and its write is lost, and the cancel rule starves the store under a strided primary load.
     - data corruption, hang
     - The read-modify-write keeps its read word across a higher- priority access and restarts from the read only when another writer has written the word in between.
     - ``unit/dtcm``, ``review_r13``, load/store model
   * - R14
     - A thread woken from WFI returns from its handler to the same WFI and sleeps again.
     - hang
     - WFI commits when the context sleeps, so the interrupt enters with mepc at the next packet.
     - ``review_r14``, ``wfi``, ``target_irq_local_wfi``
   * - R15
     - An interrupt flushes a primary device read that is presented on AR but not yet accepted, and its data is lost.
     - data corruption
     - A device read is irrevocable from the first cycle of ARVALID, and its packet commits in the cycle the read completes, before the entry.
     - ``review_r15``, ``review_r15_sparse``, ``review_r15_arstall``, and in every top-level test the trap checker's ``a_wait_done_ends``
   * - R16
     - FENCE completes while a device write has no response, so another context can read the old device value.
     - data corruption
     - FENCE also waits for every device write response of its context, and for every D-cache write-back that a CMO of its context started.
     - ``review_r16``, ``review_r16_bhold``, ``dcache_clean_twice``, ``review_r16_wb``
   * - R17
     - SC.W writes in EX2 and its packet is then flushed by an interrupt, leaving the lock held by nobody.
     - hang
     - SC.W runs from WB when its packet is the oldest, and the packet cannot be flushed from its write until it commits.
     - ``review_r17``
   * - R18
     - Join returns at once when the target sleeps in WFI, is halted or sleeps in its own join.
     - data corruption
     - Join sleeps while the target is queued or holds a context in any state, and returns at once only for an exited or unknown identifier.
     - ``review_r18``, ``thread_chain``, ``unit/sched``, and with halts and resumes over APB ``thread_join_halt``
   * - R19
     - A primary takes slot 3 in every packet while a secondary's split packet waits for slot 3, so an interrupt or debug halt of that secondary never takes effect.
     - hang of interrupt entry and debug halt
     - The entry or halt flushes the partly issued packet, which has committed nothing, and the packet is fetched again and issues from its start after MRET or the resume.
     - ``split_hold_halt``, ``split_hold_irq``, and at random offsets ``randdbg_4``, ``randdbg_25``, ``randdbg_6``, ``randdbg_7``, ``randdbg_p3``, ``randdbg_1``
   * - R20
     - A load that waits at WB completes in a cycle that neither commits its packet nor flushes the context, and its result goes to the hold registers.
     - none, control logic that no input reaches
     - The slot-3 operation that waits issues last, so its packet commits when it completes, and every other cycle flushes. The hold path of a completed wait is removed.
     - the trap checker's ``a_wait_done_ends`` in every top-level test
   * - R21
     - The isolation and issue-once proofs of the merge unit pass while their environment never splits, flushes or moves the primary select.
     - proof that can pass vacuously
     - Each proof has a reach task for a secondary issue beside the primary, a split packet that completes, a flush of a partly issued packet and a change of the primary select, and fails when one is not reached.
     - ``make formal`` (``merge_iso`` and ``merge_once``, task ``reach``)
   * - R22
     - An LR.W bank read meets another context's drain to its granule, and a write-back error report waits for its turn, and no test reaches either.
     - untested logic
     - None needed in the design. Directed tests reach both and the cover points fail ``make coverage`` when they are not hit.
     - ``lrsc_meet`` (``c_lr_drain_meet``), ``buserr_wb_wait`` (``c_wb_err_wait``)
   * - R23
     - A halt pending when a packet that it lets through commits, or when an interrupt entry is made, is taken later than the one-cycle decision was first described.
     - specification
     - The description now states that the halt is decided in the first cycle after such a packet or entry that neither retires nor flushes. The model times only halts that let nothing through.
     - ``randdbg_1`` and the other ``randdbg`` tests
   * - R24
     - One gate-level run left ``s_apb_pready`` unknown after reset on a netlist that was not kept.
     - unknown control output in simulation
     - No RTL cause was found on unit netlists of the RTL before and after it. Its RTL was never committed on its own, so it cannot be rebuilt.
     - unit gate-level runs described in Synthesis and layout, section Gate-level run, and ``make gates-run`` on the later netlists
   * - R25
     - The routed check of each layout extracts the wires into the database but never reads them back into the timer, so every net is timed with its pin loads alone. Routed setup slack comes out too large and routed hold slack too small.
     - sign-off figures wrong
     - The check writes the extracted SPEF, reads it back, and fails when any driver but a dummy load of the clock tree has no extracted wires. The routed blocks were timed again from their routed databases.
     - ``make pnr-B`` (step ``5_4_check``), and the recheck of the routed blocks in Synthesis and layout, section Layout
   * - R26
     - The D-TCM arbitrates its banks on the DMA request inputs, so the path from the AXI slave's registers runs through the bank arbitration to the pins of the far bank macros. The routed D-TCM misses setup at WC by 145.8 ps and 154.8 ps in two runs.
     - 400 MHz not met
     - The D-TCM registers the DMA request, its bank decoded one-hot, before the arbitration, behind a skid register, so the grant depends only on the request and that register. Every access is answered in order by ``dtcm_dma_rvalid`` or ``dtcm_dma_wdone``. The AXI slave matches the answers to bursts and debug words, keeps R beats in order across the TCMs, and sends B after the write-done of every D-TCM write of the burst. A debug memory access completes at its answer.
     - ``make pnr-dkd_dtcm``, unit tests ``dtcm``, ``lsu``, ``axi_slave`` and ``apb_regs``, ``make model`` (``dma_queue``), ``dtcm_traffic``, ``dtcm_traffic_bp``, ``dtcm_rate``, ``dtcm_debug_resume``, ``dtcm_debug_resume_dma``, ``dtcm_debug_mix``, ``dtcm_debug_mix_load``

TCM error checking
------------------

The plan for SECDED checking of both TCMs was reviewed by reading the
requirements and the plan. The cases below were worked through it and the plan
was fixed before the RTL changed.

.. list-table::
   :header-rows: 1
   :widths: 5 30 10 35 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - Code and data are loaded by DMA and context 0 is resumed. Its first byte store to a stack word that nothing has written merges into random check bits, the drain finds the word uncorrectable and drops the store with a bus-error report, and a later byte load of the word faults in a correct program.
     - serious (false errors, lost stores)
     - A DMA load alone no longer counts as initialization. Every word is written whole before it is read or partly written, by the walk, a full-word DMA or debug write, SW or SC.W in the D-TCM, or a 64-bit beat with every strobe set in the I-TCM. Check bits are written also while checking is off.
     - ``ecc_dtcm_init``, the narrow writes into words and pairs never written in ``unit/dtcm`` and ``unit/fetch``, and the gate-level testbench, which walks both TCMs before its image load (``make gates-run``, ``make gates-xsim``)
   * - E2
     - A load in the packet after a store to the same word takes every byte from the store buffer, but the bank word it read as well holds an error. The load waits and completes with the old corrected word, or faults on a double error that the pending store is about to overwrite.
     - data corruption
     - A load whose bytes all come from its store buffer takes them and neither waits nor faults. The error is recorded, and scrubbed when it is correctable.
     - ``ecc_dtcm_forward``, ``unit/lsu``
   * - E3
     - Correction and merging add a cycle, so a read-modify-write reads at t and writes at t+2 with the bank free in between. A second partial write of the same word that reads at t+1 writes over the first one's bytes: two byte stores of one store buffer, two narrow DMA beats into one D-TCM word or I-TCM lane pair, a debug write next to a DMA write. The check bits match, so nothing reports the loss.
     - data corruption
     - A partial write reads only after the earlier write of its requester has written, and restarts from its read when any write other than a scrub reaches its word between its read and its write. The primary's drain keeps its bank in its merge cycle, so it is never restarted. A scrub is cancelled by any other write to its word, also one in the cycle its read is decoded, and clears no reservation.
     - ``ecc_dtcm_rmw`` (byte stores to one word, a byte-wide DMA burst into one word, a debug write meeting DMA), ``ecc_itcm_readers`` (a byte-wide burst into one lane pair), ``unit/dtcm``, ``unit/fetch``, ``make model`` (``ecc_w1``, ``ecc_w2``, ``ecc_primary``, ``ecc_dma``, and the planted faults of ``model/run.sh mutants``)
