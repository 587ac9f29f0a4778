Load/store pipeline model
=========================

The ordering and replay rules of the D-TCM load/store path are checked with a
Murphi model, ``model/lsu_pipe.m``, that follows the RTL cycle by cycle.
``model/run.sh`` builds every configuration with rumur, compiles the verifier
with ``-O2 -mcx16`` and fails when a configuration reports an error or a
deadlock, or runs longer than five minutes. ``bash model/run.sh mutants`` runs
the planted faults listed below.

Model
-----

The model has two contexts, a primary (context 0) and a secondary (context 1),
one D-TCM bank with one or two words, and the DMA port with its request and
skid registers. A word has two byte lanes, and each store, SC or DMA write puts
one data bit on every lane it writes. Each word also carries an error flag,
which stands for a correctable error in its codeword. Each context has a store
buffer of two entries and a waiting operation unit. Slot 3 carries at most one
operation per cycle, so the model keeps a single EX1, EX2 and WB register.

One rule is one clock cycle. Its parameters choose the operation that enters
EX1, a new request at the DMA port, the environment's commit and flush for the
cycle, and a word whose error flag is set at the start of the cycle (at most
``ERRORS`` times per run). The cycle then runs in the order of the RTL:

#. flush of the context by the environment (kill all), and of the younger
   operations of a context whose load enters its wait at WB,
#. commit of store-buffer entries,
#. bank requests and the fixed-priority arbitration with the DMA and drain
   turns,
#. the bank access, with the read-modify-write state of each store-buffer
   entry and of the DMA request register,
#. the scrub register and its candidate,
#. reservations,
#. acceptance at the DMA port and the update of the DMA request and skid
   registers,
#. the EX2 answer (forwarding from the youngest matching entry, bank data or
   wait), the waiting-operation state machine and the retry port,
#. the store buffer update and the pipeline advance.

Read-modify-write
-----------------

A partial write (a byte store drain or a DMA write of one lane) reads its word
in cycle t, corrects and merges it into its own register in t+1, and writes
from t+2 on, when it wins the bank. A full-word write and SC.W write without a
read.

============ ===================== ==============================================
Stage        Cycle                 Bank request
============ ===================== ==============================================
idle         before the read       read
read         t+1, merge            none (the primary keeps its bank, see below)
merged       t+2 and later         write of the merged word
============ ===================== ==============================================

Any write to the word in t+1 or later, other than the scrub's, sends the
read-modify-write back to the idle stage, and it reads again. A store-buffer
entry asks for the bank only while no older entry of its context is in the
read or merged stage, so the next store of a context neither reads nor writes
before the earlier partial store has written, and entries write in program
order. The DMA request register keeps its read-modify-write until its write,
and the next DMA request enters it only then.

The primary's drain asks for its bank also in its merge cycle and is granted
it without an access. The cycle stays free for the primary's own load or
retry, and no other writer can restart the primary's read-modify-write. A
secondary or DMA read-modify-write leaves the merge cycle to any requester.

Errors and the scrub
--------------------

A read gives the word's value, which is the corrected value, and its error
flag. Every write, the scrub's included, clears the flag.

========================== ============================================================
Reader                     With the error flag set
========================== ============================================================
load or LR.W in EX1        waits at WB and is retried, unless every lane it reads is
                           forwarded from its store buffer. An LR.W sets its
                           reservation at the retry
retried load or LR.W       completes with the word
drain or DMA partial write merges the word
DMA read                   returns the word
========================== ============================================================

Each of these reads, when it finds the flag set, loads the scrub candidate
with the word and its value. The candidate is decoded in the next cycle. It
moves to the scrub register if that is empty at the start of the cycle and no
write reaches the word in that cycle, and is dropped otherwise. The scrub
register asks for the bank at the DMA's rank when the DMA request register
does not, and shares the DMA turn bit against secondaries. Any other write to
its word empties it. Its write restarts no read-modify-write and clears no
reservation.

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
when R finishes or is empty. R does not ask for the bank in its merge cycle.
The DMA turn bit, the primary priority and the restart rules act on R. A DMA
write is in its bank in the cycle R finishes, so that is when the ghost memory
takes its lanes and when the reservations of the word are cleared.
``dtcm_dma_rvalid`` and ``dtcm_dma_wdone`` follow later and are not modelled,
because no check depends on them. The order of DMA operations is
checked at the bank instead.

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

