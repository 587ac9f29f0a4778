Load/store pipeline model
=========================

The ordering and replay rules of the D-TCM load/store path are checked with a
Murphi model, ``model/lsu_pipe.m``, that follows the RTL cycle by cycle.
``model/run.sh`` builds every configuration with rumur, compiles the verifier
with ``-O2 -mcx16`` and fails when a configuration reports an error or a
deadlock, or runs longer than five minutes.

Model
-----

The model has two contexts, a primary (context 0) and a secondary
(context 1), one D-TCM bank with one or two words, and the DMA port with its
request and skid registers. A word has two byte lanes, and each store, SC or
DMA write puts one data bit on every lane it writes. Each context has a store buffer of two entries and a waiting
operation unit. Slot 3 carries at most one operation per cycle, so the model
keeps a single EX1, EX2 and WB register.

One rule is one clock cycle. Its parameters choose the operation that enters
EX1, a new request at the DMA port and the environment's commit and flush for
the cycle. The cycle then runs in the order of the RTL:

#. flush of the context by the environment (kill all), and of the younger
   operations of a context whose load enters its wait at WB,
#. commit of store-buffer entries,
#. bank requests and the fixed-priority arbitration with the DMA and drain
   turns,
#. the bank access, with the read-modify-write state of each drain and of the
   DMA request register (read, keep, restart when another writer wrote the
   word),
#. reservations,
#. acceptance at the DMA port and the update of the DMA request and skid
   registers,
#. the EX2 answer (forwarding from the youngest matching entry, bank data or
   wait), the waiting-operation state machine and the retry port,
#. the store buffer update and the pipeline advance.

DMA requester
-------------

The DMA requester presents one request at a time at the port and holds it until
``dtcm_dma_gnt``. The bank arbitration sees the request register R, and a skid register S is placed
in front of it. Both registers hold the valid bit, the direction, the word, the
strobes and the value.

======================== =========================================================
Event                    Rule
======================== =========================================================
acceptance               ``gnt = req & !S.valid``, which depends on no arbitration
                         result
R finishes               R is granted for a read, or granted in its write phase
                         (``grant_dma & (!dma.write | dma_phase)``)
R is free                R is empty or finishes in this cycle
accepted request         goes to R when R is free, otherwise to S
S to R                   when R is free and S is full, S moves to R (no request
                         can be accepted in that cycle)
======================== =========================================================

The read-modify-write state of DMA (``dma_rmw``) belongs to R and is cleared
when R finishes or is empty. The DMA turn bit, the primary priority and the
restart rules act on R. A DMA write is in its bank in the cycle R finishes, so
that is when the ghost memory takes its lanes and when the reservations of the
word are cleared. ``dtcm_dma_rvalid`` and ``dtcm_dma_wdone`` follow one cycle
later and are not modelled, because no check depends on them. The order of DMA
operations is checked at the bank instead.

Each request carries a ghost sequence number given when it is presented. Since
the port holds one request until it is accepted, that number is also the
acceptance order. A request in S or at the port waits only for R, so the
progress bound on R and the skid register check together bound the wait of
every DMA request.

Every configuration bounds the number of operations each source may issue.
When all of them are done and the pipeline and buffers are empty, the model
restarts from reset, so that any other state in which nothing can move is
reported as a deadlock.

Checks
------

========================= ===================================================================
Check                     Rule
========================= ===================================================================
no write lost             every lane of the bank equals a ghost copy that takes the lanes
                          of each write in the cycle the write is performed
load value                a load returns, on each lane it reads, the ghost memory at its
                          bank read overlaid with the context's own older stores that
                          have not drained, oldest first (checked for EX2 forwarding,
                          EX2 bank data and the retry from WB)
primary never delayed     the primary's load is granted in EX1, and its drain is granted
                          whenever the primary has no load or retry on the bank
primary load waits        only on a partial overlap with its own store buffer
SC                        an SC writes only while the ghost reservation, set by the LR's
                          bank read and cleared by every write of another context or of
                          DMA to the word, is intact
DMA order                 R finishes the requests in the order of their sequence numbers
DMA request lost          every request issued is at the port, in S, in R or finished
DMA skid register         S is full only while R is full
progress                  in the progress configuration, the secondary drain, the
                          secondary retry and the DMA request in R each finish within
                          ``BOUND`` cycles in which the primary does not use the bank
no deadlock               rumur's deadlock detection
========================= ===================================================================

