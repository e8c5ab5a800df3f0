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

   ===============================================  ==========  ========  ========  =====================
   Figure                                           Target      FM32      LP64      Test (make test)
   ===============================================  ==========  ========  ========  =====================
   Header accepted to memory read issued            7 cycles    3         3         latency
   Header accepted to first snoop at the port       7 cycles    7         7         latency
   Header accepted to first forwarding snoop        7 cycles    7         7         latency
   Completions waited behind after the first Retry  32          30        62        fairness (LP64
                                                                                    missed)
   AXI read data busy, streaming cold misses        90%         100%      100%      stream
   AXI read data busy, warm streaming               90%         66%       66%       stream (missed)
   AXI read data busy, overload past 56 misses      90%         50%       50%       stream (missed)
   ===============================================  ==========  ========  ========  =====================

The fairness test runs all agents with ReadUnique to one line for 20,000
cycles and prints the most commits of that line's entry by other transactions
that fell between a request's first Retry and the commit that made its agent
the owner.

The streaming target is met with cold misses. Warm streaming and overload are
held to the same 90% and miss it. Their causes, and the reason for the LP64
fairness figure, are given in section 6.

The I/O port has no performance target. ``make io_throughput`` runs
``top/io_throughput``, which streams 600 full-line reads, then 600 full-line
writes, and then 600 full-line writes that each stash in an idle agent, eight
IDs in turn, to lines no agent holds, against the 50-cycle memory model. Each
figure is the share of cycles, from the first address handshake to the last
response, that carry an R or a W beat. The table below gives the figures of
that run. ``top64/io_throughput`` in ``make test`` gives the same three figures.

.. table:: I/O port throughput, FM32

   ==============================================  ========  ======================
   Figure                                          Measured  Test
   ==============================================  ========  ======================
   I/O read data busy, full-line reads             43%       top/io_throughput
   I/O write data busy, full-line writes           50%       top/io_throughput
   I/O write data busy, every write stashing       50%       top/io_throughput
   ==============================================  ========  ======================

A stashing write sends B once it is visible, as an ordinary write does, and
holds its I/O slot and its tracker for the round trip of StashData and
StashAck beyond that. In this stream the slots were not the limit, so the
stash left the write figure unchanged.

The requirements give no figure for the stash. Every run that asks for
stashes prints their outcomes, as counted by the reference model from the
ports, in ``INFO`` lines. The table below gives them for the random I/O test,
which asks for a stash on 30% of its writes, to random targets, and has the
agents decline 5% of the stashes they could take.

.. table:: Stash outcomes of the random I/O test (``make test``)

   =====================  ==========  ==========  ==========  ==========
   Run                    Requests    Accepted    Declined    Dropped
   =====================  ==========  ==========  ==========  ==========
   ``top/io_random 1``    147         95          52          0
   ``top/io_random 2``    171         105         66          0
   ``top64/io_random 1``  243         159         84          0
   ``top64/io_random 2``  228         138         90          0
   =====================  ==========  ==========  ==========  ==========

The declines beyond the 5% drawn at random come from the agent rule: the
target had a request of its own outstanding on the line, or an Evict or
WriteBack pending, when StashData arrived. None of these runs drops a stash at
the lookup. The drop cases are reached by the directed ``stash_drop_*``
tests.

The targets above are unchanged by the QoS partition: ``fairness``,
``stream`` and ``latency`` run with the reset partition, one class, and
measure the figures of the stash release. The requirements give no figure for
the partition. Its directed tests print their waits in ``TARGET`` lines with
the bound that the specification derives (section 10.2.8 of the interface
specification), evaluated from quantities the test measures. The table below
gives the waits from a Retry to the CreditGrant that answers it.

.. table:: Grant waits under the partition (``make test``)

   =======================================================  ============  ============
   Run and class                                            FM32          LP64
   =======================================================  ============  ============
   ``qos_flood``: class 2 (reserve 8) against class 1       318 of 1,580  864 of 5,306
   flooding at its limit, worst wait against bound (a)
   ``qos_reserve_full``: class 0 (no reserve) beside        984 of        2,251 of
   reserves that sum to 52, worst wait against bound (b)    71,424        254,928
   ``qos_deep``: 64 agents in four classes, 460 queue       not run       22,504 of
   entries at the peak, class 0 worst wait against (b)                    93,357
   ``qos_limit_raise``: first grant after a raised limit    2 of 2        2 of 2
   with the block idle, cycles from the second cycle
   after the write's edge
   =======================================================  ============  ============

In ``qos_flood`` class 1 is retried 2,335 times (FM32) while class 2 keeps its
reserve, and in ``qos_limit`` a class whose limit is lowered from 20 to 6 in
mid-traffic drains to its new limit in 105 cycles and takes no tracker until
then. ``qos_recall_shared`` keeps 40 trackers in one class's reserve while
victim recalls run, and 6 of its recalls take a shared general tracker without
a Retry of that class.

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
   Cells                                               324,739                 341,800
   Registers                                           79,152                  82,297
   Area (square micrometres)                           139,366                 141,523
   Area of the macros (square micrometres)             95,647                  95,647
   Clock at the layout estimate                        Met, 6 ps to spare      Met, 46 ps to spare
   Worst endpoint before repair                        -621 ps                 -489 ps
   Timed paths from an input port to an output port    None                    None
   ==================================================  ======================  ======================

Both variants use the same macros: 32 fakeram7_256x256 for the filter, four
fakeram7_64x256 for the data buffer and one for the atomic operands. An LP64
filter row holds three 72-bit ways in 216 of its 256 bits. Synthesis trades
spare time for area, so the slack at the layout estimate stays small whenever
the clock is met.

The worst endpoints before repair are timed with ideal clocks, wires by
fan-out and high fan-out nets not yet buffered, so they measure how much repair
has to do rather than a path that the layout estimate misses. Release 1.0
measured -501 ps in FM32 and -586 ps in LP64, the I/O stash -613 ps and -591
ps, and the QoS partition -608 ps and -533 ps. The table below gives the worst
path of each variant of this release, which mends the I/O turn and the
maintenance pass waits and constrains every port. Both builds were laid out
from these netlists (section 3).

.. table:: Worst paths before repair

   =======  ==============================================================  ==========
   Variant  Path                                                            Slack (ps)
   =======  ==============================================================  ==========
   FM32     P4 operation register of the filter pipeline (hk_dir_pipe,      -621
            p4_op) to the trackers' victim match register (vic_match_q)
   LP64     Current line of the maintenance walk (hk_maint_walk,            -489
            cur_line) to its next-line register (next_line)
   =======  ==============================================================  ==========

Neither path was changed by the mends, and no register that they added is
among the worst ten endpoints before repair of either build
(``worst_endpoints.rpt`` of ``make synth``). At the layout estimate the latest
path of FM32 runs in the maintenance walk from ``first_line`` to ``span``, and
that of LP64 in the Retry unit from a registered class eligibility flag
(``elig``) through the next-state counts to the registered admission flags
(``alloc_ok``). Both meet the clock.

``make synth`` fails on either build when any timed path runs from an input
port to an output port. The synthesis script reports every output that an
input reaches, and the target also fails when that report is missing or holds
a line it cannot read. The target then times the netlist against the
constraints and fails when a port other than the clock lacks a minimum or
maximum delay or an endpoint has no timing check, listing them in
``unconstrained.rpt``. Both builds of this release pass both checks.

Layout
======

``make pnr`` runs the stock OpenROAD-flow-scripts for ASAP7 on the synthesized
netlist of each build, whole, with ``syn/config.mk`` and ``syn/hk_top.sdc``.
The flow places the 37 macros itself with a halo of 10 um beside each macro
and 4 um above and below, times the slow (WC) and fast (BC) corners, and routes
on M2 to M7. ``syn/pnr_signoff.tcl`` runs after the final report and
``syn/pnr_report.py`` then fails the target unless every signal net is routed,
the router reports no DRC violation, every port but the clock has minimum and
maximum delays and every endpoint a timing check in the mode of each corner,
and the worst setup and hold slack at both corners are zero or more. A figure
that is missing or cannot be read also fails it. Each build keeps its flow
folder under ``build/pnr/``. The layout run keeps no checkpoint within a step,
so a stopped run goes on from its last finished step and runs the stopped step
again from its start. A change of the netlist or of the layout settings starts
the run afresh.

The ports are timed against a virtual clock (``clk_port``) that stands for the
neighbours' registers on the same SoC clock tree. Each corner is timed in a
timing mode of its own (``syn/pnr_modes.tcl``), and in each mode the port
clock takes the arrival of ``clk`` at this block's registers at that corner,
so every port check pairs this block's tree with the neighbour's tree of the
same corner. The port budgets are those of the SDC: 940 ps outside the block
on each side, 50 ps minimum and 60 ps of uncertainty.

Hold repair pads the paths from the input ports and between registers with
the library's hold buffers (HB1xp67 to HB4xp67), which the platform's list of
barred cells would otherwise exclude. Repair aims 40 ps above zero, because
routed wires moved hold checks at BC by up to 24 ps in earlier runs, and hold
is not repaired again after detailed routing. rst_n is registered at the block
edge and each unit takes its reset from a register of its own, so the reset
port feeds one register rather than every register of the block.

The table below gives the sign-off figures of the final run of each build,
on the RTL of this release with every port constrained, as
``syn/pnr_report.py`` read them. Each run used four threads, and the two
builds ran at the same time while tests and proofs shared the machine.

.. table:: Layout sign-off figures (``make pnr-fm32``, ``make pnr-lp64``)

   ================================  ==================================  ==================================
   Figure                            FM32, ports attempt 1               LP64, ports attempt 1
   ================================  ==================================  ==================================
   Signal nets                       541,748                             559,733
   Unrouted signal nets              0                                   0
   Router DRC violations             0                                   0
   Ports and endpoints without       0 and 0 at WC, 0 and 0 at BC        0 and 0 at WC, 0 and 0 at BC
   constraints
   Worst setup slack, WC             +168.1 ps                           +173.4 ps
   Worst hold slack, WC              +64.6 ps                            +82.4 ps
   Worst setup slack, BC             +766.6 ps                           +740.8 ps
   Worst hold slack, BC              +14.6 ps                            +9.0 ps
   Clock insertion delay, WC         423.9 to 567.1 ps                   562.8 to 699.1 ps
   Clock skew, WC                    143.2 ps                            136.3 ps
   Clock insertion delay, BC         259.5 to 348.4 ps                   355.4 to 435.3 ps
   Clock skew, BC                    88.9 ps                             79.9 ps
   Standard cells                    573,476                             584,648
   Standard cell area                62,628 um2                          65,332 um2
   Macros and their area             37, 97,156 um2                      37, 97,156 um2
   Core area                         351,938 um2                         357,212 um2
   Utilization                       45.4%                               45.5%
   Flow time, four threads           2,159 s                             2,217 s
   ================================  ==================================  ==================================

