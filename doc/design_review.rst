.. ============================================================================
.. design_review.rst  Faults found in the plan and their fixes
.. ============================================================================

#############
Design Review
#############

.. sectnum::

Method
======

The plan was reviewed before design work, independently of its writing and from
the requirements and the plan alone. Concrete cases were worked through it
(operations that meet on the same state, full queues, errors and resets in
mid-operation), its budgets were recomputed, and only faults that could be
shown with a failing case were reported. A second review of the plan, done by
reading only, added six cases. Each case below is given with its severity, the
fix or the reason for none, and the test or run that covers it. Test names are
those of ``dv/tests.list`` (``top/NAME`` runs the top-level testbench with
``+test=NAME``) and of the protocol models (``make model``).

First review
============

The table below lists the faults of the first review.

.. table:: First review

   ===  ==============================================  ==========  =================================================  ==============================
   No.  Failing case                                    Severity    Fix                                                Covered by
   ===  ==============================================  ==========  =================================================  ==============================
   1    CreditGrant overtakes its Retry and is          Hang        Agents count unspent grants per home and spend     top/grant_before_retry,
        dropped                                                     each on their oldest retried request               protocol model
   2    Victim chosen on a line whose request has not   Hang        A line held by any tracker is never a victim,      top/victim_unlooked,
        looked up yet                                               confirmed by a CAM search when the recall          unit dir_pipe, pipeline model
                                                                    tracker is allocated, with a replay on a hit
   3    WriteBack from the owner classed as a           Data loss   Only ReadShared, ReadUnique and CleanUnique from   top/wb_owner,
        protocol error                                              the recorded owner are errors                      top/req_errors
   4    Evict leaves a usable copy while its Comp is    Coherence   A core cannot use a line once its agent sends      top/evict_comp,
        in flight                                                   Evict or WriteBack. Invariants are over usable     protocol model
                                                                    copies
   5    Line released before its memory write is        Stale read  A transaction that writes memory releases its      top/release_write
        visible                                                     line only after the write is in the write buffer
   6    Miss starves when every way of its set is       Unbounded   The miss claims a held way and queues a recall     top/set_full,
        busy                                            wait        behind that line's active transaction              pipeline model
   7    Same-ID I/O reads hold a full set               Deadlock    An I/O read releases its line once its data is     top/io_set_reads
                                                                    in the data buffer
   8    Same-ID I/O writes hold lines in the same       Deadlock    A write looks up only after the previous write     top/io_set_writes,
        loop                                                        with the same ID has released its line             top/io_same_id
   9    Memory read error written back as good data     Corruption  Poison bit per data-buffer line, RUSER and WUSER   top/mem_errors
                                                                    carry poison
   10   Clearing a poisoned way loses coherence         Coherence   A fenced way stays fenced until reset or a         top/dir_ecc, top/fenced_set
                                                                    software flush of every agent
   11   Warm streaming exceeds the one-flit links       Target      None: one header per cycle is required. The cold   top/stream (prints both)
                                                        miss        figure is the target, the warm one is listed
   12   Overload beyond the trackers halves             Target      None: Retry is required. The overload figure is    top/stream (prints it)
        throughput                                      miss        printed
   13   Write path for dirty streams                    Target      Write buffer data in two beat banks                top/dirty_stream
                                                        miss
   14   Fairness test never retries on FM32, and LP64   Target      The test fills the trackers with other traffic.    top/fairness
        cannot reach 32                                 miss        The LP64 miss is listed
   15   Recall trackers limit warm misses               Throughput  A recall may use a free general tracker when all   top/stream
                                                                    8 are busy and no grant is owed
   ===  ==============================================  ==========  =================================================  ==============================

Second review
=============

The table below lists the cases of the second review, all of which held for
the plan.

