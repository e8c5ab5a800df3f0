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
reason for the LP64 fairness figure, are given in section 5.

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
   Cells                                               285,787                 295,231
   Registers                                           71,466                  73,246
   Area (square micrometres)                           134,461                 135,547
   Area of the macros (square micrometres)             95,647                  95,647
   Clock at the layout estimate                        Met, 76 ps to spare     Met, 73 ps to spare
   Worst endpoint before repair (ideal clock,          -599 ps                 -631 ps
   wires by fan-out)
   ==================================================  ======================  ======================

Both variants use the same macros: 32 fakeram7_256x256 for the filter, four
fakeram7_64x256 for the data buffer and one for the atomic operands. An LP64
filter row holds three 72-bit ways in 216 of its 256 bits. Synthesis trades
spare time for area, so the slack at the layout estimate stays small whenever
the clock is met.

The worst endpoints before repair are timed with ideal clocks, wires by
fan-out and high fan-out nets not yet buffered, so they measure how much repair
has to do rather than a path that the layout estimate misses. Earlier runs, before
the port clock of section 3, measured -534 ps in FM32 (hk_retry's grant
reservation count to the tracker wait-list links) and -564 ps in LP64 (the I/O
AWLEN input through the burst check). The table below gives the worst path of
each variant in this release. None has been through
placement, so the layout (section 3) decides whether they close.

.. table:: Worst paths before repair

   =======  ==============================================================  ==========
   Variant  Path                                                            Slack (ps)
   =======  ==============================================================  ==========
   FM32     Walk line register (hk_maint_walk, cur_line) to the next-line   -599
            register (next_line)
   LP64     I/O read slot done flags (hk_io, r_done) to the R queue ID      -631
            register (hk_io_rd, act_id)
   =======  ==============================================================  ==========

Layout
======

``make pnr`` runs the stock OpenROAD-flow-scripts for ASAP7 on the synthesized
netlist of each build, whole, with ``syn/config.mk`` and ``syn/hk_top.sdc``.
The flow places the 37 macros itself with a halo of 2 um, times the slow (WC)
and fast (BC) corners, and routes on M2 to M7. ``syn/pnr_signoff.tcl`` runs
after the final report and ``syn/pnr_report.py`` then fails the target unless
every signal net is routed, the router reports no DRC violation and the worst
setup and hold slack at both corners are zero or more. Flow folders, netlists
and logs stay under ``build/``.

The ports are timed against a virtual clock (``clk_port``) that stands for the
neighbours' registers on the same SoC clock tree. The layout gives it the
arrival of ``clk`` at this block's registers, so a port path is timed as a
path between registers of two blocks fed by one balanced tree. Every port has
its own maximum and minimum delay, each with its reason in the SDC.

The table below lists the layout runs made for this release. All four were of
the FM32 build at full size, about 285,000 cells and 37 macros, on four
threads (run 3 on two), and each was stopped by hand. The LP64 build was
synthesized but not laid out, because the FM32 runs took the time.

.. table:: Layout runs

   ===  ==========================================  ==========================================
   Run  Netlist and constraints                     Outcome
   ===  ==========================================  ==========================================
   1    FM32 of this release, ports timed against   Stopped in clock tree synthesis. Setup met
        the ideal clock                             after the post-tree repair (worst +102 ps,
                                                    io_awready). Hold repair stalled at
                                                    -551 ps on the paths from mem_rdata into
                                                    u_mem.u_rd.r_data_q, because the tree
                                                    delivers clk 492 to 616 ps late at the
                                                    registers while the port minimum counted
                                                    from the ideal edge
   2    FM32 with the I/O ready change below,       Stopped in clock tree synthesis. The port
        ports timed against ``clk_port``            clock was not aligned, because the flow
                                                    variable meant to do it was not taken up,
                                                    so the ports were timed as in run 1. Setup
                                                    after the post-tree repair -5.7 ps on
                                                    seven endpoints (worst mem_wuser), hold
                                                    -674 ps on 65,424 endpoints (worst
                                                    u_mem.u_rd.r_data_q[210] from mem_rdata)
   3    FM32 of this release, ports timed against   Stopped after the floorplan, in which the
        ``clk_port`` aligned by a hook before       hook ran, to leave memory to the
        each step                                   equivalence check below
   4    As run 3                                    Stopped in clock tree synthesis. The tree
                                                    reached the registers 562 to 696 ps after
                                                    the port edge, and ``clk_port`` took an
                                                    early latency of 332 ps and a late one of
                                                    673 ps, one pair for both corners. Setup
                                                    after the post-tree repair -257.7 ps on
                                                    39 endpoints (worst apb_prdata[5]), hold
                                                    -287 ps at the start of hold repair and
                                                    -221 ps after 24 of its passes (worst
                                                    u_ingress.u_dat_fifo.slot_q, then the
                                                    io_rdata and APB outputs)
   ===  ==========================================  ==========================================