Both builds meet every sign-off figure in the first attempt. The worst paths
are these. At WC, setup is worst in the maintenance walk, from ``hi`` into the
``span`` register, on both builds. Hold is worst from the atomic operand macro
into its read register on FM32 and from ``io_awvalid`` into a slot register of
the I/O unit on LP64. At BC, setup is worst from ``mem_arready`` (FM32) and
``lnk_in_valid`` (LP64), and hold from the P4 into the P5 register of the filter
pipeline on FM32 and into a filter macro from the P6 row register on LP64. The
five ports that the constraints had left out (``io_awqos``, ``io_arqos``,
``io_awuser``, ``mem_awqos`` and ``mem_arqos``) are not among the worst paths.
The timing of the final report is taken on the parasitics extracted from the
routed wires. The layouts were made at commit d33e7a8, and the RTL has not
changed since.

The attempts before these are given in the table below. The first row is a
layout of FM32 with every port constrained, made at commit 048615a, on the RTL
before the I/O turn and the maintenance pass waits were mended, which met
sign-off and was not checked further. The QoS attempts were made before the
five ports had delays, so their paths were not timed. Stash attempt 1 took
the RTL with the I/O stash before the stash's poison was taken from the I/O
unit (one flop and its source changed in hk_race_slot and hk_io). The FM32 run
of that attempt was stopped once by the machine's memory limit during global
routing, while the LP64 run and tests shared the machine, and went on from its
last finished step. Both met sign-off, and ``make equiv`` proved both routed
netlists equal to that RTL. The release 1.0 attempts are kept below them.

.. table:: Earlier layout attempts (``make pnr``)

   ==============  ====================  ==================  ==================  ============================
   Attempt         RTL                   Setup WC / BC       Hold WC / BC        Result
   ==============  ====================  ==================  ==================  ============================
   FM32, ports 0   QoS, ports timed      +114.1 / +750.1 ps  +37.5 / +6.4 ps     Met
   FM32, QoS 1     QoS, five ports       +120.0 / +735.0 ps  +80.6 / +5.1 ps     Met, five ports untimed
                   untimed
   LP64, QoS 1     QoS, five ports       +71.8 / +706.6 ps   +73.5 / +11.4 ps    Met, five ports untimed
                   untimed
   FM32, stash 2   stash                 +130.7 / +753.1 ps  +69.8 / +6.8 ps     Met
   LP64, stash 2   stash                 +135.3 / +782.0 ps  +70.3 / +2.0 ps     Met
   FM32, stash 1   stash, first poison   +109.0 / +742.2 ps  +71.0 / +6.6 ps     Met
   LP64, stash 1   stash, first poison   +94.1 / +742.3 ps   +58.3 / +7.0 ps     Met
   FM32, 1.0 #3    release 1.0           +221.5 / +783.5 ps  +64.4 / +12.4 ps    Met
   LP64, 1.0 #2    release 1.0           +152.4 / +756.2 ps  +83.3 / +13.4 ps    Met
   FM32, 1.0 #2    release 1.0           +288.3 / +814.8 ps  +11.5 / -4.3 ps     Missed hold at BC, from
                                                                                 ``slice_id[2]`` to
                                                                                 ``u_dir_pipe.p2_op[79]``
   FM32, 1.0 #1    before the queue      +239.7 / +805.0 ps  -7.7 / -26.9 ps     Missed hold at both corners
   LP64, 1.0 #1    before the queue      +212.1 / +793.9 ps  +42.5 / +9.0 ps     Met
   ==============  ====================  ==================  ==================  ============================

Attempt 1 of release 1.0 on FM32 was made before the hold buffers were let
through the list of barred cells, and its attempt 2 missed hold at BC on an
input port path, which led to the hold margin of 40 ps.

``make equiv`` proves the routed netlist of each build (``6_final.v``) equal
to its RTL. The reference is written by the synthesis tool from the RTL with
the macros as library cells, so they are compared at their pins, and the stages
kept by ``make synth`` guide the search. Because the reference holds x
constants, which synthesis may give any value, an x of the reference matches
any value of the netlist. Registers are matched freely rather than one to one.
The checker's guard against pulses on clocks and resets is best effort only,
which matters little in a design with one clock and a synchronous reset.

Verification
============

The checks below run in continuous integration through ``.ci/run``. The table
gives what each one covers and its result on this release.

.. table:: Checks

   =================  ==================================================================================
   Target             Content and result
   =================  ==================================================================================
   ``make lint``      Verilator ``-Wall`` with and without the bound checkers, and slang, on the FM32
                      and LP64 builds. No warning. Each waiver in the source carries its reason
   ``make elab``      The synthesis tool's lint of the whole design on both builds, which refuses
                      latches, combinational loops and undriven or multiply driven nets
   ``make test``      The reference model's self-test, the unit testbenches of hk_tracker with hk_retry
                      and of hk_dir_pipe, and the top-level testbench against the C reference model on
                      both builds, on fixed seeds under Verilator, with a subset also under the second
                      simulator. The list holds 324 entries, 373 runs. In the clean-clone run of
                      this release 370 passed and 3 failed as listed known issues: the two
                      ``io_random_qos`` seed 2 runs (54) and ``top64/reset_live`` seed 24, then
                      marked known, which passes since the model's copy rule (62). After that
                      rule the 77 unmarked ``io_*`` and ``reset_*`` runs of both builds were run
                      again under Verilator, and all passed. The new tests of
                      this release are ``qos_io_turn``, ``walk_beside_scrub`` and
                      ``walk_during_init`` on both builds
   ``make coverage``  Line and branch coverage of the design and the test plan's cover points, from
                      the Verilator runs of ``make test`` on both builds (section 4.1). FM32 reaches
                      99.7% of lines and 98.8% of branches, LP64 99.4% and 97.9%. Every cover point
                      is hit on both builds, the partition's kept and shared allocations per class,
                      refusal reasons, grant after a register write, wrong-class credit and shared
                      recall among them, but the point of a Retry count at FFFF, which is waived with
                      its reason. The stage also fails when a run printed a ``TARGET`` line with PASS
                      and failed, or printed one it cannot read
   ``make formal``    SymbiYosys tasks of tracker allocation, credit grants, wait-list order, the
                      issue and head bounds, the recall queue's order, promptness, one-pass and wake
                      rules, the class partition, the committed directory entry, the read drop port
                      and the maintenance unit's saturating counts (section 5). In the clean-clone
                      run 26 of the 27 tasks passed in 627 s beside ``make test``, and grant_wait
                      ran past its time limit while replaying its counterexample. It now writes no
                      trace and fails at step 27 in 20 s, which the target reports as the listed
                      known issue 45. The whole target was not run again after that change
   ``make mutants``   93 one-line deliberate faults applied to copies of the RTL
                      (``dv/mutants/mutants.tsv``). Rows 1 to 67 were drawn so that each unit's
                      share of them is within one row of its share of the logic lines, rows 68
                      to 78 were written by hand after the draws, rows 79 to 88 were drawn
                      on the lines that the I/O stash added or changed, and rows 89 to 98 on
                      those of the QoS partition (``dv/mutants/README.rst``). Row 12 left the
                      table because the partition rewrote its line. In the clean-clone run 86 are
                      killed, 3 proved equal to their unit (rows 28, 44 and 52), 2 are waived
                      (rows 2 and 3), row 90 survives as a listed known issue (56), and row 31
                      had no answer there but is proved equal since its proof's view was mended.
                      Each mutant copy holds the register header of ``sw/``, which the
                      maintenance tests need. In this release only the 26 rows on the units that
                      the mends changed (hk_io, hk_retry, hk_tracker, hk_dir_pipe and hk_maint)
                      were run, in 847 s: 24 killed, row 2 waived and row 90 known. The whole
                      table was not run
   =================  ==================================================================================

Continuous integration aims at half an hour for the whole of ``.ci/run``, as
the requirements set once every unit runs at the top level, and a run must
also end within 45 minutes on eight cores. The previous release took 63
minutes on eight cores, half of it in the build of the two top-level
testbenches, whose largest generated function (the initial block that holds
every test task) compiled alone, and most of the rest in the mutant stage.
Three changes were made. Verilator's output is now split so that the
generated files compile in parallel, and the files that hold a coroutine of
over 20,000 lines are compiled without optimization (``dv/tb_build.mk``).
Every mutant copy compiles through one compiler cache, filled once by a build
of the unmutated testbenches, so a mutant recompiles only the few generated
files that its line changes. Lint, elaboration and the proofs run beside
``make test``.

Each stage of ``.ci/run`` prints its wall-clock time in a line that begins
with ``==``. The table below gives the stage times of the clean-clone run of
the QoS partition on eight cores, with no other job on the machine, and of the
clean-clone run of this release, which shared the machine with a layout check
and test runs and stopped after the proofs, because grant_wait ran past its
time limit. Lint,
elaboration and the proofs run beside ``make test`` and ``make coverage``, so
the whole run is shorter than the sum of the stages.

.. table:: Stage times of ``.ci/run``

   ==================  ==============  ==============  ======================================
   Stage               QoS partition   This release    Note
   ==================  ==============  ==============  ======================================
   ``make test``       821 s           954 s           Both testbenches built, then every
                                                       listed run
   ``make coverage``   5 s             4 s             After ``make test``
   ``make lint``       79 s            60 s            Beside ``make test``
   ``make elab``       2 s             2 s             Beside ``make test``, after lint
   ``make formal``     330 s           627 s, failed   Beside ``make test``, four tasks at a
                                                       time
   ``make mutants``    3,050 s         not run         After the others, eight mutants at a
                                                       time, 93 rows
   Whole run           3,880 s         958 s, stopped  64 minutes 40 seconds for the partition,
                                                       missed (known issue 44)
   ==================  ==============  ==============  ======================================

The stash release's run took 45 minutes 21 seconds with other jobs on the
machine, and release 1.0's run alone took 1,160 s for 72 mutant rows. In the
run of the partition every stage passed but ``make mutants``, where 86 rows
were killed, 3 proved equivalent, rows 2 and 3 survived as waived and row 90
as listed known, and row 31 ended without an answer because
its proof's view of the write buffer lacked the new QoS ports. The view was
mended and row 31 proved equivalent alone (``make mutants MUTANT_ROWS=31``),
and the whole ``.ci/run`` was not repeated.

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
described in Hokitika-HN Protocol Models. The pipeline model follows the RTL's
stages, with the victim search made in P4 and registered for P5. Its last
complete run of ``make model`` passed every check on both sharer encodings and
on a two-way and a one-way pipeline (Hokitika-HN Protocol Models, section 5).
They do not model the recall queue, whose order and promptness are proved by
the queue tasks of section 5.

The synthesized and the routed netlists are simulated by ``make gl`` (outside
continuous integration), in the second simulator with the PDK's cell models and
no timing. The routed netlist is the one that ``make pnr`` leaves, and the
targets of the routed netlist fail when it is not there.
``make gl-reset-fm32`` and ``make gl-reset-lp64`` start the netlist from
unknown values with every input known and idle, hold reset for 8 cycles and
check that each control output is known in every one of the 600 cycles after
it: the link credits and valid, every AXI valid and ready, ``mem_wlast``,
``io_rlast``, APB PREADY and PSLVERR, and ``irq``. ``make gl-routed-reset-fm32``
and ``make gl-routed-reset-lp64`` make the same check on the routed netlist.
The outputs in the table below may stay unknown after reset, and are reported
without being checked.

