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
each test prints its figure in a ``TARGET`` line. The table below gives the
figures of the FM32 build with the test that measured each one.

.. table:: Performance targets, FM32

   ==============================================  ==========  ========  =====================
   Figure                                          Target      Measured  Test
   ==============================================  ==========  ========  =====================
   Header accepted to memory read issued           7 cycles    3         top/latency
   Header accepted to first snoop at the port      7 cycles    7         top/latency
   Header accepted to first forwarding snoop       7 cycles    7         top/latency
   Completions a request waits behind after its    32          31        top/fairness
   first Retry, all agents ReadUnique one line
   AXI read data busy, streaming cold misses       90%         100%      top/stream
   AXI read data busy, warm streaming              90%         66%       top/stream (missed)
   AXI read data busy, overload past 56 misses     90%         50%       top/stream (missed)
   ==============================================  ==========  ========  =====================

The warm and overload figures are not targets of the requirements, which set
the cold-miss condition, but they are printed beside it. Their causes are
given in section 4.

The table below gives the same figures for the LP64 build, measured by the
same tests on the LP64 testbench build. The fairness test there runs with all
64 agents.

.. table:: Performance targets, LP64

   ==============================================  ==========  ========  =====================
   Figure                                          Target      Measured  Test
   ==============================================  ==========  ========  =====================
   Header accepted to memory read issued           7 cycles    3         top64/latency
   Header accepted to first snoop at the port      7 cycles    7         top64/latency
   Header accepted to first forwarding snoop       7 cycles    7         top64/latency
   Completions a request waits behind after its    32          62        top64/fairness (missed)
   first Retry, all agents ReadUnique one line
   AXI read data busy, streaming cold misses       90%         100%      top64/stream
   AXI read data busy, warm streaming              90%         66%       top64/stream (missed)
   AXI read data busy, overload past 56 misses     90%         49%       top64/stream (missed)
   ==============================================  ==========  ========  =====================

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

The full FM32 design is synthesized by ``make synth`` for the ASAP7 slow
corner (RVT cells, the fakeram7 macros as black boxes) at 425 MHz (2,353 ps),
with the constraints of ``syn/hk_top.sdc``. The table below gives the figures
of that run, beside those of the previous release.

.. table:: Synthesis, slow corner

   ==================================================  ======================  ======================
   Figure                                              This release            Previous release
   ==================================================  ======================  ===============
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
                     the FM32 build (``top``) and the LP64 build (``top64``), on fixed seeds under
                     Verilator, with a subset also under the second simulator. Seven tests fail and
                     are listed below
   ``make mutants``  30 one-line deliberate faults applied to copies of the RTL
                     (``dv/mutants/mutants.tsv``): 25 killed, 2 waived as equivalent,
                     3 open and listed below. The three rows drawn later for the I/O unit
                     (35 to 37) were run on their own and all three were killed, one by the
                     I/O unit's checker and two by the cycle watchdog
   ================  ==================================================================================

The top-level testbench surrounds the block with 32 behavioural L2 agents (64
on the LP64 build), a network model that delays and reorders every message,
including FwdData, and an AXI memory model of 50-cycle latency with reordering
and error injection. The C reference model is written from the specification
as guarded rules over the home, the agents and a message multiset. Each cycle
it selects the rules that explain the traffic seen at the ports, several per
cycle, and a monitor bound to the directory pipeline gives it every commit,
which must equal the model's entry, LP64 pointer slots and coarse group bits
included. It checks exclusive ownership, filter coverage, every data value
against the last value written and the Retry and grant order.

The protocol models (``make model``, outside continuous integration) are
described in ``doc/models.rst``.

Not run in this release: the formal proofs, coverage measurement, the layout
and equivalence of ``make pnr``, and a simulation of the synthesized netlist.

Known issues
============

Each line below is a missed target, a failing test, a feature not yet built or
a weakness found by review, with its reason.