.. table:: Second review

   ===  ==============================================  ==========  =================================================  ==============================
   No.  Failing case                                    Severity    Fix                                                Covered by
   ===  ==============================================  ==========  =================================================  ==============================
   1    After a double-bit error and the flush, a       Data loss   In a set with a fenced way, WriteData M from an    top/dir_ecc
        dirty WriteBack finds no entry and is dropped               unrecorded requester is written to memory
   2    A line lost to a filter error is later served   Corruption  Misses in a fenced set return CompData I,          top/fenced_set, top/dir_ecc
        as good stale data after one poisoned miss                  poisoned and uncacheable, and commit nothing
   3    Dirty data from an agent clears poison          Corruption  Every data message carries poison. Dirty data      top/dirty_poison
                                                                    replaces the line's poison with its own
   4    Two misses claim the same busy way              Hang or     One claim per way, kept even if the way empties.   top/set_full, unit tracker/claim,
                                                        coherence   Other misses claim another way or wait             pipeline model
   5    Grants rotate by requester, so a retried        Fairness    One grant-queue entry per Retry, depth set by an   top/grant_order, top/fairness,
        request waits behind 93 completions                         8-request limit per agent                          unit tracker
   6    A stalled I/O read channel takes every          Unbounded   I/O holds at most 16 general trackers, with AR     top/io_rready_stall
        general tracker                                 wait        and AW held off at the limit
   ===  ==============================================  ==========  =================================================  ==============================

Review of the I/O, maintenance and LP64 work
============================================

A further review took the requirements, the plan and the specification as they
stood once the FM32 path was built, before the I/O port, the maintenance unit
and the LP64 encoding were designed. It showed the five faults in the table
below, and each fix is part of that work.

.. table:: Review of the I/O, maintenance and LP64 work

   ===  ==============================================  ==========  =================================================  ==============================
   No.  Failing case                                    Severity    Fix                                                Covered by
   ===  ==============================================  ==========  =================================================  ==============================
   16   An LP64 invalidation of a coarse entry can      Coherence   The LP64 ack count holds 0 to 64. Only             top64/coarse_all_acks (Atomic
        need 64 acks, which a counter sized for 63                  ReadUnique and CleanUnique leave out the           and victim recall),
        loads as 0                                                  requester. Atomics, I/O writes, victim recalls     top64/io_coarse_write (I/O
                                                                    and walk recalls snoop every agent of every        writes),
                                                                    set group                                          top64/maint_coarse_walk
                                                                                                                       (range clean and sweep)
   17   I/O reads, I/O writes and range cleans in a     Stale data  An I/O read or write that misses in such a set     top/maint_range_fenced,
        set with a fenced way treat memory as           or lost     gets SLVERR, changes nothing and writes no         top/io_fenced
        current                                         write       memory. Range and sweep status report that a
                                                                    fenced way was met, and it is logged
   18   A maintenance walk cannot finish a full set     Incomplete  The walk stays on a set until every entry to       top/maint_sweep_full,
        in one pass, and a held line replays its        clean or    recall is recalled or has a recall queued          top/maint_range_hot,
        recall forever                                  unbounded   behind its line's head. Done waits for every       top/maint_walk_bound and
                                                        walk        queued recall and its memory write. The wait of    top64/maint_walk_bound
                                                                    a refused pass is bounded by the queue of row 22   (bound of row 22)
   19   A double-bit upset after the flush write and    Coherence   Fences carry a sequence number. The flush          top/maint_fence_flush
        before the sweep reaches its set is cleared                 write captures it, and the sweep clears only
        by that sweep                                               ways fenced before it
   20   LP64: WriteBack from a coarse sharer clears     Coherence   In coarse mode a WriteBack or Evict from a         top64/wb_coarse_cross
        a group bit with live copies in the group                   recorded sharer leaves the group bits
                                                                    unchanged
   ===  ==============================================  ==========  =================================================  ==============================

Walk against victim recalls
===========================

Once the walk was built, its use of the recall trackers was worked through by
hand on the case in the table below. The case was not reviewed independently.
The fix is part of the walk and of the tracker's recall allocation.

.. table:: Walk against victim recalls

   ===  ==============================================  ==========  =================================================  ==============================
   No.  Failing case                                    Severity    Fix                                                Covered by
   ===  ==============================================  ==========  =================================================  ==============================
   21   A walk reaches a set whose twelve ways are all  Unbounded   A pass refused for want of a recall tracker takes  top/maint_walk_bound,
        held and claimed, with all eight recall         walk        the walk's claim, which keeps the next free        assertion a_walk_granted
        trackers busy (eight of the claims). Each                   recall tracker for the walk. Each tracker given
        tracker released first goes through the                     to the walk starts a victims' turn. A walk recall
        install of its claim, then to the victim                    queues behind its line's head whether or not the
        recall of a miss in another set that reaches                head has looked up. A refused pass is issued
        its decision first, and the walk's pass is                  again at once. A walk pass waits at most
        refused again. When a claim's install pass                  A + L + 50 cycles
        heads a line, the walk was also refused
        because that head had not looked up
   ===  ==============================================  ==========  =================================================  ==============================