.. table:: Outputs that may stay unknown after reset

   =========================================  ===================================================
   Outputs                                    Reason
   =========================================  ===================================================
   ``mem_awaddr``, ``mem_araddr``             Address registers loaded with each request. Their
                                              six offset bits are constant and known
   ``mem_awqos``, ``mem_arqos``               QoS registers loaded with each request, unknown
                                              until the first AW or AR
   ``mem_wdata``                              Write buffer data, written with each line
   ``io_bid``, ``io_bresp``                   B queue payload, written with each response
   ``io_rid``, ``io_rdata``, ``io_rresp``     R queue payload, written with each beat
   =========================================  ===================================================

``make gl-smoke-fm32`` and ``make gl-smoke-lp64`` run ``smoke`` seed 1 against
the reference model with the netlist bound beside the RTL top
(``dv/gl/hk_gl_shadow.sv``). The netlist takes the RTL's inputs, and each
netlist output must equal the RTL's at every falling clock edge wherever the
RTL holds 0 or 1, data fields only while their channel is valid. The netlist
does not drive the testbench, because the reference model needs the directory
commits that only the RTL shows. As long as the outputs agree, the run is the
one the netlist would make. A netlist copy with one register input changed by
hand was caught by this comparison. ``make gl-routed-smoke-fm32`` and ``make
gl-routed-smoke-lp64`` run the same comparison with the routed netlist.

The table below gives the results of these runs, and of the equivalence check
of each routed netlist with its RTL (section 3), on the netlists of this
release. The equivalence checks ran beside tests and layouts on the same
machine, so their times are wall-clock times under that load.

.. table:: Netlist checks

   ===============================  ============================  ================================
   Target                           Netlist                       Result
   ===============================  ============================  ================================
   ``make gl-reset-fm32``           FM32, synthesized             Passed
   ``make gl-smoke-fm32``           FM32, synthesized             Passed, 0 mismatches
   ``make gl-routed-reset-fm32``    FM32, routed                  Passed
   ``make gl-routed-smoke-fm32``    FM32, routed                  Passed, 0 mismatches
   ``make equiv-fm32``              FM32, routed against RTL      Equivalent, exit 0, 502 s
   ``make gl-reset-lp64``           LP64, synthesized             Passed
   ``make gl-smoke-lp64``           LP64, synthesized             Passed, 0 mismatches
   ``make gl-routed-reset-lp64``    LP64, routed                  Passed
   ``make gl-routed-smoke-lp64``    LP64, routed                  Passed, 0 mismatches
   ``make equiv-lp64``              LP64, routed against RTL      Equivalent, exit 0, 389 s
   ===============================  ============================  ================================

The table below lists the runs that were not made on the tree of this
release, with the reason for each.

.. table:: Runs not made

   =====================================  ================================================================
   Run                                    Reason
   =====================================  ================================================================
   ``make model``                         Outside continuous integration, and not run again for this
                                          release. Its last complete run is given above
   Vacuity checks of the queue proofs     Made by hand on copies (mutant rows 68 and 69, a round of 16
                                          cycles), not by ``make formal`` (section 5)
   Mutant rows built as in ``make test``  The mutant builds use other Verilator optimization options, and
                                          13 rows were built both ways and compared (section 6)
   DRC and LVS of the merged layout       Only the router's own DRC was run (known issue 4)
   The netlist checks after the last      ``make gl`` and ``make equiv`` ran on the netlists of this
   testbench changes                      release's RTL, before the last testbench and model changes
   =====================================  ================================================================


Coverage
--------

``make test`` builds every Verilator testbench with line, branch and
cover-point counting, and each Verilator run writes its own coverage data.
``make coverage`` merges the data of each build with ``verilator_coverage``,
writes an annotated copy of every source and an lcov file, and checks the
figures with ``dv/coverage.py``. It runs ``make test`` first only when no
complete data are there or a source under ``rtl/`` or ``dv/`` is newer than
them. The FM32 figures merge the runs of ``top`` with those of the unit
testbenches of hk_tracker with hk_retry and of hk_dir_pipe, which are FM32
builds. The LP64 figures come from the runs of ``top64``. The second simulator
counts no coverage, so its runs add nothing.

Line and branch coverage is measured on the design files under ``rtl/``. The
bound checkers (``rtl/chk/``), the RAM models (``rtl/sim/``) and the
testbenches are left out by ``dv/coverage.vlt``. A line is a source line that
holds a Verilator line point, so continuous assignments, which Verilator does
not count, are not lines. A branch is one arm of an ``if``, with the ``else``
arm counted whether or not it is written, or one item of a ``case``. A point
that appears in several instances, or in both a unit and the top-level
testbench, is counted once and is hit when any of them is hit. The target
fails when a build is below 90% of lines or of branches, when a cover point is
never hit and has no waiver, when a passing run left no data, or when a line
of the data cannot be parsed. A run that fails as a listed known issue writes
no data and is reported as such.

Counting costs little in ``make test``. Against a build without it, three
top-level runs (``random_large``, ``stream`` and ``maint_sweep_full``, seed 1)
took 8% to 29% more CPU time, and the generated C++ of the FM32 top-level
testbench grew by 10%, with its largest file, which sets the build time, within
1% of its size. The time of each target in continuous integration is given in
section 4.

The table below gives the figures of both builds, measured by ``make coverage``
in a clean clone after ``make test``.

.. table:: Line and branch coverage

   =====  ====  ======================  ======================  ======
   Build  Runs  Lines                   Branches                Target
   =====  ====  ======================  ======================  ======
   FM32   146   2,823 of 2,831 (99.7%)  1,233 of 1,249 (98.7%)  90%
   LP64   124   2,987 of 3,006 (99.4%)  1,266 of 1,294 (97.8%)  90%
   =====  ====  ======================  ======================  ======

The table below gives the figures of each design file, measured by ``make
coverage``. Files that hold only continuous assignments and instances (such as
``hk_dir_match.sv``) have no Verilator lines or branches and are not listed.

.. table:: Line and branch coverage by file

   ====================  ==========  =============  ==========  =============
   File                  FM32 lines  FM32 branches  LP64 lines  LP64 branches
   ====================  ==========  =============  ==========  =============
   hk_atomic.sv          100.0%      100.0%         100.0%      100.0%
   hk_atomic_alu.sv      100.0%      100.0%         100.0%      100.0%
   hk_dbuf.sv            100.0%      97.2%          100.0%      97.2%
   hk_dir_pipe.sv        100.0%      100.0%         100.0%      100.0%
   hk_dir_victim.sv      100.0%      100.0%         100.0%      100.0%
   hk_dir_write.sv       100.0%      100.0%         100.0%      100.0%
   hk_egress.sv          100.0%      97.1%          100.0%      97.1%
   hk_fifo.sv            100.0%      100.0%         100.0%      100.0%
   hk_ingress.sv         100.0%      100.0%         100.0%      100.0%
   hk_io.sv              100.0%      100.0%         100.0%      100.0%
   hk_io_rd.sv           100.0%      100.0%         100.0%      100.0%
   hk_io_wr.sv           100.0%      100.0%         100.0%      100.0%
   hk_maint.sv           100.0%      78.6%          100.0%      78.6%
   hk_maint_apb.sv       100.0%      100.0%         100.0%      100.0%
   hk_maint_log.sv       100.0%      100.0%         100.0%      100.0%
   hk_maint_scrub.sv     100.0%      100.0%         100.0%      100.0%
   hk_maint_walk.sv      99.2%       98.5%          99.2%       98.5%
   hk_mem.sv             100.0%      100.0%         100.0%      100.0%
   hk_mem_rd.sv          100.0%      100.0%         100.0%      100.0%
   hk_mem_wbuf.sv        100.0%      100.0%         100.0%      100.0%
   hk_pkg.sv             -           -              92.6%       73.3%
   hk_race_check.sv      100.0%      97.0%          100.0%      97.0%
   hk_race_decide.sv     96.8%       95.5%          100.0%      95.5%
   hk_race_effect.sv     100.0%      100.0%         100.0%      100.0%
   hk_race_pick.sv       100.0%      100.0%         100.0%      100.0%
   hk_race_progress.sv   100.0%      100.0%         100.0%      100.0%
   hk_race_queue.sv      100.0%      100.0%         100.0%      100.0%
   hk_race_send.sv       100.0%      100.0%         100.0%      100.0%
   hk_race_slot.sv       100.0%      100.0%         100.0%      100.0%
   hk_reset.sv           100.0%      100.0%         100.0%      100.0%
   hk_retry.sv           100.0%      100.0%         100.0%      100.0%
   hk_secded_dec.sv      100.0%      100.0%         100.0%      100.0%
   hk_snoop.sv           95.2%       84.6%          95.2%       84.6%
   hk_sram.sv            100.0%      100.0%         100.0%      100.0%
   hk_tracker.sv         100.0%      99.1%          100.0%      99.1%
   hk_tracker_issue.sv   100.0%      100.0%         100.0%      100.0%
   hk_tracker_recall.sv  100.0%      100.0%         100.0%      100.0%
   ====================  ==========  =============  ==========  =============

The cover points are concurrent ``cover property`` statements in testbench
modules bound into the design (``dv/tb/hk_tb_cov_*.sv``) and in the bound
checkers, counted by Verilator with ``--coverage-user``. A count is the number
of cycles in which the point held, summed over the runs of the build. The
points of ``hk_tb_cov_race`` read the P5 decision of the filter pipeline and
the tracker operations, those of ``hk_tb_cov_log`` the reports at the inputs of
the error log inside the maintenance unit, the walk's FENCE reports among them,
those of ``hk_tb_cov_trk`` the claims, releases and requests of the trackers,
and those of ``hk_tb_cov_retry`` the Retry and grant logic. The ``c_model_*``
points of ``hk_tb_cov_top`` are hit in each cycle in which the reference model
counts one more case of a statistic, so they classify traffic from the ports
alone. The stash has one point for each outcome, each reason of a drop and the
release pass in ``hk_stash_chk``, the slot kept after B and the early same-ID
successor in ``hk_io_chk``, the counts in ``hk_maint_chk``, and the stash
messages and writes seen at the ports in ``hk_tb_cov_stash``. The ``_i``, ``_s``, ``_e`` and ``_coarse`` points are the request types
against the entry state found, where ``_i`` is a miss, ``_s`` an S entry in
full-map or pointer mode and ``_coarse`` an LP64 S entry in coarse mode. The
table below gives every point with its count on each build, measured by ``make
coverage``. A dash marks a point that the build does not have.

