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

Synthesis
=========

The full FM32 design is synthesized by ``make synth`` for the ASAP7 slow
corner (RVT cells, the fakeram7 macros as black boxes) at 425 MHz (2,353 ps),
with the constraints of ``syn/hk_top.sdc``. The table below gives the figures
of that run.

.. table:: Synthesis, FM32, slow corner

   ==================================================  =====================================
   Figure                                              Value
   ==================================================  =====================================
   Cells                                               223,475
   Registers                                           55,996
   Area                                                126,140 square micrometres, of which
                                                       95,647 are macros
   Macros                                              32 fakeram7_256x256 (filter),
                                                       4 fakeram7_64x256 (data buffer),
                                                       1 fakeram7_64x256 (atomic operands)
   Clock at the layout estimate                        Met, 7 ps to spare after trading
                                                       spare time for area
   Spare time of a build for speed (estimate)          734 ps
   Worst endpoint before repair (ideal clock,          -412 ps
   wires by fan-out)
   ==================================================  =====================================

Synthesis trades any spare time for area, so the slack at the layout estimate
is always near zero when the clock is met. The speed-build figure is the
better measure of margin. Before the timing changes of this release it was
477 ps, and the worst endpoints before repair were at -894 ps.

The worst paths before repair are the table below. None has been through
placement, so the release's layout run (``make pnr``, not run yet) decides
whether they close.

.. table:: Worst paths before repair

   ==============================================================  ==========
   Path                                                            Slack (ps)
   ==============================================================  ==========
   hk_race data send pick, round-robin pointer to itself           -412
   hk_race execute pick, round-robin pointer to itself             -399
   hk_race send set-up to hk_tracker phase registers               -396
   ==============================================================  ==========

At the layout estimate the latest paths run from the memory read queue head
to the write buffer RAM, through the atomic adder, and from the P5 decision
into the tracker's wait-list pointers.

Verification
============

The checks below run in continuous integration through ``.ci/run``. The table
gives what each one covers and its result on this release.

.. table:: Checks

   ================  ==================================================================================
   Target            Content and result
   ================  ==================================================================================
   ``make lint``     Verilator ``-Wall`` with and without the bound checkers, and slang, on the FM32
                     build. No warning; each waiver in the source carries its reason
   ``make elab``     The synthesis tool's lint of the whole design with the chip rules: no latch, loop,
                     undriven or multiply driven net
   ``make test``     The reference model's self-test, the unit testbenches of hk_tracker with hk_retry
                     and of hk_dir_pipe, and the top-level testbench against the C reference model on
                     the FM32 build (``top``) and the LP64 build (``top64``), on fixed seeds under
                     Verilator, with a subset also under the second simulator. Every FM32 test passes,
                     and the LP64 tests fail as listed below
   ``make mutants``  30 one-line deliberate faults applied to copies of the RTL
                     (``dv/mutants/mutants.tsv``): 25 killed, 2 waived as equivalent,
                     3 open and listed below
   ================  ==================================================================================

The top-level testbench surrounds the block with 32 behavioural L2 agents (64
on the LP64 build), a
network model that delays and reorders every message, including FwdData, and
an AXI memory model of 50-cycle latency with reordering and error injection.
The C reference model is written from the specification as guarded rules over
the home, the agents and a message multiset. Each cycle it selects the rules
that explain the traffic seen at the ports, several per cycle, and a monitor
bound to the directory pipeline gives it every commit, which must equal the
model's entry, LP64 pointer slots and coarse group bits included. It checks exclusive ownership, filter coverage, every data value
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
   3    The LP64 variant is not built. The package selects it, but the pointer and coarse
        sharer encoding is not written, so the tests of the LP64 testbench build (``top64``)
        fail. With 64 agents the fairness bound is 63, above the required 32, so LP64 will
        miss that target.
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
   8    The snoop job store (64 jobs, 5,696 bits) is kept in flip-flops outside the RAM
        wrapper, above the 4,096-bit size at which the wrapper uses macros.
   9    Before repair, the worst endpoints of ``make synth`` are at -412 ps: the round-robin
        picks of the hk_race send queues, and the P5 recall CAM into the tracker phase
        registers. The second needs the victim line a stage earlier, an interface change.
   10   Three mutants survive and are open (rows 22, 28 and 31 of ``dv/mutants/mutants.tsv``).
        Each is equivalent at the block's ports by reasoning, as its row says, but no
        equivalence check has proved it and no test sees it. Two more are waived.
   ===  ====================================================================================