The walk's claim and the victims' turn of row 21 were later replaced by the
recall queue of row 22, in which the walk takes a ticket like a victim recall
or a claim. The assertions ``a_claim_idle`` and ``a_victim_turn`` went with
them. ``a_walk_granted`` now holds the wait of a refused walk pass to the bound
of section 16.7 of the specification, with A, L and the ticket's position as
the tracker checker measures them, and ``top/maint_walk_bound`` checks the same
wait from the registers.

Review of the closure changes
=============================

The requirements and the plan were reviewed independently, with three changes
about to be made: recall trackers given in age order through a recall queue, a
reset registered at the block edge and copied per unit, and port outputs with
no combinational path from an input port. The four faults below were shown, and
each fix is in the plan and in the design. The review found the 7-cycle
latency, the I/O throughput under the new ready rule and the one-cycle tracker
assignment within budget.

.. table:: Review of the closure changes

   ===  ==============================================  ==========  =================================================  ==============================
   No.  Failing case                                    Severity    Fix                                                Covered by
   ===  ==============================================  ==========  =================================================  ==============================
   22   Nine misses in one set hold tickets, eight are  Starvation  A ticket holder whose pass cannot use its tracker  top/victim_storm,
        given trackers, the first takes the last free   (bound      passes it on at once and keeps its place. The      top64/victim_storm,
        way and the other seven hold their trackers     missed)     bound is stated per round of A + L + 40 cycles     top/maint_walk_bound,
        while they wait for a claim in their set, so a                                                                 top64/maint_walk_bound
        victim recall in another set waits about
        2A + L per round
   23   With fixed latencies each freed I/O slot is     Starvation  The last free slot is offered from the previous    top/io_turns,
        first offered in a cycle that belongs to the                cycle's registered valids, to the waiting          top64/io_turns, assertions of
        same channel, so after 16 completions every                 channel, or to the one not served last when both   the I/O checker
        slot holds a write and reads never get one                  wait, switching only on a handshake
   24   The mesh returns outbound credits from the      Deadlock    Every credit return from the first cycle after     top/reset_credits,
        first cycle after rst_n rises while the egress              rst_n rises is counted                             top64/reset_credits
        counters are still in the registered reset, so
        those returns are dropped and nothing more
        leaves on a channel with two credits
   25   With the reset registered, RVALID and AWVALID   Protocol    Every ready and valid output is gated with the     top/reset_live,
        stay high and a registered PREADY can complete  violation,  block-edge reset register, so it is low from the   top64/reset_live,
        an APB write for two cycles after rst_n is      lost APB    first cycle after rst_n is sampled low. The        top/reset_mid, top64/reset_mid,
        sampled low                                     write       specification names the one cycle in which a       assertion a_gated of the reset
                                                                    transfer can still complete and be lost            checker
   ===  ==============================================  ==========  =================================================  ==============================

Review of the I/O stash
=======================

The requirements and the plan, with the stashing of I/O writes added to it,
were reviewed independently. The stash was worked against agent requests and
their crossings, snoops, I/O reads and writes, victim recalls, full-set claims,
walks, scrub, poison, fences, LP64 coarse entries and reset. No coherence fault
was found, because the line stays busy until the target's StashAck and
StashData leaves only after every invalidation ack is in. The three faults
below were shown, and each fix is in the plan and in the specification.

