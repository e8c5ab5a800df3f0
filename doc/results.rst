.. ============================================================================
.. results.rst  Measured results and known issues
.. ============================================================================

###########################
Measured Results and Issues
###########################

.. sectnum::

Performance targets
===================

The targets are measured by the top-level testbench under ``make test``, and
each test prints its figure in a ``TARGET`` line. The FM32 build runs as the
testbench ``top`` and the LP64 build as ``top64``, with 64 agents. The table
below gives the figures of both builds with the test that measured each one.

.. table:: Performance targets

   ==============================================  ==========  ========  ========  =====================
   Figure                                          Target      FM32      LP64      Test
   ==============================================  ==========  ========  ========  =====================
   Header accepted to memory read issued           7 cycles    3         3         latency
   Header accepted to first snoop at the port      7 cycles    7         7         latency
   Header accepted to first forwarding snoop       7 cycles    7         7         latency
   Completions a request waits behind after its    32          30        62        fairness (LP64
   first Retry, all agents ReadUnique one line                                     missed)
   AXI read data busy, streaming cold misses       90%         100%      100%      stream
   AXI read data busy, warm streaming              90%         66%       66%       stream (missed)
   AXI read data busy, overload past 56 misses     90%         50%       50%       stream (missed)
   ==============================================  ==========  ========  ========  =====================

The warm and overload figures are not targets of the requirements, which set
the cold-miss condition, but they are printed beside it. Their causes, and the
reason for the LP64 fairness figure, are given in section 4.

The I/O port has no performance target. ``make io_throughput`` runs
``top/io_throughput``, which streams 600 full-line reads and then 600
full-line writes, eight IDs in turn, to lines no agent holds, against the
50-cycle memory model. Each figure is the share of cycles, from the first
address handshake to the last response, that carry an R or a W beat. The table
below gives the figures of that run.

.. table:: I/O port throughput, FM32

   ==============================================  ========  ======================
   Figure                                          Measured  Test
   ==============================================  ========  ======================
   I/O read data busy, full-line reads             44%       top/io_throughput
   I/O write data busy, full-line writes           50%       top/io_throughput
   ==============================================  ========  ======================

Synthesis
=========

Both variants of the full design are synthesized by ``make synth``, one run
each (``make synth-fm32`` and ``make synth-lp64``), for the ASAP7 slow corner
(RVT cells, the fakeram7 macros as black boxes) at 425 MHz (2,353 ps), with the
constraints of ``syn/hk_top.sdc``. The table below gives the figures of both.

.. table:: Synthesis, slow corner

   ==================================================  ======================  ======================
   Figure                                              FM32                    LP64
   ==================================================  ======================  ======================
   Cells                                               288,876                 291,354
   Registers                                           71,466                  73,246
   Area (square micrometres)                           134,635                 135,308
   Area of the macros (square micrometres)             95,647                  95,647
   Clock at the layout estimate                        Met, 40 ps to spare     Met, 18 ps to spare
   Worst endpoint before repair (ideal clock,          -534 ps                 -564 ps
   wires by fan-out)
   ==================================================  ======================  ======================

Both variants use the same macros: 32 fakeram7_256x256 for the filter, four
fakeram7_64x256 for the data buffer and one for the atomic operands. An LP64
filter row holds three 72-bit ways in 216 of its 256 bits. Synthesis trades
any spare time for area, so the slack at the layout estimate is near zero
whenever the clock is met.

The worst endpoints before repair sit behind nets of 60 to 70 loads that
synthesis leaves unbuffered until repair, so they measure how much repair has
to do rather than a path that the layout estimate misses. In FM32 it was
-1,265 ps on the same path in a run made before two small changes in other
units. The
table below gives the worst path of each variant. None has been through
placement, so the release's layout run (``make pnr``, not run yet) decides
whether they close.

.. table:: Worst paths before repair

   =======  ==============================================================  ==========
   Variant  Path                                                            Slack (ps)
   =======  ==============================================================  ==========
   FM32     Grant reservation count (hk_retry) to the tracker wait-list     -534
            links
   LP64     I/O AWLEN input through the burst check to the I/O slot         -564
            release flags
   =======  ==============================================================  ==========

Verification
============

The checks below run in continuous integration through ``.ci/run``. The table
gives what each one covers and its result on this release.

.. table:: Checks

   ================  ==================================================================================
   Target            Content and result
   ================  ==================================================================================
   ``make lint``     Verilator ``-Wall`` with and without the bound checkers, and slang, on the FM32
                     and LP64 builds. No warning; each waiver in the source carries its reason
   ``make elab``     The synthesis tool's lint of the whole design with the chip rules, on both
                     builds: no latch, loop, undriven or multiply driven net
   ``make test``     The reference model's self-test, the unit testbenches of hk_tracker with hk_retry
                     and of hk_dir_pipe, and the top-level testbench against the C reference model on
                     both builds, on fixed seeds under Verilator, with a subset also under the second
                     simulator. In a clean clone, 167 runs passed and the two listed in section
                     4 failed. The 33 LP64 I/O and maintenance runs added after that run were
                     run on their own under Verilator: 31 passed and the two listed in section
                     4 failed
   ``make mutants``  36 one-line deliberate faults applied to copies of the RTL
                     (``dv/mutants/mutants.tsv``), three of them drawn for the I/O unit
                     and three for the maintenance unit. In a clean clone, 31 were killed,
                     2 survived as waived equivalents and 3 survived as open rows listed
                     below
   ================  ==================================================================================