.. table:: Known issues

   ===  ====================================================================================
   No.  Issue and reason
   ===  ====================================================================================
   1    Warm streaming reaches 66% AXI read data busy (``top/stream``). Once agents evict,
        every miss needs three or four flits on each one-flit link, which caps read data at
        67% or 50%. One header per cycle is required, so the design is not changed.
   2    Overload past 56 outstanding misses reaches 50% (``top/stream``). Each retried
        request costs a Retry and a CreditGrant on the outbound link.
   3    LP64 misses the fairness target: ``top64/fairness``, with all 64 agents, measures
        62 against the required 32. With one request per agent on the line and grants in
        age order, the specification's bound for 64 agents is 63, so the design is not
        changed.
   4    The I/O-coherent AXI4 slave is not built. Its ports are present and every ready
        output is low.
   5    The maintenance unit has no tests in ``make test`` yet. A queued walk recall holds
        its recall tracker from the moment it is queued rather than from when it reaches the
        head of its line, so a walk over many held lines can hold all 8 reserved trackers
        while it waits. The P4 range compare and the walk's way choice are not yet timed by
        ``make synth``.
   6    The sender checks on responses and data keep the target groups of an invalidation
        of several sharers, not each agent. A stray answer from an agent in a snooped group,
        or a second answer from a snooped agent, is taken and can end the wait early. Only an
        agent that breaks the protocol sends one.
   7    The formal proofs, the coverage measurement and the layout (``make pnr``) are not
        done in this release.
   8    The snoop job store (64 jobs, 5,696 bits) is kept in flip-flops outside the RAM
        wrapper, above the 4,096-bit size at which the wrapper uses macros.
   9    Before repair, the worst endpoint of ``make synth`` is at -426 ps, in the tracker's
        wait-list links after a release, and runs of intermediate versions moved it between
        -348 and -786 ps on other paths (section 2). No path has been shown to have margin
        before layout.
   10   Three mutants survive and are open (rows 22, 28 and 31 of ``dv/mutants/mutants.tsv``).
        Each is equivalent at the block's ports by reasoning, as its row says, but no
        equivalence check has proved it and no test sees it. Two more are waived.
   11   The I/O unit's own checker fires in ``top/io_random`` (seeds 1 to 3),
        ``top/io_backpressure`` and ``top/io_reset``: a B leaves ahead of an older write with
        its ID (``a_b_order``), and a write looks up before the older write with its ID
        released its line (``a_lookup_order``). Run on past the checker, the reference model
        found no error at the ports in those tests, and with the checker's later revision,
        which stamps each slot with a run-long count, the same tests pass.
   13   The random I/O master never has two writes with different IDs outstanding to one
        line. Their order is free, and when neither snoops, nothing at the ports shows
        which went first, so the reference model could not check the final value.
   14   The reference model gives each SnpCopy of a line to the oldest I/O read of that line
        that has not shown a lookup, in AR order. A read that looked up without a snoop
        shows it only by its data, so until then it is checked against any value the line
        held unowned while it was outstanding, and a copy later moved on to the next read
        does not narrow that read's earlier values.
   15   ``top/io_backpressure`` seed 1 fails at cycle 11555: line 0x19da11 commits I (tid 9)
        while the model expects the credited ReadUnique from agent 24, accepted at cycle
        11540, to commit E. The commit is that of an I/O write to the line accepted on AW
        at cycle 11543, and the model before the change to SnpCopy order fails the same
        way. The cause is not yet found.
   16   ``top/io_same_id`` seed 1 fails at cycle 25979: agent 4 sends ReadShared on line
        0x1f60c81, which it holds in S. The test ends with one ReadShared command per agent
        on its own line, sent whatever the agent holds. Agent 4 took S on that line at
        cycle 25255 with a ReadShared of the random phase, retried and sent again with a
        credit at cycle 25200, after the random phase had ended. The model is right to
        reject the request, so the fault is in the test, not in the design.
   ===  ====================================================================================