In run 1 the worst endpoint after placement was io_awready (-246 ps before
repair). In the RTL, AWREADY depends on ARVALID and ARREADY on AWVALID in the
same cycle when one I/O slot is left, so the path runs from an input port to an
output port and has only the cycle less both port budgets. Run 2 was made on a
netlist in which the two readies take turns cycle by cycle and look at no
valid. That change is not in this release, because ``top/io_random`` seed 2
failed with it in the second simulator (a SnpRespData whose state and data
differ from the model's at cycle 14,863), where the release RTL passes.

Aligning the port clock halved the hold failure but did not remove it, and it
cost setup at the ports, because one early and one late latency serve both
corners, so each port check pairs the tree of one corner with the latency
taken from the other. Either the port clock needs a latency per corner, or
every port needs a register at the block edge with port delays that include
the neighbour's tree.

No run has reached routing, so no figure of routed nets, router DRC, final
slack, area or utilization exists for this release, and ``syn/pnr_signoff.tcl``
and ``syn/pnr_report.py`` have not yet run on a finished layout. They were
tried by hand on the placed design of run 4, where they read every net as
unrouted and a slack for each check and corner. ``make pnr`` fails until the
figures of a routed design are read and met.

``make eqcheck`` proves the routed netlist of each build (``6_final.v``) equal
to its RTL. The reference is written by the synthesis tool from the RTL with
the macros as library cells, so they are compared at their pins, and the stages
kept by ``make synth`` guide the search. Because the reference holds x
constants, which synthesis may give any value, an x of the reference matches
any value of the netlist. No routed netlist exists yet, so the target has not
run on one. It was run by hand, through ``tools/eqcheck.sh``, on the synthesized
netlists of this release. The FM32 netlist was proved equivalent in about 8
minutes on four threads, with registers matched freely rather than one to one
and the 37 macros compared at their pins. The checker's guard against pulses
on clocks and resets is best effort only, which matters little in a design
with one clock and a synchronous reset. The LP64 netlist was proved equivalent
in the same way, in about 11 minutes on two threads.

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
                     5 failed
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

Not run in this release: the formal proofs and coverage measurement. The
synthesized netlist is simulated by ``make gl`` (outside continuous
integration), in the second simulator with the kit's cell models and no timing.
``make gl-reset-fm32`` and ``make gl-reset-lp64`` start the netlist from
unknown values with every input known and idle, hold reset for 8 cycles and
check that each control output is known in every one of the 600 cycles after
it: the link credits and valid, every AXI valid and ready, ``mem_wlast``, APB
PREADY and PSLVERR, and ``irq``. The outputs in the table below may stay
unknown after reset, and are reported without being checked.

.. table:: Outputs that may stay unknown after reset

   =========================================  ===================================================
   Outputs                                    Reason
   =========================================  ===================================================
   ``mem_awaddr``, ``mem_araddr``             Address registers loaded with each request. Their
                                              six offset bits are constant and known
   ``mem_wdata``                              Write buffer data, written with each line
   ``io_bid``, ``io_bresp``                   B queue payload, written with each response
   ``io_rid``, ``io_rdata``, ``io_rresp``,    R queue payload, written with each beat. RLAST is
   ``io_rlast``                               stored with its beat, so it is known only once the
                                              first beat has been queued
   =========================================  ===================================================

``make gl-smoke-fm32`` and ``make gl-smoke-lp64`` run ``smoke`` seed 1 against
the reference model with the netlist bound beside the RTL top
(``dv/gl/hk_gl_shadow.sv``). The netlist takes the RTL's inputs, and each
netlist output must equal the RTL's at every falling clock edge wherever the
RTL holds 0 or 1, data fields only while their channel is valid. The netlist
does not drive the testbench, because the reference model needs the directory
commits that only the RTL shows. As long as the outputs agree, the run is the
one the netlist would make. A netlist copy with one register input changed by
hand was caught by this comparison.

The table below gives the results of these runs on the netlists of this
release.

.. table:: Netlist simulation

   ==================  ==========================================  ==========================================
   Target              FM32                                        LP64
   ==================  ==========================================  ==========================================
   ``make gl-reset``   Passed, the outputs of the table above      Passed, the outputs of the table above
                       unknown, all others known                   unknown, all others known
   ``make gl-smoke``   Passed, no output differed from the RTL     Passed, no output differed from the RTL
   ==================  ==========================================  ==========================================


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
        repair is -599 ps in FM32 and -631 ps in LP64 (``make synth``, section 2), on
        other paths. No layout has reached routing, so no path is shown to close.
   5    A queued walk recall holds its recall tracker from the moment it is queued, not
        only from when it reaches the head of its line as the maintenance work asked. To
        keep a walk over held lines from taking every recall tracker while it waits, a
        recall queues only behind a transaction that has looked up, and a refused pass is
        retried after the next tracker release or 16 cycles, a retry with no hard bound.
   6    The sender checks on responses and data keep, for an invalidation of several
        sharers, the groups of agents it went to, not each agent. A stray answer from an
        agent in a snooped group, or a second answer from a snooped agent, is taken and can
        end the wait early. Only an agent that breaks the protocol sends one.
   7    The formal proofs and the coverage measurement are not done in this release. The
        layout (``make pnr``) was run four times on FM32 at full size and did not reach
        routing (section 3), LP64 was not laid out, and ``make eqcheck`` has not run on
        a routed netlist. The best figures after the clock tree are setup -5.7 ps (run 2,
        on a netlist with one I/O change not in this release) and hold -221 ps (run 4).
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
   12   Review row 16 is run for the Atomic and the victim recall of a line with all eight
        LP64 groups set (``top64/coarse_all_acks``), but not for the I/O write, and the I/O
        tests run on the FM32 build only.
   13   hk_race, at about 870 lines of logic, is above the size at which a module is
        split, and is not split yet.
   14   ``top/io_backpressure`` seed 1 fails (listed as known). An agent ReadUnique accepted
        at the link waits in the inbound request buffer while an I/O write to its line
        enters the trackers and commits first. The specification orders requests to one
        line by their acceptance in one place and, for I/O operations, by the order the
        trackers take them in another. The design follows the second and the reference
        model the first, so the specification must settle which order holds.
   15   ``top/io_same_id`` seed 1 fails (listed as known) through a fault of the test: its
        closing ReadShared commands are sent whatever the agent holds, and in this seed
        agent 4 still holds its line in S from the random traffic.
   16   With the ports timed against the ideal clock, hold fails by up to 674 ps on about
        65,000 endpoints behind the input ports after the clock tree (``make pnr``, runs 1
        and 2), and repair cannot pad them. The tree reaches the registers 490 to 750 ps
        after the port edge. With the ports timed against ``clk_port``, aligned with the
        tree (run 4), hold still fails by 221 ps after 24 repair passes and setup by
        257.7 ps at the ports, because one latency pair serves both corners (section 3).
   17   Two input-to-output paths are combinational: ARVALID to AWREADY and AWVALID to
        ARREADY of the I/O port when one slot is left, and rst_n to AWREADY, ARREADY,
        RVALID and, at placement, APB PRDATA. A change that made the readies alternate without looking at the valids
        failed ``top/io_random`` seed 2 in the second simulator and is not in this release.
   18   ``io_rlast`` is unknown after reset until the first R beat is queued, because it is
        stored with its beat (``make gl-reset``). It is taken as R payload, qualified by
        RVALID.
   ===  ====================================================================================