=================================== ==============================================================
Check                               Rule
=================================== ==============================================================
no write lost                       every lane of the bank equals a ghost copy that takes the
                                    lanes of each write in the cycle the write is performed
store drained out of order          a drain writes only the oldest entry of its store buffer
load value                          a load returns, on each lane it reads, the ghost memory at its
                                    bank read overlaid with the context's own older stores that
                                    have not drained, oldest first (checked for EX2 forwarding,
                                    EX2 bank data and the retry from WB)
primary never delayed               the primary's load is granted in EX1, and its drain is granted
                                    whenever the primary has no load or retry on the bank
primary read-modify-write restarted no write restarts a read-modify-write of the primary
primary load waits                  only on a partial overlap with its own store buffer or on an
                                    error in its word
SC                                  an SC writes only while the ghost reservation, set by the LR's
                                    error-free bank read or by its retry and cleared by every
                                    write of another context or of DMA to the word, is intact
reservation cleared by a scrub      the reservation equals the ghost reservation, which scrubs
                                    leave as it is
scrub wrote a stale value           the scrub's value equals the ghost copy of its word when it
                                    writes
DMA order                           R finishes the requests in the order of their sequence numbers
DMA request lost                    every request issued is at the port, in S, in R or finished
DMA skid register                   S is full only while R is full
progress                            in the progress configuration, the secondary drain, the
                                    secondary retry and the DMA request in R each finish within
                                    ``BOUND`` cycles in which the primary does not use the bank
no deadlock                         rumur's deadlock detection
=================================== ==============================================================

Configurations
--------------

=========== ===== ====== ====== ======================== ========= ========
Name        Words Values Errors Operations (P / S / DMA) States    Time (s)
=========== ===== ====== ====== ======================== ========= ========
pipe_w1     1     2      0      1 / 2 / 1                490,178   49
pipe_w2     2     2      0      0 / 2 / 1                271,938   95
pipe_fwd    1     2      0      0 / 4 / 0                84,025    10
progress    1     1      0      0 / 4 / 2                810,930   129
dma_queue   1     2      0      0 / 2 / 3                314,291   34
ecc_w1      1     2      1      1 / 2 / 0                153,359   23
ecc_w2      2     2      1      0 / 2 / 0                51,607    22
ecc_primary 1     2      1      2 / 1 / 1                700,729   69
ecc_dma     1     2      1      0 / 2 / 2                425,362   44
=========== ===== ====== ====== ======================== ========= ========

Times are for one run with three verifier threads (``MODEL_THREADS``) on an
eight-core machine shared with other jobs. The whole script, compiles and the
D-cache models included, takes about ten minutes. Every configuration passes.
The budgets of pipe_w1 with one error (1 / 2 / 1) give 1,812,295 states and
took between 182 and 276 s, too close to the limit, so ecc_w1 has no DMA
operation and ecc_primary and ecc_dma bring DMA in.

With one DMA operation a request goes from the port straight to R, and S is
used only in progress, where a second request can be accepted while R is busy.
A request is refused at the port only when S is full, which needs a third DMA
operation, so dma_queue covers that case without the primary. ecc_primary has
two primary stores, so that two read-modify-writes of the primary meet
secondary and DMA writes. ecc_dma allows two DMA writes of one lane to one word.

Planted faults
--------------

``bash model/run.sh mutants`` applies each fault to a copy of the model, runs
the named configuration and fails unless one of the named checks fails. The
whole run takes about two minutes.

======================== ======================================== ============= ===========================
Fault                    Change                                   Configuration Failed check
======================== ======================================== ============= ===========================
drain_reads_ahead        a partial entry reads while an older     pipe_w1       no write lost
                         entry of its context merges, and only
                         other requesters' writes restart
drain_writes_ahead       any entry goes while an older one        pipe_w1       store drained out of order
                         merges, and only other requesters'                     or no write lost
                         writes restart
drain_merge_unwatched    a drain is restarted only by writes in   pipe_w1       no write lost
                         its merged stage, not in its merge cycle
dma_merge_unwatched      the same for the DMA request register    pipe_w1       no write lost
drain_no_restart         no write restarts a drain                pipe_w1       no write lost
dma_no_restart           no write restarts the DMA request        pipe_w1       no write lost
                         register
primary_no_hold          the primary's drain leaves its merge     pipe_w1       primary read-modify-write
                         cycle to others                                        restarted