.. table:: Cover points

   =====================================================  =======  =======
   Cover point                                            FM32     LP64
   =====================================================  =======  =======
   hk_egress_chk.c_stash_data                             1,713    1,476
   hk_io_chk.c_all_slots                                  298,075  447,946
   hk_io_chk.c_last_slot_both_wait                        10,293   13,592
   hk_io_chk.c_stash_drop_io                              49       49
   hk_io_chk.c_stash_slot_kept                            58,779   84,180
   hk_io_chk.c_stash_successor_early                      1,306    978
   hk_maint_chk.c_stash_accepted                          1,309    975
   hk_maint_chk.c_stash_declined                          394      494
   hk_maint_chk.c_stash_dropped                           112      112
   hk_maint_chk.c_stash_dropped_two                       1        1
   hk_race_chk.c_forward                                  103,926  102,995
   hk_race_chk.c_install                                  4,629    4,916
   hk_race_chk.c_replay                                   23,862   26,315
   hk_race_chk.c_two_releases                             8,617    8,171
   hk_stash_chk.c_accept                                  1,309    975
   hk_stash_chk.c_commit_victim                           46       46
   hk_stash_chk.c_decline                                 394      494
   hk_stash_chk.c_drop_busy                               45       45
   hk_stash_chk.c_drop_cam                                8        8
   hk_stash_chk.c_drop_fenced                             2        2
   hk_stash_chk.c_drop_no_way                             2        2
   hk_stash_chk.c_drop_poison                             6        6
   hk_stash_chk.c_drop_recall                             1        1
   hk_stash_chk.c_release_pass                            400      500
   hk_tb_cov_log.c_double_bit_group0                      8        8
   hk_tb_cov_log.c_double_bit_group1                      2        1
   hk_tb_cov_log.c_double_bit_group2                      1        1
   hk_tb_cov_log.c_double_bit_group3                      1        2
   hk_tb_cov_log.c_log_corr                               10       10
   hk_tb_cov_log.c_log_fence                              2        2
   hk_tb_cov_log.c_log_mem_rd                             1,715    881
   hk_tb_cov_log.c_log_mem_wr                             337      154
   hk_tb_cov_log.c_log_poison                             300      145
   hk_tb_cov_log.c_log_proto                              235      235
   hk_tb_cov_log.c_log_uncorr                             12       12
   hk_tb_cov_log.c_proto_opcode                           2        2
   hk_tb_cov_log.c_proto_owner                            11       11
   hk_tb_cov_log.c_proto_sender                           9        9
   hk_tb_cov_log.c_proto_slice                            2        2
   hk_tb_cov_log.c_proto_stray                            211      211
   hk_tb_cov_log.c_single_bit_group0                      4        4
   hk_tb_cov_log.c_single_bit_group1                      4        4
   hk_tb_cov_log.c_single_bit_group2                      1        1
   hk_tb_cov_log.c_single_bit_group3                      1        1
   hk_tb_cov_race.c_atomic_add                            3,247    2,682
   hk_tb_cov_race.c_atomic_cas                            3,328    2,708
   hk_tb_cov_race.c_atomic_coarse                         -        572
   hk_tb_cov_race.c_atomic_e                              10,024   8,118
   hk_tb_cov_race.c_atomic_fenced                         2        3
   hk_tb_cov_race.c_atomic_i                              5,426    4,375
   hk_tb_cov_race.c_atomic_s                              7,815    5,991
   hk_tb_cov_race.c_atomic_smax                           3,307    2,636
   hk_tb_cov_race.c_atomic_smin                           3,335    2,756
   hk_tb_cov_race.c_atomic_swap                           3,378    2,711
   hk_tb_cov_race.c_atomic_umax                           3,396    2,873
   hk_tb_cov_race.c_atomic_umin                           3,214    2,605
   hk_tb_cov_race.c_claim_install                         4,629    4,916
   hk_tb_cov_race.c_claim_queued                          4,629    4,916
   hk_tb_cov_race.c_clean_unique_coarse                   -        346
   hk_tb_cov_race.c_clean_unique_e                        1,336    1,176
   hk_tb_cov_race.c_clean_unique_i                        323      221
   hk_tb_cov_race.c_clean_unique_s                        2,764    1,736
   hk_tb_cov_race.c_coarse_to_pointer                     -        4,685
   hk_tb_cov_race.c_drop_wait_other_done                  332      304
   hk_tb_cov_race.c_drop_wait_own_done                    74       82
   hk_tb_cov_race.c_evict_coarse                          -        278
   hk_tb_cov_race.c_evict_e                               4,536    4,183
   hk_tb_cov_race.c_evict_i                               435      453
   hk_tb_cov_race.c_evict_s                               2,371    1,735
   hk_tb_cov_race.c_fenced_miss                           32       37
   hk_tb_cov_race.c_io_fenced_miss                        8        8
   hk_tb_cov_race.c_pointer_to_coarse                     -        5,305
   hk_tb_cov_race.c_read_shared_coarse                    -        4,519
   hk_tb_cov_race.c_read_shared_e                         58,769   57,744
   hk_tb_cov_race.c_read_shared_i                         57,767   55,158
   hk_tb_cov_race.c_read_shared_s                         45,890   43,278
   hk_tb_cov_race.c_read_unique_coarse                    -        3,447
   hk_tb_cov_race.c_read_unique_e                         41,507   41,093
   hk_tb_cov_race.c_read_unique_i                         23,246   21,802
   hk_tb_cov_race.c_read_unique_s                         34,243   31,554
   hk_tb_cov_race.c_recall_trackers_busy                  14,518   14,869
   hk_tb_cov_race.c_set_full_claim                        4,742    4,973
   hk_tb_cov_race.c_victim                                13,335   13,647
   hk_tb_cov_race.c_victim_with_waiting_request           99       104
   hk_tb_cov_race.c_walk_recall_queued                    255      249
   hk_tb_cov_race.c_write_back_coarse                     -        52
   hk_tb_cov_race.c_write_back_e                          2,858    2,405
   hk_tb_cov_race.c_write_back_i                          204      135
   hk_tb_cov_race.c_write_back_s                          569      451
   hk_tb_cov_retry.c_credited_admit                       240,152  261,294
   hk_tb_cov_retry.c_grant_sent                           240,513  261,879
   hk_tb_cov_retry.c_retry_sent                           253,263  305,679
   hk_tb_cov_retry.c_trackers_full                        19,286   56,183
   hk_tb_cov_stash.c_stash_accepted                       1,313    979
   hk_tb_cov_stash.c_stash_data                           1,710    1,475
   hk_tb_cov_stash.c_stash_declined                       395      495
   hk_tb_cov_stash.c_stash_enable_write                   36       37
   hk_tb_cov_stash.c_stash_full_write                     1,194    695
   hk_tb_cov_stash.c_stash_high_target                    -        638
   hk_tb_cov_stash.c_stash_partial_write                  650      917
   hk_tb_cov_top.c_err_queue_overflow                     1        1
   hk_tb_cov_top.c_io_read_bad_burst                      17       23
   hk_tb_cov_top.c_io_read_slverr                         194      243
   hk_tb_cov_top.c_io_write_bad_burst                     55       55
   hk_tb_cov_top.c_io_write_slverr                        70       70
   hk_tb_cov_top.c_irq                                    14       14
   hk_tb_cov_top.c_mem_read_error                         2,287    1,171
   hk_tb_cov_top.c_mem_write_error                        337      154
   hk_tb_cov_top.c_model_acks_before_data                 36,784   39,351
   hk_tb_cov_top.c_model_bad_request                      4        4
   hk_tb_cov_top.c_model_clean_unique_after_invalidation  2,463    2,424
   hk_tb_cov_top.c_model_clean_unique_coarse              -        346
   hk_tb_cov_top.c_model_coarse_acks_before_data          -        782
   hk_tb_cov_top.c_model_coarse_atomic                    -        558
   hk_tb_cov_top.c_model_coarse_conversion                -        5,302
   hk_tb_cov_top.c_model_coarse_invalidation              -        4,521
   hk_tb_cov_top.c_model_coarse_recall                    -        172
   hk_tb_cov_top.c_model_comp_ack_before_fwd_ack          20,015   16,847
   hk_tb_cov_top.c_model_credited_request                 217,336  236,537
   hk_tb_cov_top.c_model_dirty_snoop_data                 3,041    3,583
   hk_tb_cov_top.c_model_dropped_stray                    220      220
   hk_tb_cov_top.c_model_evict_coarse                     -        236
   hk_tb_cov_top.c_model_evict_stale                      2,591    2,498
   hk_tb_cov_top.c_model_fenced_miss                      23       28
   hk_tb_cov_top.c_model_forward_to_pending_write_back    2,088    1,955
   hk_tb_cov_top.c_model_grant                            240,442  261,743
   hk_tb_cov_top.c_model_grant_before_retry               514      494
   hk_tb_cov_top.c_model_invalidation_to_pending_drop     3,169    3,123
   hk_tb_cov_top.c_model_io_dirty_merge                   166      195
   hk_tb_cov_top.c_model_io_fenced_miss                   6        6
   hk_tb_cov_top.c_model_io_poison_error                  6        6
   hk_tb_cov_top.c_model_io_read_error                    4        4
   hk_tb_cov_top.c_model_io_refused_burst                 72       78
   hk_tb_cov_top.c_model_io_snoop_copy                    2,322    2,992
   hk_tb_cov_top.c_model_io_write_invalidation            4,249    5,528
   hk_tb_cov_top.c_model_memory_read_error                471      254
   hk_tb_cov_top.c_model_pointer_return                   -        4,521
   hk_tb_cov_top.c_model_poisoned_response                9,909    4,519
   hk_tb_cov_top.c_model_read_from_owner                  11       11
   hk_tb_cov_top.c_model_retry                            253,196  305,583
   hk_tb_cov_top.c_model_write_back_coarse                -        38
   hk_tb_cov_top.c_model_write_back_from_sharer           82       82
   hk_tb_cov_top.c_model_write_back_stale                 1,286    1,080
   hk_tb_cov_trk.c_claim_head_released                    57       53
   hk_tb_cov_trk.c_claim_head_released_request            2        1
   hk_tb_cov_trk.c_io_ahead_of_request                    336      439
   hk_tb_cov_trk.c_io_write_ahead_same_line               9        5
   hk_tracker_chk.c_tkt_all_busy                          48,389   37,214
   hk_tracker_chk.c_tkt_give                              17,151   16,628
   hk_tracker_chk.c_tkt_hand_back                         110      6
   hk_tracker_chk.c_tkt_overtaken                         28       25
   hk_tracker_chk.c_tkt_pass                              322      111
   hk_tracker_chk.c_tkt_take                              17,623   16,518
   =====================================================  =======  =======

Every exclusion is one line of ``dv/coverage_waivers.txt`` with its reason, and
a waiver that matches nothing fails the check. The table below lists them.

.. table:: Coverage waivers

   =====  ======  ==================================  ==============================================
   Build  Kind    Location                            Reason
   =====  ======  ==================================  ==============================================
   both   line    rtl/hk_secded_enc.sv:20-31          cover_mask is a constant function that builds
                                                      the code table at elaboration, so no run
                                                      executes it
   both   line    rtl/hk_secded_dec.sv:21-29          data_position is a constant function that
                                                      builds the code table at elaboration, so no
                                                      run executes it
   =====  ======  ==================================  ==============================================

Formal proofs
=============

