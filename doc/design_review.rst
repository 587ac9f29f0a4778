Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and once more later by reading the plan and the
requirements. Each case below was worked through the plan and the plan was
fixed. The last column names the test or run that covers the case, or says
that none does yet.

==== ======================================================== ============= ============================================================== ==============================
Case Failing case                                             Severity      Fix                                                            Covered by
==== ======================================================== ============= ============================================================== ==============================
R1   A load in the packet after a store to the same word      data          The store enters its store buffer in EX2 as an uncommitted     not yet covered
     reads memory while the store is still in WB.             corruption    entry that forwards to younger loads, is drained after
                                                                            commit and is removed by a flush.
R2   A device read overtakes an earlier device write of the   data          Device and system-register loads never forward and wait for    not yet covered
     same context, or is answered from the store buffer.      corruption    an empty device store queue and every write response.
R3   A split secondary packet captures an accumulator while   data          Accumulators are not captured. The MAC reads its accumulator   not yet covered
     the previous MAC into it is still in flight.             corruption    at issue with forwarding in EX2.
R4   A secondary read-modify-write holds a D-TCM bank and     isolation     A primary access takes the bank. The read-modify-write keeps   not yet covered
     delays the primary's drain.                                            its read word and finishes later (see R13).
R5   A finished divide and a held split-packet result write   data          A finished divide waits in its context's result register      not yet covered
     port 2 of one bank in the same cycle.                    corruption    until port 2 of the bank is idle.
R6   A divide whose packet is flushed still writes its        data          A divide carries its packet identity and is cancelled when     not yet covered
     destination, or writes into a new thread after exit.     corruption    the packet does not commit or the context exits.
R7   Secondaries that create and join with no free context    hang          The scheduler wakes joiners of queued threads with a local     not built (scheduler
     wait forever while the primary runs.                                   interrupt when no context can free.                            thread operations)
R8   A joiner reads results still in the exiting thread's     data          Create and exit wait for an empty store buffer and every       not built (scheduler
     store buffer.                                            corruption    device write response.                                         thread operations)
R9   A predicted-taken packet costs a bubble because the BTB  target        The BTB and gshare halves are flops read in F1.                not yet covered
     is a one-cycle RAM.                                      missed
R10  A FIR loading every cycle leaves no slot 3 for           target        The FIR kernel is register-blocked and each kernel's per-slot  not yet covered
     secondaries, so utilization stays near 50%.              missed        bound is computed before measurement.
R11  The first handler packet needs slot 3 for a jump, and    target        Vectors are four packets apart. The primary's device reads     not yet covered
     the primary's device read queues behind secondaries.     missed        have their own read ID and the first claim on AR.
R12  A displaced secondary divide restarts from scratch and   hang          A displaced divide keeps its partial quotient and remainder    not yet covered
     never finishes under a periodic primary divide.                        and resumes.
R13  A DMA write to a word whose byte store is between its    data          The read-modify-write keeps its read word across a higher-     not yet covered
     read and its write is lost, and the cancel rule starves  corruption,   priority access and restarts from the read only when another
     the store under a strided primary load.                  hang          writer has written the word in between.
R14  A thread woken from WFI returns from its handler to the  hang          WFI commits when the context sleeps, so the interrupt enters   not yet covered
     same WFI and sleeps again.                                             with mepc at the next packet.
R15  An interrupt flushes a primary device read that is       data          A device read is irrevocable from the first cycle of           not yet covered
     presented on AR but not yet accepted, and its data is    corruption    ARVALID, and its packet commits before the entry.
     lost.
R16  FENCE completes while a device write has no response,    data          FENCE also waits for every device write response of its        not yet covered
     so another context can read the old device value.        corruption    context.
R17  SC.W writes in EX2 and its packet is then flushed by an  hang          SC.W runs from WB when its packet is the oldest, and the       not yet covered
     interrupt, leaving the lock held by nobody.                            packet cannot be flushed from its write until it commits.
R18  Join returns at once when the target sleeps in WFI, is   data          Join sleeps while the target is queued or holds a context in   not built (scheduler
     halted or sleeps in its own join.                        corruption    any state, and returns at once only for an exited or unknown   thread operations)
                                                                            identifier.
==== ======================================================== ============= ============================================================== ==============================