scrub_not_cancelled      a write to the scrub's word leaves the   ecc_dma       scrub wrote a stale value
                         scrub
scrub_loads_over_write   the candidate is loaded although a write ecc_dma       scrub wrote a stale value
                         reaches its word in its decode cycle
scrub_clears_reservation a scrub clears reservations as DMA does  ecc_w1        reservation cleared by a
                                                                                scrub
forward_oldest           forwarding from the oldest matching      pipe_fwd      forwarded load value
                         entry
skid_overtakes           S moves to R before R finishes           dma_queue     DMA request lost
port_accepts_when_full   the port accepts while S is full         dma_queue     DMA request lost
======================== ======================================== ============= ===========================

Each of the two changes of drain_reads_ahead passes pipe_w1 alone. Without
the wait, the second partial store reads in the merge cycle of the first and
is restarted by the first one's write. Without the restart on the context's
own writes, the wait keeps the second store from reading until the first has
written. The wait is kept because it also holds a full-word store behind an
earlier partial one, and because each restart costs a bank read.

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
* The reservation is taken at the LR's bank read when the read finds no error,
  otherwise at its retry, also when the LR is flushed afterwards. The RTL keeps it pending until the LR's packet commits and drops
  it on a flush, which the model leaves out. The ghost reservation follows the
  model's rule, so the check covers clearing by other writers and not the
  pairing of SC with a committed LR.
* Load data is compared at the bank read or forwarding point, which is where
  the RTL fixes the value.
* Errors are correctable only, and checking is always on. The RTL's decode of
  a read in the cycle after it is modelled only for the scrub candidate. A
  load's wait on an error is decided in EX2 as the wait on a partial overlap
  is.
* The scrub takes the DMA rank only when R does not ask for the bank, so every
  DMA and secondary bound is as it was, and the scrub's own wait has no bound.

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
  The D-TCM unit testbench and an assertion of its checker cover it. With the
  merge cycle, that rule holds only if a DMA write in the merge cycle of the
  restarted read-modify-write is also kept back.
* Uncorrectable errors, checking switched off, injection, the walk, error
  reports and counts, and the I-TCM.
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
   * - primary read-modify-write restarted
     - The primary's byte store reads its word. In the next cycle, which the
       primary leaves free while it merges, a secondary's full-word store to
       the same word drains, and the primary's store must read again.
     - The merge cycle let writers ranked below the primary restart it, so a
       secondary or DMA stream could delay the primary. The primary's drain
       keeps its bank in its merge cycle.
     - The primary's ``sb`` and a secondary's ``sw``, or a full-word AXI
       write, to one word in consecutive cycles. The word holds the bytes of
       both in drain order, and the primary retires in the same cycles as when
       it runs alone. This case is not yet a top-level test.

The planted faults give these directed cases, each checked against the
reference model:

.. list-table::
   :header-rows: 1

   * - Fault
     - Directed case
   * - drain_reads_ahead
     - One context stores bytes 0 and 1 of a word with back-to-back ``sb``
       (also halfword then byte). A load of the word returns both bytes.
   * - drain_writes_ahead
     - ``sb`` to byte 0 of a word, then ``sw`` to the same word from the same
       context. The word equals the ``sw`` value.
   * - drain_merge_unwatched
     - A secondary's ``sb`` to a word whose drain read is followed in the next
       cycle by the primary's ``sw`` to that word. The three bytes that the
       ``sb`` does not write hold the ``sw`` value.
   * - dma_merge_unwatched
     - A one-byte AXI write to a word while a secondary's ``sw`` to that word
       drains in the cycle after the DMA read. The bytes outside the AXI
       strobe hold the ``sw`` value.
   * - scrub_not_cancelled
     - A single error planted in a word, an AXI read of it (corrected beat,
       scrub loaded), then a full-word AXI write of a new value before the
       scrub writes. The word reads back as the new value with no error.
   * - scrub_loads_over_write
     - The same with the AXI read and write reaching the D-TCM in consecutive
       cycles, and with a secondary ``lw`` followed at once by the drain of a
       ``sw`` of another context.
   * - scrub_clears_reservation
     - A secondary's LR.W of a word, then a single error planted in the word,
       a primary ``lw`` of it (corrected, scrub loaded) and the scrub's write.
       The secondary's SC.W succeeds.

The first of these cases runs as the top-level test ``ecc_dtcm_rmw``. The
others are not yet top-level tests.