The proofs run under ``make formal`` with SymbiYosys and the slang front end
of Yosys, one task per property group. Each task has a time limit of 480
seconds, set in its ``.sby`` file, except the drop task, whose limit is 300
seconds, and the make target stops any task after 600 seconds. A failed,
undecided or timed-out task fails the target. The tracker proofs take the
shipped hk_tracker, hk_tracker_issue and hk_retry in the reduced build
selected by ``HK_FORMAL_SMALL`` (4 agents, 4 trackers of which 1 is a recall
tracker, at most 2 retried requests per agent, so a grant FIFO of 8). The
harness ``dv/formal/hk_tracker_fv.sv`` drives the tracker ports on two lines
and compares them with ``rtl/chk/hk_tracker_ref.sv``, a reference of the
trackers, wait lists and grant queue built from port events only. The two
issue tasks take hk_tracker_issue alone in
``dv/formal/hk_tracker_issue_fv.sv``, and the seven queue tasks take
hk_tracker_recall alone in ``dv/formal/hk_tracker_recall_fv.sv``, with the
passes, decisions and releases of the reserved trackers free within the rules
of the pipeline and hk_race. The entry proofs take hk_race_decide at full size
in both builds. The drop proof takes the shipped hk_race_effect in the reduced
build, with the P5 drop, the drop requests and the read progress free, and
checks the assertions of its bound checker
(``rtl/chk/hk_race_effect_chk.sv``).

Every task but grant_wait and part_cover proves its property for every depth
from reset. The issue, queue and drop tasks use the property-directed
reachability engine of abc, and the alloc, grant_order, order, head and
partition tasks k-induction at depth 2, with strengthening invariants written
as assertions in the harness and proved together with the property. The
part_counts task proves the partition invariants (the counts and permissions
equal a recount from the tracker entries and the port events), and the other
partition tasks take them as given and prove their own property. grant_wait is
a bounded check from reset to depth 32, past step 26, the first step at which
its count of 20 can be passed, and the design fails it at step 27 (known issue
45). The partition tasks run
in the reduced build with two classes, the QoS registers starting at their
reset values and taking any write that the register block accepts, agents free
to send a credited request of any class with or without a grant, and any valid
tracker free to be released in any cycle. The I/O unit's per-class wait flags
are free inputs, an offered operation's class always shows a wait, an offer is
held only while its class keeps its permission, and a wait flag of a class
that may take a tracker brings an offer in the next cycle. These rules are
taken from the I/O unit and are not proved on it. The table below gives each
property, its method and its result. The times of the tasks that this release
changed (alloc, the grant tasks and the partition tasks) are those of one
``make -k -j 3 formal`` run alone on the machine, but for grant_wait, which was
timed alone without its trace, and the others are from the
clean-clone run of ``.ci/run`` of the partition (section 4), where ``make -j 4
formal`` runs four tasks at a time beside ``make test``. Each changed task was
also run on copies of the RTL with a planted fault, and the table of planted
faults below the invariants gives what each one caught.

.. table:: Formal properties

   ================  ==========================================================  ==================  ======  ========
   Task              Property                                                    Method              Result  Time
   ================  ==========================================================  ==================  ======  ========
   tracker alloc     Every allocation takes a free tracker of its class, the     k-induction         Proved  11 s
                     two allocations of a cycle differ, and each is announced    (bitwuzla)
                     once. The valid trackers and their lines equal the
                     reference's, so no tracker is lost or held twice. The free
                     general count equals the free general trackers, and the
                     promised trackers never exceed it
   tracker           The head of a class's grant queue receives its CreditGrant  abc bmc3,           Fails   20 s
   grant_wait        within 20 cycles in which its class is eligible and the     depth 32
                     response channel is ready. The design fails it at step 27
   tracker           Every CreditGrant goes to the requester of the oldest       k-induction         Proved  59 s
   grant_order       Retry of its class not yet answered, and no grant is sent   (bitwuzla)
                     without a Retry
   tracker           Held plus kept of a class grows only while below the limit  k-induction,        Proved  7 s
   part_limit        that the deciding cycle used                                invariants given
   tracker           held, the I/O held count, QOS_HELD, the queue entries per   k-induction         Proved  179 s
   part_counts       class, the free general count and every registered          (bitwuzla)
                     permission equal a recount from the tracker entries and
                     the port events, and each tracker's class tag is right
   tracker           A grant is sent exactly when a class is eligible, the       k-induction,        Proved  4 s
   part_grant        response queue has room and the I/O turn does not hold it   invariants given
                     back, and a request without a credit is allocated exactly
                     under the rule of section 10.2.4
   tracker           Each grant goes to its class's head, no eligible class has  k-induction,        Proved  13 s
   part_order        an older head, and grants leave the response queue in the   invariants given
                     order given
   tracker           Promised trackers of each class equal the sum of the        k-induction,        Proved  6 s
   part_credit       unspent grants, which never exceed the free general
                     trackers. A credited request takes a tracker exactly when
                     its agent holds an unspent grant of its class and the
                     request is well formed, and a credit error is reported
                     exactly when it holds none
   tracker           A Retry at position n with m older entries of the other     k-induction,        Proved  17 s
   part_wait         class is answered within n + m - 1 cycles in which its      invariants given
                     class is eligible and no other cause holds grants back,
                     and a class short of its reserve is eligible while a
                     tracker
                     is free and unpromised
   tracker part_io   An I/O operation takes a tracker only when its class may    k-induction,        Proved  5 s
                     take a shared one, no class is eligible or the I/O unit     invariants given
                     has the turn, and a recall takes a general tracker only
                     when no class is eligible and enough trackers are shared
   tracker           Grants of both classes, kept grants, I/O allocations        smtbmc yices,       Hit     77 s
   part_cover        beside a reserve, a grant given up by a wrong-class         cover, depth 16
                     request and a grant held for an I/O operation whose offer
                     is not up are reached
   maint fm32,       Each stash count and QOS_RETRYc count is its previous       k-induction,        Proved  14 s, 5 s
   maint small       value plus the previous cycle's events, held at FFFF, or 0  depth 4
                     after a clear. A refused QOS_PARTc write changes nothing
                     and every write is refused exactly as section 16.2 gives
   tracker order     Only a tracker with nothing ahead of it on its line looks   k-induction         Proved  124 s
                     up. Requests are queued in arrival order and a queued       (yices)
                     recall directly behind the line's active transaction. An
                     early lookup is killed exactly when its request is not the
                     head, and every lookup carries its tracker's line and kind
   tracker head      A head that waits for its lookup is taken within            k-induction         Proved  182 s
                     2 x NUM_TRK + 4 cycles (12 here) in which the pipeline      (yices)
                     takes the offered lookup
   tracker issue     A ready tracker is taken within 12 cycles in which the      abc pdr             Proved  71 s
                     offer moves
   tracker           At most 2 x NUM_TRK lookups (8 here) are issued past a      abc pdr             Proved  231 s
   issue_pass        ready tracker
   entry fm32,       An entry written in E has the requester as its only owner   k-induction,        Proved  2 s, 2 s
   entry lp64        and an empty sharer field, an S entry has sharers and no    depth 1
                     owner, an I entry is empty, and the LP64 field stays well   (no state)
                     formed, given a well-formed hit entry
   race drop         A P5 drop is sent in the next cycle. A waiting drop whose   abc pdr             Proved  0 s
                     read is still live leaves only by being sent, and a drop
                     is sent from the wait register only for a read that is
                     live and not finishing in that cycle
   tracker           While a ticket that can proceed waits, no more trackers     abc pdr             Proved  99 s
   queue_order       go to older tickets than the places ahead of it, and none
                     to a younger one
   tracker           A reserved tracker free beyond those given is given within  abc pdr             Proved  36 s
   queue_prompt      3 cycles while a ticket that can proceed holds none
   tracker           A ticket whose pass enters P3 holding a tracker uses it or  abc pdr             Proved  56 s
   queue_pass        passes it on in the cycle after that pass's decision, and
                     no ticket holds a tracker for more than 7 cycles
   tracker           The spare count equals the free reserved trackers less the  abc pdr             Proved  6 s
   queue_count       tickets holding one, and every unused gift is a free
                     tracker. A pass takes a reserved tracker only when it is
                     free, and it is given a tracker exactly when section 10.1
                     of the specification gives it one
   tracker           While a ticket waits, a tracker is given to it or to an     abc pdr             Proved  17 s
   queue_round       older ticket within 17 cycles of the start of the wait or
                     of the last gift
   tracker           A ticket in position k is given a tracker within k rounds   abc pdr             Proved  38 s
   queue_wait        of 17 cycles of the start of its wait
   tracker           A held ticket whose miss is woken can proceed in the next   abc pdr             Proved  3 s
   queue_wake        cycle, and in that cycle no pass without a ticket is
                     given a recall tracker
   ================  ==========================================================  ==================  ======  ========

The invariants state the design in the specification's terms. For the grant
tasks, the reference queue of unanswered Retries equals the grants waiting in
the response queue followed by the grant FIFO, entry by entry, and the
retried requests of each agent equal its queued Retries plus its unspent
grants. For the order and head tasks, the trackers of a line form one chain
in the reference's order. Each next link names the tracker directly behind,
only the tail has none behind it, and a tracker waits exactly when another is
ahead of it. Every phase matches the reference's state, the age matrix is a
strict order of the trackers allocated two or more cycles earlier, and the
offered and next trackers are ready and carry their own line and kind. A
pending release pass equals the reference's and is held only by a valid
tracker without an install flag. The alloc task adds that the trackers, the
I/O keeps and the pending request pulse equal the reference's, that every
registered permission leaves free and unpromised trackers for what it allows,
and that the unspent grants of a class add up to its promised count.

grant_wait was proved for every depth before the partition, with invariants
that bounded every grant wait by 19 cycles. In the partition harness it fails
at step 27. While the I/O unit holds the turn, its operation waits 15 cycles
for the request port, and then a request pulse and two offers withdrawn as
partition writes change the permissions keep it off the port, so the head of
the grant queue counts 21 cycles. Every run that reached the bound used
partition writes during the wait. A run of the same task with the registers
held at their reset values found no counterexample up to step 30 (run by hand,
not in ``make formal``). The wait bounds of Hokitika-HN Interface
Specification, section 10.2.8, assume that no write of QOS_PARTc takes effect
during the wait, and the harness lets a write land in every cycle where the
register block takes one every three.

.. table:: Planted faults of the changed tracker tasks

   ============  ==========================================================  ================================
   Task          Fault on a copy of the RTL                                  Result
   ============  ==========================================================  ================================
   alloc         kept_ok_d without unpromised_nz                             Fails (a bounded run at step 5)
   grant_wait    grant tied low                                              Fails at step 26
   grant_order   the queue shift drops entry 7                               Fails (a bounded run at step
                                                                             13). The depth-10 check of the
                                                                             partition passed on it
   part_counts   held_io not lowered at the I/O free                         Fails (step 4), and also on the
                                                                             limit, shift and credit faults
   part_limit    limit compared with <=                                      Passes. part_counts fails
   part_grant    grant with a full response queue                            Fails (step 6)
   part_order    the pick ignores eligibility                                Fails (step 6). On the shift
                                                                             fault it passes and
                                                                             part_counts fails
   part_credit   a credited request takes a tracker without a grant          Passes. part_counts fails
                                                                             (step 3)
   part_wait     grant held while the picked class has two or more queued    Fails (step 7)
   part_io       io_ok ignores the turn                                      Fails (step 5)
   ============  ==========================================================  ================================

A proof task ends undecided on a fault, because its induction step fails, and
that fails ``make formal``. The steps in the table come from bounded runs of
the same fault. A task that takes the partition invariants as given can miss a
fault that breaks them a cycle later, which part_counts then catches.

