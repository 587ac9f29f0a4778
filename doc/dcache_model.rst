D-cache protocol models
=======================

The D-cache rules of the design description were checked with two Murphi
models before the cache was built. ``model/dcache_msg.m`` follows the messages
between the cache, its MSHRs, the eviction buffer, the store-buffer drains,
LR/SC and the AXI read and write channels, one message per rule.
``model/dcache_pipe.m`` follows the cache port cycle by cycle. Both run from
``make model`` through ``model/run.sh``, which fails when a configuration
reports an error or a deadlock, or runs past five minutes.

Both models have two contexts, two lines that map to one set, and a set of one
way, so that the two lines evict each other. A line holds one data value. The
AXI slave answers reads and writes of different IDs in any order, and a read
returns memory as it is when the slave serves it. Each context issues a bounded
number of operations, and when all of them are done and everything is idle the
model restarts from reset, so that any other state in which nothing can move is
reported as a deadlock.

Message model
-------------

Each context has a waiting-operation unit (load, LR.W with its commit or flush,
SC.W, DCLEAN, DFLUSH, DINVAL, FENCE) and a one-entry store buffer whose drain
is a separate agent. An MSHR goes through victim, hold and read states, and
its read ends with the last of two beats. An eviction-buffer entry is sent,
written by the slave and answered. A beat for an MSHR that is not reading, a
beat for another line, a write response for an entry that is not written, and
a read ID sent again before its last beat are errors.

Pipeline model
--------------

One rule is one clock cycle, with the AXI slave between cycles. The cycle runs
in the order of the RTL: the port stage C2 compares with the valid and dirty
flops as they are in that cycle, then C1 gives the RAM port to a refill beat,
else to the pending store write, else to the load in EX1, else to one queued
requester (a waiting load, a drain or a victim read), which the rule chooses
freely among those that may request. Every decision in C1 uses the registered
state of the cycle. The tables are the way (tag and data in RAM, valid and
dirty in flops), the C2 register, the pending store write, the wait units, the
store buffers, the MSHRs with their victim read counter, the read IDs and the
eviction buffer. A victim is read in two groups.

Checks
------

================================= ============================================================
Check                             Rule
================================= ============================================================
load value                        a hit returns the ghost value of the line, or the context's
                                  own buffered store (pipeline model: as it was at the read)
refill value                      a refill without error returns the ghost value
memory holds the ghost            a line that is neither dirty in the cache nor in the
                                  eviction buffer has its ghost value in memory
one mshr per line                 no two MSHRs hold one line
one write-back per line           no two eviction-buffer entries hold one line (message model)
line not cached while filled      a line being read is not valid in the cache (message model)
store into its own line           the pending store write finds the line it looked up still
                                  valid, and no second store is in flight (pipeline model)
beat into a valid way             a refill beat never writes a valid way (pipeline model)
sc                                an SC.W writes only if no other context wrote the line after
                                  the LR.W read it (message model)
fence after clean                 a FENCE completes only when memory holds the value that each
                                  DCLEAN or DFLUSH of its context wrote back (message model)
deadlock                          rumur's deadlock detection
================================= ============================================================

A line whose write-back was answered with an error is excused from the data
checks from then on, because its data is lost by design.

Configurations
--------------

========== ============================================================= ========= ========
Name       Setting                                                       States    Time (s)
========== ============================================================= ========= ========
msg        message model, two operations per context                     1,033,620 31
msg_err    message model, refill and write-back errors, no LR/SC         1,318,890 93
dpipe      pipeline model, two operations per context                    120,719   29
========== ============================================================= ========= ========

Every configuration passes. The times are for one run on an eight-core machine
shared with other jobs.

Decisions
---------

* A set has at most one MSHR. A miss to a set whose MSHR holds another line
  retries when that MSHR is done. The victim choice and the tag-row write of a
  refill therefore never meet another refill of the set.
* The victim's valid and dirty bits are sampled and the valid bit cleared at
  its first read. No victim read starts while a store is in flight, that is
  while a drain or SC.W is in C2 or its write is pending.
* A store reads in C1, compares in C2 and writes in a later cycle in which no
  refill beat takes the port. Only one store is in flight at a time.
* A miss that matches an MSHR finishing in the same cycle retries instead of
  joining it, because the wake-up uses the registered waiter state.
* A refill waits while its line is in the eviction buffer or its write-back is
  unanswered. A write-back of a line, from a clean or an eviction, waits while
  another write-back of the same line is unanswered.
* A CMO by address waits while its line has an MSHR or an unanswered
  write-back.
* LR.W arms its reservation at its read. A write of another context disarms it,
  and the reservation is set at commit only if it is still armed.
* A waiting load retries only when no buffered store of its own context
  overlaps it.
* A drain whose refill ends with an error is dropped and reported as a bus
  write error.

Left out
--------

* More than one way per set, the replacement choice and the tag rows shared
  by two ways.
* Byte lanes, so sub-word merges of stores are not checked.
* The whole-cache CMOs. The pipeline model also leaves out LR/SC, CMOs, FENCE
  and errors, and the message model leaves out the cycle timing.
* Store buffers deeper than one entry, interrupt flushes other than of LR.W,
  and more than two contexts.
* CMOs in the port pipeline. Two races of a DFLUSH write-back were found
  in simulation instead: a refill that took the way of a flushed line before
  the write-back had read it, and a drain granted beside the CMO in C2 that
  wrote the line during its write-back. The design description gives the
  fixes.
* Unbounded operation streams. Two operations per context keep every
  configuration under five minutes. With three, the message model does not
  finish in five minutes.

Counterexamples
---------------

.. list-table::
   :header-rows: 1

   * - Failed check
     - Trace
     - Cause and fix
     - Directed case
   * - one write-back per line
     - A context stores to a line and cleans it. While that write-back waits
       for its response, another context stores to the line and cleans it
       again.
     - Two write-backs of one line on different write IDs can reach memory in
       either order, so the older data could win. A write-back of a line now
       waits while another write-back of that line is unanswered, and so does
       a CMO by address.
     - ``dcache_clean_twice``

Faults put into copies of the models are caught as follows.

====================================================== ===================================
Fault                                                  Failed check
====================================================== ===================================
LR.W sets its reservation at commit without arming     sc
refill does not wait for the write-back of its line    refill value
a miss joins an MSHR that finishes in the same cycle   deadlock
a victim read while a drain is in C2                   store into its own line
only the pending write counts as a store in flight     store into its own line
a waiting load retries over its own buffered store     load value
====================================================== ===================================