Configurations
--------------

=========== ===== ====== ======================== ========= ========
Name        Words Values Operations (P / S / DMA) States    Time (s)
=========== ===== ====== ======================== ========= ========
pipe_w1     1     2      1 / 2 / 1                348,061   18
pipe_w2     2     2      0 / 2 / 1                207,915   25
pipe_fwd    1     2      0 / 4 / 0                70,425    5
progress    1     1      0 / 4 / 2                503,429   47
dma_queue   1     2      0 / 2 / 3                213,390   12
=========== ===== ====== ======================== ========= ========

Times are for one run on an eight-core machine, shared with other jobs, with
rumur's default thread count. The whole script, compiles and the D-cache
models included, takes about three minutes. Every configuration passes.

With one DMA operation a request goes from the port straight to R, and S is
used only in progress, where a second request can be accepted while R is busy.
A request is refused at the port only when S is full, which needs a third DMA
operation, so dma_queue covers that case without the primary.

Five faults put into copies of the model are caught:

========================================== ============= ====================
Fault                                      Configuration Failed check
========================================== ============= ====================
drain read-modify-write ignores the writer pipe_w1       no write lost
DMA read-modify-write ignores the drain    pipe_w1,      no write lost
                                           dma_queue
forwarding from the oldest matching entry  pipe_fwd      forwarded load value
S moves to R before R finishes             progress,     DMA request lost
                                           dma_queue
the port accepts while S is full           dma_queue     DMA request lost
========================================== ============= ====================

The fourth fault also fails the DMA order check in dma_queue when the
lost-request invariant is removed.

The progress configuration uses a single data value and ``BOUND`` = 12.
Secondary choices are loads of lane 0 or the whole word, stores of either lane
or the whole word, LR and SC. The primary loads whole words and stores lane 1
or the whole word. DMA reads, writes lane 0 or writes the whole word.

Decisions
---------

* The primary commits every packet at WB because it issues whole packets. A
  secondary store may stay uncommitted for any number of cycles, as a split
  packet allows, but it commits at the latest when the next operation of its
  context reaches WB.
* LR and SC are serial, so they issue only when their context has nothing in
  EX1 to WB, no waiting operation and no uncommitted entry, and nothing of the
  context issues behind them until they leave WB.
* A context issues again from the cycle after its waiting operation is done.
  The RTL needs at least two more cycles, so the model allows more
  interleavings than the RTL has.
* The reservation is taken at the LR's bank read, also when the LR is flushed
  afterwards. The RTL keeps it pending until the LR's packet commits and drops
  it on a flush, which the model leaves out. The ghost reservation follows the
  model's rule, so the check covers clearing by other writers and not the
  pairing of SC with a committed LR.
* Load data is compared at the bank read or forwarding point, which is where
  the RTL fixes the value.

Left out
--------

* Device and system-register accesses, FENCE and faults.
* More than one bank, so a write to another word of the same 16-byte granule
  in the same cycle as an LR read or SC write is not covered.
* Interrupt flushes of the primary and the ``ls_wb_go`` hold while an
  interrupt is pending.
* Round-robin between several secondaries, and primary-select changes.
* Unbounded operation streams. The operation budgets keep each configuration
  under five minutes, so the progress check shows the local bound of every
  turn and not freedom from starvation over any length of traffic. Forwarding
  between two buffered stores needs three secondary operations and is covered
  by pipe_fwd only, without the primary or DMA.
* The rule that a read-modify-write restarted once by DMA writes ahead of DMA.
  The D-TCM unit testbench and an assertion of its checker cover it.
* The answer stage of the DMA port (``dtcm_dma_rvalid``, ``dtcm_dma_rdata``
  and ``dtcm_dma_wdone``) and the AXI slave that shares the port between bursts
  and debug accesses.

Counterexamples
---------------

.. list-table::
   :header-rows: 1

   * - Failed check
     - Trace
     - Cause and fix
     - Directed case
   * - secondary drain starved
     - A secondary drain of a partial store waits while secondary loads take
       the bank in every cycle that DMA does not.
     - Secondary loads and retries ranked above secondary drains with no turn,
       so a steady stream of them starved every drain of the bank. A secondary
       drain now wins over secondary loads at least every other cycle in which
       both want the bank.
     - ``dma_turn_round(1)`` in the D-TCM unit testbench: secondary loads and
       retries in every cycle with drains and DMA on one bank, each drain done
       within 60 cycles.