.. table:: Review of the I/O stash

   ===  ==============================================  ==========  =================================================  ==============================
   No.  Failing case                                    Severity    Fix                                                Covered by
   ===  ==============================================  ==========  =================================================  ==============================
   26   Sixteen stashing writes send B and free their   Bound       A stashing write keeps its I/O slot after B until  top/stash_ack_held,
        I/O slots while their trackers wait for         missed,     its tracker is released, so I/O holds at most 16   top64/stash_ack_held
        StashAck. Sixteen more writes take new          agents      general trackers
        trackers, so I/O holds more than 16 general     retried
        trackers and agent requests are retried
   27   A stashing write misses in a full set while     Unbounded   A stash miss takes an empty way, or a victim only  top/stash_drop_tickets,
        every reserved recall tracker is busy and       B latency   when its pass is given a recall tracker at once    top64/stash_drop_tickets,
        tickets wait. Taking a way as an agent miss                 and the victim's line is not busy. Otherwise the   protocol model
        does gives it a ticket, and its invalidations,              stash is dropped and the write goes on as an
        B and same-ID successor wait rounds of the                  ordinary write, so a stash never takes a ticket,
        queue, where the write without the stash                    claims or replays
        sends B at once
   28   The same-ID rule started a write only after     Conflict    A write looks up once the previous same-ID write   top/stash_same_id,
        the previous one released its line, which                   is visible. The release pass of a declined or      top64/stash_same_id,
        holds it through the stash round trip, and the              poisoned stash is named as the one second commit   protocol model
        commit rule said that every transaction writes              of a transaction
        its entry once, which a declined stash breaks
   ===  ==============================================  ==========  =================================================  ==============================

Review of QoS tracker partitioning
==================================

The requirements and the plan, with the partition of the general trackers by
QoS class added to it, were reviewed independently. Several classes were worked
against Retry and CreditGrant, I/O operations, recalls, register writes in
mid-traffic and faulty credited requests. The allocation decision, the 7-cycle
latency and the flow control after reset were found unchanged. The five faults
below were shown, and each fix is in the plan and in section 10.2 of the
specification.

.. table:: Review of QoS tracker partitioning

   ===  ==============================================  ==========  =================================================  ==============================
   No.  Failing case                                    Severity    Fix                                                Covered by
   ===  ==============================================  ==========  =================================================  ==============================
   29   A class is held at its limit with 40 requests   Deadlock    A CreditGrant is sent in every cycle in which      top/qos_limit_raise,
        queued, and its limit is raised while 50                    some queue head may take a free tracker that is    top64/qos_limit_raise,
        general trackers are free. Grants were sent                 not promised, whether a release, a register write  top/qos_reserve_lower,
        only when a tracker was released, so none                   or a grant given up by an error made it usable     top64/qos_reserve_lower
        follows, and every new request of the class is
        retried behind the owed grants
   30   Reserves of 28 and 28 pass a check of their     Starvation  A limit of 0 and reserves that sum to more than    top/qos_reserve_full,
        sum against 56. With those two classes idle     and I/O     52 are refused, so at least 4 general trackers     top64/qos_reserve_full,
        every free tracker is kept, so class 0, which   hang        lie outside every reserve, and shared trackers go  top/qos_regs, top64/qos_regs
        has no reserve and takes every unmapped value               to the queue heads of all classes in age order
        and the I/O traffic, is retried for good and
        the I/O slots fill. A limit of 0 strands
        requests whose class is already fixed
   31   I/O reads and agent requests share a class      Bound       The reserve is kept for agent requests only. I/O   top/qos_io_reserve,
        with a reserve of 4 and a limit of 8. Eight     missed      operations take only shared trackers, and only     top64/qos_io_reserve,
        I/O reads take the class's trackers and the                 while the class's held and kept trackers together  top/qos_io_classes,
        master stalls R, so every agent request of the              are below its limit                                top64/qos_io_classes
        class is retried while the stall lasts
   32   A check of credited requests that reads "no     Deadlock    Unspent grants are counted per agent and class. A  top/qos_credit,
        grant owed" as "no grant still queued" makes                credited request of a class in which its agent     top64/qos_credit
        every resend a protocol error, and the tracker              has none is a protocol error, and it gives up the
        promised to it is never released. A resend in               agent's unspent grant of the lowest other class,
        the wrong class also lost the grant its agent               if there is one, so that grant's tracker is free
        held                                                        again
   33   Lowering a limit below the class's held count   Assertion   Held plus kept grows only while it is below the    top/qos_random_regs,
        breaks an invariant that held never exceeds     failure,    limit, and stands above it only after the limit    top64/qos_random_regs,
        the limit in a legal run, and raising reserves  undefined   is lowered. Shared is the free trackers that are   formal tracker tasks part_*
        while most trackers are held makes the shared   count       not promised less the kept ones, or 0. Kept        (make formal)
        count negative                                              trackers go to the classes short of their reserve
                                                                    in the age order of their queue heads
   ===  ==============================================  ==========  =================================================  ==============================