The top-level testbench surrounds the block with 32 behavioural L2 agents (64
on the LP64 build), a network model that delays and reorders every message,
including FwdData, an AXI memory model of 50-cycle latency with reordering and
error injection, an AXI I/O master with random IDs, bursts, strobes and
backpressure, and an APB master. The C reference model is written from the
specification as guarded rules over the home, the agents, the I/O operations
and a message multiset. Each cycle it selects the rules that explain the
traffic seen at the ports, several per cycle, and a monitor bound to the
directory pipeline gives it every commit, which must equal the model's entry,
LP64 pointer slots and coarse group bits included. It checks exclusive
ownership, filter coverage, every data value returned to an agent or on the
I/O port against the last value written, the Retry and grant order, and at the
end of each range clean or sweep that every line cached at its start was
recalled with its dirty data in memory. The maintenance tests check every
register, every error class's log record and the interrupt.

The protocol models (``make model``, outside continuous integration) are
described in ``doc/models.rst``. They were not rerun for this release, and
their pipeline model still describes the recall search in P5, where the RTL now
makes it in P4 and registers the result.

Not run in this release: the formal proofs, coverage measurement, the layout
and equivalence of ``make pnr``, and a simulation of the synthesized netlist
in continuous integration. One gate-level run was made by hand: the
synthesized FM32 netlist of the coherent path, started from unknown values in
the second simulator, left reset with every control output known (only
``mem_awaddr``, ``mem_wdata`` and ``mem_araddr`` stayed unknown). It is not
repeatable from a make target yet and predates the I/O and maintenance units.

Known issues
============

Each line below is a missed target, a failing test, a feature not yet built or
a weakness found by review, with its reason.

.. table:: Known issues

   ===  ====================================================================================
   No.  Issue and reason
   ===  ====================================================================================
   1    Warm streaming reaches 66% AXI read data busy (``top/stream``, ``top64/stream``).
        Once agents evict, every miss needs three or four flits on each one-flit link,
        which caps read data at 67% or 50%. One header per cycle is required, so the
        design is not changed.
   2    Overload past 56 outstanding misses reaches 50% (``top/stream``,
        ``top64/stream``). Each retried request costs a Retry and a CreditGrant on the
        outbound link.
   3    LP64 misses the fairness target: ``top64/fairness``, with all 64 agents, measures
        62 against the required 32. With one request per agent on the line and grants in
        age order, the specification's bound for 64 agents is 63, so the design is not
        changed.
   4    Two changes were made for the worst paths of the previous release: the hk_race send
        picks now choose a registered winner per group of eight trackers, and the victim
        line is searched in P4 with the P5 decisions formed from registers (the response
        sender check is registered as well). Those paths left the worst ten, and both
        variants meet the clock at the layout estimate, but the worst endpoint before
        repair is still -534 ps in FM32 and -564 ps in LP64 (``make synth``, section 2), on
        other paths. No layout has been run, so no path is shown to close.
   5    A queued walk recall holds its recall tracker from the moment it is queued, not
        only from when it reaches the head of its line as the maintenance work asked. To
        keep a walk over held lines from taking every recall tracker while it waits, a
        recall queues only behind a transaction that has looked up, and a refused pass is
        retried after the next tracker release or 16 cycles, a retry with no hard bound.
   6    The sender checks on responses and data keep, for an invalidation of several
        sharers, the groups of agents it went to, not each agent. A stray answer from an
        agent in a snooped group, or a second answer from a snooped agent, is taken and can
        end the wait early. Only an agent that breaks the protocol sends one.
   7    The formal proofs, the coverage measurement and the layout (``make pnr``) are not
        done in this release.
   8    Three mutants survive and are open (rows 22, 28 and 31 of ``dv/mutants/mutants.tsv``).
        Each is equivalent at the block's ports by reasoning, as its row says, but no
        equivalence check has proved it and no test sees it. Two more are waived.
   9    The random I/O master never has two writes with different IDs outstanding to one
        line. Their order is free, and when neither snoops, nothing at the ports shows
        which went first, so the reference model could not check the final value.
   10   The reference model gives each SnpCopy of a line to the oldest I/O read of that line
        that has not shown a lookup, in AR order. A read that looked up without a snoop
        shows it only by its data, so until then it is checked against any value the line
        held unowned while it was outstanding.
   11   During a walk, the reference model cannot tell a walk recall from an Atomic that hits
        the same line, because both commit state I and snoop every holder. It takes the
        walk's recall, and leaves such recalls out of the ``WALK_RECALLS`` bound and out of
        the check that every walk recall has ended at DONE. It also stamps a fence when the
        test injects the upset, where the design stamps it when a pass finds it, so the
        fence tests let a pass find each upset before the next FLUSH_DONE write.
   12   hk_race, at about 870 lines of logic, is above the size at which a module is
        split, and is not split yet.
   13   ``top/io_backpressure`` seed 1 fails (listed as known). An agent ReadUnique accepted
        at the link waits in the inbound request buffer while an I/O write to its line
        enters the trackers and commits first. The specification orders requests to one
        line by their acceptance in one place and, for I/O operations, by the order the
        trackers take them in another. The design follows the second and the reference
        model the first, so the specification must settle which order holds.
        ``top64/io_backpressure`` seed 1 fails in the same way (listed as known): an I/O
        read looks up and sends SnpCopy while a credited ReadShared to its line, accepted
        at the link 26 cycles before the read's AR handshake, has not looked up. The port
        trace fits this cause, but the request's place in the home was not observed.
   14   ``top/io_same_id`` seed 1 fails (listed as known) through a fault of the test: its
        closing ReadShared commands are sent whatever the agent holds, and in this seed
        agent 4 still holds its line in S from the random traffic. ``top64/io_same_id``
        seed 1 fails in the same way, with agent 0 (listed as known).
   ===  ====================================================================================