The bounds combine: a request with *k* Retries queued ahead of it receives its
CreditGrant after at most (k + 1) x 21 cycles in which a general tracker is
free beyond the reservations and the response channel is ready. The grant
bound does not depend on the sizes. It is set by one turn of a waiting I/O
operation, which takes the request port after 15 cycles, and by the response
queue of 4. The head bound grows with the number of trackers, because the
issue logic serves ready trackers in batches, oldest first, and a head can
wait for two batches. The grant part of this rests on the grant_wait bound,
which the design fails with partition writes in the wait (known issue 45).

The proofs are composed. The grant_wait, order and head tasks take the
properties of the alloc task as given, which is sound because the alloc task
proves them for every depth under the same assumptions. The head task takes
the bound of the issue task as given and proves the assumptions of that task
of the trackers: a tracker is ready only while valid, is not released while
ready, stays ready until it is taken, and only free trackers are allocated. A
waiting head is a ready tracker, so its count never exceeds the issue count.

To show that no bound holds vacuously, each tracker proof with a bound was run
again with the bound parameter of its harness set to 3 in place of its value
(20, 12, 12 and 8). Each then failed with a counterexample: the grant bound at
step 11, the head bound at step 8 with the issue bound it takes as given kept
at 12, the issue bound at step 7 and the pass bound at step 12. The entry
proof fails when the owner comparison is inverted, and the drop proof fails on
mutant rows 43 and 46 and on a planted fault for each of its three properties.
These checks were run by hand and are not part of ``make formal``, except the
drop proof's run on row 46, which ``make mutants`` repeats. The queue tasks
were run on copies with mutant rows 68 and 69 applied. The count
task fails on both within seconds (row 68 on the allocation rule and the
ownership check at step 7, row 69 on the spare count and the allocation rule
at step 22), and ``make mutants`` repeats those two runs. The other queue tasks
pass on both rows. The round and wait tasks take the count task's properties
as given, so they cannot see these faults, but the one-task proof of the bound
failed on row 68 at step 33 and on row 69 at step 25. With the round lowered
to 16 cycles the round task fails at step 24, so the round is the least that
holds. Under the assumptions of the wait task, a wait that reaches 8 cycles
since the last gift and meets a pass-on was found at step 17, so those
assumptions do not rule out long waits.

The queue tasks take hk_tracker_recall alone in
``dv/formal/hk_tracker_recall_fv.sv``, with one reserved tracker and four
tickets (three misses and the walk). The harness keeps its own copy of each
pass's stages, parks and wakes the misses, and keeps the reserved tracker's
busy state. It watches one ticket, chosen freely at reset, and counts the
places ahead of it as the specification (section 10.1) defines them, less the
gifts to older tickets since its wait started. The count task proves the
allocation rule of a pass without a ticket exactly, so it checks the two
refusal cases that the specification states.

The bound is proved in two steps. The round task proves that fewer than 17
cycles pass between gifts while the watched ticket waits, through three
invariants on the cycles since the last gift. They never exceed the age of a
held gift or the age of the busy tracker plus 6, and while the tracker is
spare they never exceed 14 plus the cycles it has waited for its gift. The
wait task proves the bound from the round
bound, with the invariant that the cycles left plus the cycles since the last
gift are at least 17 times the places ahead. The round of 17 cycles is the
time from a gift to the decision of the pass that takes it (6 here), the busy
life of the reserved tracker (8 here), one cycle to count it free and two
cycles in which the oldest ticket's pass is in P3 or P4. At these lifetimes it
stands for the round of A + L + 24 cycles of the specification, with A + L as
the busy life and the pass time of 24 cycles as the time to the deciding pass.
The round task takes the properties of the count, order, pass and prompt tasks
as given, and the wait task those of the order and round tasks. This is sound
because each of those tasks proves them for every depth under the same
assumptions or fewer. A proof of both steps in one task, without the round
invariants, passed in 238 and 452 seconds in two runs and was split because
the second came close to the time limit.

The harness assumes what the specification and the interfaces require of the
other units. The table below lists the assumptions.

.. table:: Formal assumptions

   ===========================  ====================================================================
   Source                       Assumption
   ===========================  ====================================================================
   Agents (rules 1 and 7)       A request with ``credit`` set comes only from an agent with an
                                unspent CreditGrant and a retried request, and an agent has at most
                                2 retried requests
   Ingress and I/O unit         A request or I/O operation is held unchanged until it is taken. An
                                I/O read's tracker is freed only after its release
   Pipeline                     A lookup is taken only when offered, and at most one per cycle. The
                                recall, claim and walk lines are the victim line given a cycle
                                earlier, and at most one of the three is asked for per cycle
   hk_race                      A hold, replay, park or install pass names a tracker taken by the
                                pipeline at least a cycle earlier, one such decision per cycle,
                                and an install pass may hold the way of its claiming miss in the
                                same cycle. A refused claim may be replayed in the cycle of the
                                claim. A release pass names an active head without an install flag
                                that holds a stashing I/O write, and no hold or release names it in
                                that cycle. A release names a head that is active or decided, and
                                two releases differ
   Trackers (issue tasks only)  A tracker is ready only while valid, is not released while ready,
                                stays ready until taken and is not ready after, and only free
                                trackers are allocated. The head task proves these of hk_tracker
   Recall queue (queue tasks)   A pass is a miss of a general tracker or the walk. An operation has
                                one pass at a time from P2 to the cycle after its decision, and a
                                parked miss makes none. A miss is parked from the second cycle after
                                the decision that parks it to its wake-up, unless its set is woken
                                in the first. Only a pass that needs a recall tracker fits or is
                                refused by the request port, and a parking pass needs none. A pass
                                holding a tracker is not refused by the port and meets no pending
                                request pulse and no release in its decision cycle
   Lifetimes (pass, round)      Once a tracker has been held for a ticket for 2 cycles and no pass
                                of its operation is in flight, a pass of the operation enters P2,
                                so the pass that takes a gift decides within 6 cycles of it. In the
                                round task, a busy reserved tracker is released within 8 cycles, or
                                9 when its releases are held in the eighth
   ===========================  ====================================================================

The same properties and the assumptions on the other units are concurrent
assertions in ``rtl/chk/hk_tracker_chk.sv`` (through the same reference module,
and the issue bound of 2 x NUM_TRK lookups), ``rtl/chk/hk_retry_chk.sv``,
``rtl/chk/hk_dir_pipe_chk.sv`` and ``rtl/chk/hk_race_effect_chk.sv``, at full
size, where the head bound is 2 x 64 + 4 = 132 cycles, the issue bound 128
lookups and the grant bound stays 20. The ready-wait bound of the issue task is
a step of the head proof and has no assertion of its own. The committed-entry
check leaves out the owner of an install pass, whose requester the pipeline
does not carry. They run in every top-level and tracker unit test, in both
simulators where the test list asks for both, and the assumption checks there
show that the real units keep them in those tests.

The tracker proofs leave out the ack counters, the busy-way query, the way and
set fields and the transaction identifier, which are tied to zero, and they
start from one reset. The drop proof covers hk_race_effect alone: it proves the
rules of the drop port, not that the memory unit never needs a drop that was
discarded.

Known issues
============

Each line below is a missed target, a failing test, a feature not yet built or
a weakness found by review, with its reason.

