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
   Completions a request waits behind after its    32          30        top/fairness
   first Retry, all agents ReadUnique one line
   AXI read data busy, streaming cold misses       90%         100%      top/stream
   AXI read data busy, warm streaming              90%         66%       top/stream (missed)
   AXI read data busy, overload past 56 misses     90%         49%       top/stream (missed)
   ==============================================  ==========  ========  =====================

The warm and overload figures are not targets of the requirements, which set
the cold-miss condition, but they are printed beside it. Their causes are
given in section 4.

Synthesis
=========

Both variants of the full design are synthesized by ``make synth``, one run
each (``make synth-fm32`` and ``make synth-lp64``), for the ASAP7 slow corner
(RVT cells, the fakeram7 macros as black boxes) at 425 MHz (2,353 ps), with the
constraints of ``syn/hk_top.sdc``. The table below gives the figures of both,
with the I/O and maintenance units built.

.. table:: Synthesis, slow corner

   ==================================================  ======================  ======================
   Figure                                              FM32                    LP64
   ==================================================  ======================  ======================
   Cells                                               284,385                 290,249
   Registers                                           70,456                  72,236
   Area (square micrometres)                           134,061                 135,004
   Area of the macros (square micrometres)             95,647                  95,647
   Clock at the layout estimate                        Missed by 127 ps        Missed by 93 ps
   Worst endpoint before repair (ideal clock,          -617 ps                 -752 ps
   wires by fan-out)
   ==================================================  ======================  ======================

Both variants use the same macros: 32 fakeram7_256x256 for the filter, four
fakeram7_64x256 for the data buffer and one for the atomic operands. An LP64
filter row holds three 72-bit ways in 216 of its 256 bits. Synthesis trades
any spare time for area, so the slack at the layout estimate is near zero
whenever the clock is met, and the spare time of a build for speed is reported
only then.

In both variants the clock is missed at the layout estimate on the path from
the maintenance walk's range bounds to its line-mode register. The next
latest paths run in FM32 from the write buffer's fill head into the I/O write
collection RAM, and in LP64 through the atomic adder and from the P5 decision
into the snoop unit's last-target flag.

The LP64 work was measured on its own before the I/O and maintenance units
were merged. There the FM32 build had 212,840 cells, 52,486 registers and
124,584 square micrometres, against 223,475 cells, 55,996 registers and
126,140 square micrometres before it, mainly because the snoop job store no
longer copies the line and txn that its tracker holds. It met the clock with
736 ps to spare in a build for speed (734 ps before). The LP64 build had
220,924 cells, 54,242 registers and 125,653 square micrometres, and 757 ps to
spare. The worst endpoint before repair moved from -412 ps to -640 ps in FM32
(-349 ps in LP64), on paths in hk_mem_rd whose logic the LP64 work did not
change. That figure moved by some 200 ps between runs of designs that differed
only in other units, so it measures how much synthesis leaves to repair rather
than a property of one path.

The worst paths before repair are the table below, three per variant. None
has been through placement, so the release's layout run (``make pnr``, not run
yet) decides whether they close.

.. table:: Worst paths before repair

   =======  ==============================================================  ==========
   Variant  Path                                                            Slack (ps)
   =======  ==============================================================  ==========
   FM32     Free general tracker count to the tracker wait-list links       -617
   FM32     Free general tracker count through the P5 recall to the         -569
            hk_snoop store select
   FM32     hk_race I/O start pick, round-robin pointer to itself           -548
   LP64     hk_mem_rd read data head to the hk_dbuf line poison             -752
   LP64     Maintenance walk line to its state register                     -535
   LP64     Grant reservation count to the tracker wait-list tails          -506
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
   ``make test``     The unit testbenches of hk_tracker with hk_retry and of hk_dir_pipe, and the
                     top-level testbench against the C reference model, on fixed seeds under Verilator,
                     with a subset also under the second simulator. Every listed test passes
   ``make mutants``  30 one-line deliberate faults applied to copies of the RTL
                     (``dv/mutants/mutants.tsv``): 25 killed, 2 waived as equivalent,
                     3 open and listed below
   ================  ==================================================================================

The top-level testbench surrounds the block with 32 behavioural L2 agents, a
network model that delays and reorders every message, including FwdData, and
an AXI memory model of 50-cycle latency with reordering and error injection.
The C reference model is written from the specification as guarded rules over
the home, the agents and a message multiset. Each cycle it selects the rules
that explain the traffic seen at the ports, several per cycle, and a monitor
bound to the directory pipeline gives it every commit, which must equal the
model's entry. It checks exclusive ownership, filter coverage, every data value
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
   2    Overload past 56 outstanding misses reaches 49% (``top/stream``). Each retried
        request costs a Retry and a CreditGrant on the outbound link.
   3    The LP64 variant is built and passes ``make lint``, ``make elab`` and ``make synth``,
        but ``make test`` runs no 64-agent top-level test yet. The top-level tests of
        ``dv/tests.list`` but ``top/stray_live`` were built with ``HK_LP64`` and run by hand
        under Verilator, with the reference model in its 64-agent mode, which compares
        sharers as agent sets and not the field's encoding. All passed but
        ``top/mem_errors`` seed 1, which ends with the message of issue 9 and was not
        analysed further. ``top/fairness`` printed 62 against the required 32:
        with 64 agents the bound is 63, so LP64 misses that target.
   4    The I/O-coherent AXI4 slave is not built. Its ports are present and every ready
        output is low.
   5    The maintenance unit is not built: no APB registers, error log, interrupt, range
        clean-and-invalidate, sweep or scrub. A double-bit filter error gives the poisoned
        response that the requirements ask for, but no log entry.
   6    The sender checks on responses and data keep the target groups of an invalidation
        of several sharers, not each agent. A stray answer from an agent in a snooped group,
        or a second answer from a snooped agent, is taken and can end the wait early. Only an
        agent that breaks the protocol sends one.
   7    The formal proofs, the coverage measurement and the layout (``make pnr``) are not
        done in this release.
   8    With the I/O and maintenance units built, ``make synth`` misses the clock at the
        layout estimate, by 127 ps in FM32 and 93 ps in LP64, on the maintenance walk's path
        from its range bounds to its line-mode register. Before repair the worst endpoints
        are at -617 ps in FM32 and -752 ps in LP64 (section 2).
   9    The reference model matches a memory write with the oldest queued poisoned write of its
        line. When the write buffer merges two poisoned writes, it can report a write that
        never reached memory. ``top/mem_errors`` passes on its listed seeds, but other seeds
        can fail this way.
   10   Three mutants survive and are open (rows 22, 28 and 31 of ``dv/mutants/mutants.tsv``).
        Each is equivalent at the block's ports by reasoning, as its row says, but no
        equivalence check has proved it and no test sees it. Two more are waived.
   ===  ====================================================================================