.. table:: Known issues

   ===  ====================================================================================
   No.  Issue and reason
   ===  ====================================================================================
   1    Warm streaming reaches 66% AXI read data busy (``top/stream``, ``top64/stream``).
        Once agents evict, every miss needs three or four flits on each one-flit link, which
        caps read data at 67% or 50%. One header per cycle is required, so the design is not
        changed.
   2    Overload past 56 outstanding misses reaches 50% (``top/stream``, ``top64/stream``).
        Each retried request costs a Retry and a CreditGrant on the outbound link.
   3    LP64 misses the fairness target: ``top64/fairness``, with all 64 agents, measures 62
        against the required 32. With one request per agent on the line and grants in age
        order, the specification's bound for 64 agents is 63, so the design is not changed.
   4    The layouts meet sign-off with 14.6 ps (FM32) and 9.0 ps (LP64) of hold
        slack at BC (``make pnr``). Hold is repaired on estimated wires before detailed
        routing and not again after it, so the margin of 40 ps stands in for a repair on
        routed wires. The macros have one Liberty view, used at both corners. No DRC or
        LVS of the merged layout was run beyond the router's own DRC
   5    The sender checks on responses and data keep, for an invalidation of several
        sharers, the groups of agents it went to, not each agent. A stray answer from an
        agent in a snooped group, or a second answer from a snooped agent, is taken and can
        end the wait early. Only an agent that breaks the protocol sends one.
   6    The tracker proofs but grant_wait hold for every depth, but only at the reduced
        sizes (4 agents, 4 trackers, two lines), so the full-size head bound of 132 cycles
        and the issue bound of 128 lookups are checked only by the assertions in
        simulation. The proofs leave
        the ack counters out (section 5).
   7    The cycle in which the trackers take an operation is not seen at the ports, so the
        reference model keeps an agent request and an I/O operation on one line unordered
        until a commit shows their order. A fault that lets an I/O operation pass an agent
        request that the trackers had already taken, with entries and data that fit the
        other order, would not be caught.
   8    ``top/io_order_race`` never has the I/O write commit first after the ReadUnique was
        accepted. ``top/io_order_backlog``, which keeps agent requests waiting in the
        inbound request buffer, reaches that case in 6 and 9 of 72 rounds (seeds 1 and 2)
        and ``top64/io_order_backlog`` in 9 of 72. The cover point
        ``hk_tb_cov_trk.c_io_write_ahead_same_line`` sees only the head of the buffer. Its
        LP64 count (section 4.1) comes from other tests, because the LP64 backlog runs never
        had the ReadUnique at the head when the write took the port.
   9    ``top/maint_walk_bound`` takes A and L of the walk pass bound out of the port
        traffic, the commits and the ticket monitor: a transaction from its acceptance, a
        recall from its commit, each to its last message or the memory write of its dirty
        data, plus 4 cycles to the release, with the waits of the transaction's own ticket
        taken off A. A still includes the time requests wait for a claim in the full set,
        so the testbench's bound is loose: seeds 1 and 2 give A of 741 and 1,092 cycles and
        walk pass bounds of 977 and 1,318 against worst waits of at least 156 and 172
        cycles. The tracker checker's A, taken inside the tracker, is tighter.
        ``walk_beside_scrub`` keeps one set's lookups coming while scrub passes take
        turns with the walk, and the longest walk pass that ``a_walk_granted`` saw there
        is 25 cycles, so the 40-cycle walk pass of Hokitika-HN Interface Specification,
        section 16.7, is reached by no test. Its 35 cycles to the slot and 5 to the
        result were worked out by hand, not proved. The proofs of the queue (``make formal``,
        queue tasks) hold at the reduced size only.
   10   The walk takes its recall trackers through the recall queue with one ticket, which
        waits in age order with the tickets of victim recalls and claims and has no priority
        over them. A walk pass can wait behind up to 56 older tickets and the trackers they
        pass on, each wait within the bound of Hokitika-HN Interface Specification, section
        16.7, so a sweep over full sets under steady miss traffic can take far longer than
        the same sweep alone. ``a_walk_granted`` checks each walk pass wait against that
        bound.
   11   The pipeline model checks only that the pipeline can drain. A copy without the
        busy-way mask fails only on the claim covers it no longer reaches, so the model does
        not show that a miss in a full set stops replaying. Review row 6 rests on
        ``top/set_full`` alone.
   12   The random I/O master never has two writes with different IDs outstanding to one
        line. Their order is free, and when neither snoops, nothing at the ports shows which
        went first, so the reference model could not check the final value.
   13   The reference model gives each SnpCopy of a line to the oldest I/O read of that line
        that has not shown a lookup, in AR order. A read that looked up without a snoop
        shows it only by its data, so until then it is checked against any value the line
        held unowned while it was outstanding. When the read bound to a copy returns a beat
        that fits only such a value, on its first beat or on a later one, the copy passes to
        the next read of the line in AR order, which takes it only if nothing else explains
        its data. The copy and the sampled value can agree on the first half of the line, so
        the model cannot always decide on the first beat. A younger read may also take the
        copy on its first beat when every read of the line from the bound one up to it
        either sampled such a value or was offered the copy of an older read, because each
        of them could then have looked up before it. A later read of the line that has
        already returned, without a copy, data that the copy holds may also have been its
        reader, and the read bound to the copy may then return a value it sampled. The model
        took this last rule after a change of I/O arbitration timing, not in this release,
        raised a false error in ``top64/io_reset``.
   14   During a walk, the reference model cannot tell a walk recall from an Atomic that
        hits the same line, because both commit state I and snoop every holder. It takes the
        walk's recall, and leaves such recalls out of the ``WALK_RECALLS`` bound and out of
        the check that every walk recall has ended at DONE. It also stamps a fence when the
        test injects the upset, where the design stamps it when a pass finds it, so the
        fence tests let a pass find each upset before the next FLUSH_DONE write.
   15   ``top/claim_release`` reaches counterexample 13 of the pipeline model (a claim whose
        line's head is released in the claim's P5 cycle while P1 allocates a request for
        that line) in one of its 72 rounds on each seed. A change of a few cycles in the
        pipeline would move the case off the test's grid of offsets, which
        ``hk_tb_cov_trk.c_claim_head_released_request`` would then show as a cover point
        never hit. No test makes the same coincidence with a walk pass.
   16   The equivalence check from reset (``make mutant-equiv``) gives no proof on
        hk_tracker, even against an unchanged copy: it reports a difference at
        ``ent_atom_op``, which comes straight from a data register without reset. No
        hk_tracker mutant can therefore be closed as equivalent. Its rows are killed by
        tests, except row 2, which is waived.
   17   Mutant row 52 is proved equal by an open-tool flow (``make mutant-prove``) because
        the equivalence check gave no answer on hk_mem_rd. That flow reads the FM32 build
        only, sets undefined constants to zero in both copies, and needs a hint naming the
        register that differs and the condition under which it must agree (bypass_beat while
        bypass_valid is set). The hint is checked, not assumed, and without it the flow
        gives no answer.
   18   Two helper pairs are still written twice: the group-first and index functions of
        hk_race_pick and hk_race_queue (the copy in hk_race_pick carries mutant row 44, so
        it stays in its file), and ``sharers_ok`` in ``dv/formal/hk_dir_entry_fv.sv`` and
        ``rtl/chk/hk_dir_pipe_chk.sv``.
   19   Outbound credit returns pass two registers before the credit counters, so that a
        return made in the first cycle after rst_n rises is counted. Every outbound credit
        is therefore counted two cycles after its return, which matters only to a mesh that
        gives the home few credits. After rst_n is sampled low the units run for two more
        edges with their ports gated, and all they do then is discarded at the reset.
   20   The I/O and APB checkers are off while their port is gated around a reset, so the
        other side's handshakes in those cycles are not checked.
   22   Every APB access takes exactly one wait state, writes included, so each access holds
        the bus for three cycles.
   23   ``top64/io_random`` seed 1 reaches its dirty-merge goal with a single merge, so a
        small change of timing could lose it.
   24   The build of the top-level testbenches compiles the files that hold a coroutine of
        over 20,000 lines without optimization, found by the generated file names of
        Verilator 5.052. Another Verilator version may name them otherwise. The mutant
        builds use other Verilator optimization options than ``make test`` (13 rows were
        compared, not all).
   25   ``top/victim_storm`` and ``top64/victim_storm`` keep every reserved tracker busy
        by holding the answers to the hot set's victim snoops in the network for about
        2,000 cycles, and hold every way of the set by parked CompAcks for about 4,700.
        The A and L that they measure from the ports therefore grow to about 4,700 and
        2,200 cycles (L is about 180 without the held answers), and their round of
        A + L + 40 cycles to about 7,000, so their check of the recall queue bound is
        loose. Their worst wait is about 1,200 cycles. The test reads the tracker number of
        each victim SnpInv and takes 0 to 55 as general trackers, as the ticket numbering
        of the Hokitika-HN Interface Specification (section 10.1, Recall queue) implies.
        The LP64 runs use 32 of the 64 agents and give the same figures as FM32.
   26   ``top/reset_live_stall`` and ``top64/reset_live_stall`` hold I/O R and B, then
        memory W and AW, for up to 4,000 cycles while agents and the I/O master keep
        issuing. The memory write and the B response of an I/O write are then seen long
        after later operations on its line, so the reference model takes three more rules.
        An agent request whose response comes from a tracker other than the lookup bound to
        it gives that lookup to an I/O write of the line. When a write shows its lookup,
        the older writes with its ID that could have looked up without a snoop or an entry
        change are applied first. A memory write that fits the write bound to the line's
        lookup, merged on the line as it stands, moves that lookup to the next write with
        its ID. A write that changes no byte may also go ahead of an agent request that
        has returned its data. These rules widen what the model accepts: a design that let
        a write pass an older one with its ID that changes no entry, or that answered with
        the wrong tracker while an I/O write waited on the line, would not be caught.
   27   The SnpCopy rules of issue 13 widen what the reference model accepts. A design that
        sent SnpCopy for a read while an older read of the line had not yet looked up, or
        that gave the copy to the wrong one of two reads of the line, would not be caught
        whenever the data of each read also fits a value the line held, unowned or in the
        copy, while that read was outstanding. ``top64/io_reset`` seed 7,
        ``top64/io_random`` seed 19, ``top/io_random`` seed 24 and ``top64/reset_live`` seed
        24 failed under the earlier rules. In each of them the design gave the copy to a
        younger read of the line than the model had chosen, and every read returned exactly
        the data its own tracker had taken in, from memory or from the copy. The four runs
        are in the test list.
   28   A pass without a ticket can be refused in the first two cycles after the decision
        that parks a waiting miss, and a pass without a ticket that is refused can be
        overtaken by one that decides in the next cycle, because the recall queue forms its
        conditions from registers (specification, section 10.1). Both are low in severity.
        The wait bound allows for them, and the RTL is not changed.
   29   The recall queue's order, round and wait bounds are proved at one reserved tracker
        and four tickets only, with a gift taken within 6 cycles and a reserved tracker busy
        for at most 8. At full size they are the assertions ``a_tkt_ahead``,
        ``a_tkt_round`` and ``a_tkt_bound`` of ``rtl/chk/hk_tracker_chk.sv``, with the
        round of A + L + 40 cycles taken from the longest lifetimes seen so far, so they
        hold only as far as the tests reach. The round and wait tasks rest on the count
        task, so only the count task catches mutant rows 68 and 69.
   31   Mutant row 77 registers whether a ticket waits from the parked mask of the current
        cycle (``parked_m`` in place of ``still_parked``), so a woken miss counts as parked
        for one cycle more and a pass without a ticket can take a recall tracker ahead of
        it. ``tracker/wake 1`` kills it, and so do the wake task and the allocation rule of
        the count task of ``make formal``. The wake test reaches the case that shows the
        fault to a pass (a wake-up of a parked miss that holds a ticket, with only that
        ticket waiting and a pass without a ticket deciding in the next cycle) once on
        seed 1, and not on seeds 2 to 6, so the testbench's own check of the rule rests
        on one seed. ``a_tkt_woken`` checks the rule in every cycle after a wake-up, with
        or without a pass. ``tracker/random 1``, ``claim 1``, ``park 1`` and ``queue 1``
        still pass on the fault, because none of them wakes a parked miss that holds a
        ticket while a recall tracker is free.
   33   Smaller weaknesses of the checks. ``hk_maint_chk`` reads A, L and the walk ticket's
        place from the tracker checker by hierarchical name. The bound checker fixes the
        outbound credit delay at two registers, so a mutant of that depth does not build.
        ``reset_live`` gathers its held channels for up to 8 tries of 1,000 cycles and lets
        traffic run between tries, because the block need not present a new AW while W is
        held.
   34   ``top/reset_live_stall`` seed 15 and ``top64/reset_live_stall`` seeds 14 and 19 failed
        with a reference-model error on the old word of an AtomicResult (cycles 9,554,
        19,576 and 15,176). The design was right and the model lacked a rule. In each run an
        I/O write to an uncached line had its W beats in and the previous write with its ID
        visible when an Atomic to the line arrived with a credit, so either could look up
        first (Hokitika-HN Interface Specification, section 9.1). The design took
        the write first. It snooped nobody and changed no entry, and the Atomic then missed
        and read the written line from the write buffer. In seed 15 the returned word
        (12b6d742b573738d) is word 0 of the write's first W beat. The write's memory W
        beats and its B were held by the test and then lost at the next reset, so the old
        word was the only sign of that order. The model took such a write ahead of a read
        only from CompData, and now also from the old word of an Atomic that has found no
        dirty data. The old word shows one 64-bit word only, so a write that looked up first
        is accepted when it gives that word, whatever it wrote to the other seven. The same
        order shown first by the Atomic's own memory write has no rule yet and would be
        reported as a model error, which no run has reached. The three runs now pass, and
        so do seeds 1 to 6 on both builds. Before ``reset_live`` ended with directed I/O,
        ``top64/reset_live_stall`` seed 15 also failed, on one byte of an I/O read beat in
        its last stretch. That run no longer reaches the case, and its cause was not found.
   35   A write that asks for a stash keeps its I/O slot after B until its tracker is
        released, which the ports do not show. While such a write may still hold its slot,
        ``hk_tb_io_turn_chk`` accepts the readies of any number of free slots that the
        pending writes allow, and it is exact again once the readies show every one of those
        slots free. A write counts as holding its slot from its StashData to its StashAck,
        or to its release commit after a refusal. It is pending after that, and from B on
        when neither its StashData nor a dropped stash has been seen. The check therefore
        misses a pending slot freed early or late while the readies fit some allowed count,
        and a channel kept waiting past its second cycle while the only free slot was a
        pending one. A StashData that two open writes to one line and target could have
        caused, and a write that asked for a stash and got B SLVERR, make the write pending
        and not held. A pending slot that is never freed is found only once the port is
        seen full.
   36   The reference model cannot see why a stash is dropped at the lookup, because the
        busy ways, the claims, the recall trackers and the snoop unit are not seen at the
        ports. On a miss it therefore accepts either the stash's commit or an ordinary
        write, so a design that dropped a stash it could have placed would not be caught
        by the model. The way choice and the drop reasons are checked at the filter
        pipeline by ``dir_pipe/stash``, and each drop reason has a cover point in
        ``hk_stash_chk`` that ``make coverage`` requires hit.
   37   A release pass that finds its way fenced by a double-bit error writes nothing, so
        that transaction has no second commit (specification, I/O stash section).
        ``stash_upset_release`` injects such an upset on both builds, and the reference
        model now ends the write at the fence. An upset found by a scrub pass before the
        decline is handled by the same model rule but has no test.
   38   A second StashAck that arrives after its tracker has been given to a later
        stashing write of the same line and target is taken as that write's answer. The
        sender check cannot tell the two apart. Only an agent that breaks the protocol
        sends one.
   39   The protocol model checks the stash with one I/O write per run, agents limited to
        ReadShared, Evict and WriteBack with one request outstanding in total, and no
        stores, so dirty data discarded by the write, a second write, and a write starting
        while the previous one waits for its StashAck (review row 28) are left to the
        simulation tests (Hokitika-HN Protocol Models, section 2). The pipeline model
        leaves out the recall queue: a refused pass drops the stash there.
   40   The STASH_* counts are exact only while no stash is in progress, because their
        update is not timed against the events that decide them. The tests read them once
        the block is idle. Their saturation at FFFF, and that of QOS_RETRYc, is proved by
        the maintenance tasks of ``make formal`` and not reached in simulation.
   41   The I/O unit reports the poison of a merged line from the data buffer's line
        poison, which it writes into both beats of the line. A data buffer with poison per
        beat would need the merged poison taken from both beats.
   42   ``top/stash_drop_both`` and ``top64/stash_drop_both`` reach a stash dropped at
        an AW handshake in the same cycle as another dropped at its lookup at one offset
        of their sweep of 41, and ``stash_drop_claimed`` relies on the ticket monitor,
        an internal probe, to know that every claim was in place at the stash's lookup.
   43   Of the random I/O stimulus, only ``io_random`` asks for stashes (on 30% of its
        writes). The other I/O tests keep every write ordinary unless the test is a stash
        test, so their traffic patterns (backpressure, same-ID order, fenced sets, resets)
        meet stashing writes only in the directed ``stash_*`` tests.
   44   The clean-clone ``.ci/run`` of the QoS partition, run alone on eight cores, misses
        the 45 minutes and the half-hour aim: ``make test`` took 821 s, ``make coverage``
        5 s, and lint, elaboration and the proofs (79 s, 2 s and 330 s) ran beside them,
        but the mutant stage, 93 rows, took 3,050 s, and the whole run 64 minutes
        40 seconds. The mutant builds, which compile the generated
        testbench files that a fault changes, are most of it. No change was tried to
        shorten the stage. In that run row 31 ended without an answer, because the view
        of the write buffer that its proof uses lacked the buffer's new QoS ports. The
        view was mended after the run and row 31 proved equivalent alone (``make mutants
        MUTANT_ROWS=31``), but the whole ``.ci/run`` was not repeated.
   45   The grant_wait task fails at step 27 of its bounded check of depth 32 (section
        5): the head of a grant queue counts 21 cycles against the bound of 20 while the
        I/O unit holds the turn and partition writes withdraw its offer. Every
        counterexample found used such writes, which the specification's wait bounds
        exclude, but the task's property does not, and whether the design can pass the
        bound without them was checked only to step 30, by hand. The task is listed as
        known in the Makefile, so its counterexample does not fail ``make formal``. It
        remains a bounded check, because no invariants were found that prove it.
   46   The bound of 31 completions within a class (specification, section 10.2.8)
        assumes that the interval from a request's CreditGrant to its resend does not
        let a newer request of another agent be allocated on the line. Between the grant
        and the resend the queue can be empty with a free tracker, and a request sent
        without a credit is then allocated ahead of the resend. The fairness test keeps
        the trackers full, so it does not reach this case. Release 1.0 had the same gap.
   47   A class with no reserve is not protected from its own I/O operations. With a
        limit of 8, eight I/O reads whose master stalls R hold every tracker the class
        may take, and its agent requests wait for the stall. The bound for a class with
        no reserve holds only for a limit of at least N (specification, section 10.2.8).
   48   A faulty agent can keep trackers promised: one that never spends its grants
        keeps them promised for ever, one that breaks the limit of 8 requests can wrap
        its unspent-grant count of 4 bits, and a wrong-class resend that names a class
        whose grant is still in flight to the agent is taken as that grant's resend, so
        the grant that arrives later stays promised until the agent's next Retry in that
        class.
   49   The protocol model checks the classes with one line, two requests outstanding in
        all, ReadShared and Evict only, no stores and one ordinary I/O write (Hokitika-HN
        Protocol Models, section 2.4). The wrong-class credited request is written in
        the model but was not run. The two class runs took 156 s and 221 s of processor
        time but 548 s and 900 s elapsed on a machine shared with other work, so the
        five-minute limit of ``make model`` was met in processor time only, and
        ``make model`` as a whole was not run. The four other protocol runs were not
        run again on the new source.
   50   The reference model cannot see the free tracker count, so it accepts either an
        allocation or a Retry for a request without a credit, and it checks the
        cross-class order of grants only where a class's reserve shows that the older
        head must have been eligible. It does not follow the trackers held by I/O
        operations, and it checks QOS_HELD and QOS_RETRYc only while the block is idle.
        The exact rules are checked by ``hk_retry_chk`` and by the partition tasks.
   51   ``a_grant_wait`` in ``hk_retry_chk`` bounds a queue head's wait by (A + 1) x 20
        cycles in which its class is eligible and the response channel is ready, A being
        the older entries when it became head. The specification's bounds in cycles are
        checked only by the directed tests and by ``io_random_qos``, which take T(c) and
        Tmax from the model's longest tracker life and grant-to-resend time plus 32
        cycles, and bound the I/O turn and a full response queue loosely from the port.
        ``io_random_qos`` checks the bound of classes with a reserve only, because the
        model does not measure how long I/O operations and recalls hold trackers, and the
        step in which an agent makes a chosen line dirty is bounded there only by the
        progress watchdog and the cycle budget.
   52   The I/O unit's choice among classes was tested, with ``cls_ok`` forced, in a
        unit bench that is not in the project. The project's tests reach it only at the
        top level (``qos_io_reserve``, ``qos_io_classes``, ``io_random_qos``).
   53   ``top64/reset_live_stall`` seed 14 failed in the reference model, which lacked a
        rule. An Atomic and a partial I/O write waited on a coarse S line. Both snoop every
        agent of the set groups and commit I, so the model bound the lookup of tracker 9 to
        the Atomic, while the design had taken the write first, as Hokitika-HN Interface
        Specification, section 9.1, allows. The write released tracker 9 in cycle 5,776,
        once it was visible, with its memory W beats and its B still held by the test, and a
        ReadUnique on another line committed with tracker 9 in cycle 5,787. The model now
        takes a tracker named on another line, while it binds that tracker to an agent
        request that has sent no response and has every ack in, as the sign that an I/O
        write of the request's line took the lookup. The oldest write with its W beats in
        and its ID order met whose lookup fits takes it and is visible from then on, and the
        request waits again. This widens what the model accepts: a design that gave away the
        tracker of such a request while a fitting write waited on the line would be caught
        only when the request's response or its data shows it, at the latest by the check at
        the end of the run that every transaction is released.
   54   ``top/io_random_qos`` and ``top64/io_random_qos`` seed 2 fail in the model, which
        keeps the I/O reads of a line in AR order across IDs. Reads of different IDs and
        classes may be committed on a line in either order (specification, I/O port
        ordering), and a read waits behind an older read of its own ID whose class cannot
        take a tracker. The model then marks an older read as looked up when a younger
        read of another ID returns, so the older read's later SnpCopy is unexplained
        (FM32, cycle 1,506), or gives a SnpCopy to the oldest read of its line while the
        data goes to a younger read of another ID (LP64, cycle 1,007). No assertion fires
        and the design's order is allowed. Both runs are marked known.
   55   ``WALK_PROGRESS.SET`` reads 0 for a few cycles after a WALK_CMD write and then
        names the set the walk is on, which moves to the first set already during the
        filter initialization, where the register table calls it the set of the walk's
        latest pass. ``WALK_STATUS.LINE_MODE`` reads 0 in the first read after a
        line-mode command. The specification gives neither timing, and
        ``walk_during_init`` accepts both readings.
   56   Mutant row 90 survives: it changes the reset value of the I/O unit's read-write
        turn, which only picks whether a read or a write that wait together first after
        reset goes to the trackers first. The specification allows either, so no check
        at the ports can tell. It is marked known in the mutant table, and no proof of
        equivalence was tried.
   57   With one slot wait per kind of maintenance pass, walk and scrub passes can each
        take one pipeline slot in 16 ahead of agents, two in 16 in all, where one shared
        wait allowed one. The test of the turn, ``walk_beside_scrub``, times walk results
        at the port only from register reads three cycles apart, so the port check alone
        sees a pass of about 43 cycles or more, and 41 or 42 cycles are caught by
        ``a_walk_granted``. It does not time the passes of the walks that recall hot
        lines, the last pass of each walk or the sweeps past their first 32 sets.
   58   The tracker proofs take the I/O unit's per-class wait flags as free inputs, with
        rules on offers and flags read from hk_io, which no proof checks on hk_io. The
        flags are checked against the operations ready to ask only by ``a_cls_wait`` in
        simulation. The harness lets a partition write land in every cycle, where the
        register block takes one every three. The reference's grant queue of a class (8
        entries) can hold 9 when an agent spends a grant still in the response queue, so
        part_order proves that grants leave the response queue in the order given in
        place of the grant order, which grant_order proves. Whether that overflow
        reaches the simulation checker ``hk_tracker_chk`` was not checked.
   59   ``make -j 2 pnr`` stops after the flow's first step with no message, so the two
        builds are laid out by two separate calls (README).
   60   No mutant rows were drawn on the lines that the mends of the I/O turn, the
        maintenance pass waits and the port constraints added or changed. The rows on
        moved lines follow them (``dv/mutants/mutants.tsv``).
   61   ``qos_io_turn`` counts a transaction as ended when its FwdAck and its CompAck have
        arrived, which holds only because every transaction it measures is a forwarded
        ReadShared. No cover point of the testbench shows a grant held for an I/O
        operation whose offer is not up, which the part_cover task reaches.
   62   ``top64/reset_live`` seed 24 failed after the mend of the I/O turn in the
        reference model, which lacked a rule. Three class-0 reads of one line entered the
        trackers in AR order. The first found the line not held in E and read memory
        without a snoop, which nothing at the ports shows, and the other two each sent
        SnpCopy to the owner. The model bound each copy to the oldest read that had not
        looked up, one read too old, and when the youngest read returned first it found
        its data in no value it could give that read. The model now moves every copy one
        read younger when a read's data fits the copy held by the nearest older read of
        its line, the oldest read of the chain holds a sampled value and the reads
        between could have read the line without a snoop. This widens what the model
        accepts: a design that gave a read the copy meant for an older read of its line,
        where the values are equal or an older read could have read without a snoop,
        would not be caught.
   ===  ====================================================================================
