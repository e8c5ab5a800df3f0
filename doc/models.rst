.. ============================================================================
.. models.rst  Murphi models of the protocol and the pipeline
.. ============================================================================

===============================
Hokitika-HN Protocol Models
===============================

1 Design
========

Two Murphi models were written to check the protocol before its RTL. They are
checked with rumur. ``model/hk_protocol.m`` models the protocol at message
level, with the home, the agents and the network. ``model/hk_pipe.m`` models the
directory pipeline cycle by cycle, with the filter row, the trackers and their
wait lists. Both models carry the stashing I/O write, whose declined stash
writes its entry a second time, and the protocol model carries the QoS
classes and the partition of the general trackers. Both check ownership,
data, order and deadlock at the smallest sizes at which requests collide.
Their method follows the Murphi assignment *Homework 1: Design a cache
coherence protocol*, sections
"Specification" and "The assignment". Invariants are checked in every reachable
state, with messages still in flight, and not only when the network is empty.

A message that a state does not expect stops the check with an error, and so
does a read of a field that the model has left undefined. Idle fields are
undefined so that states differing only in stale values are merged.

2 Protocol model
================

2.1 Contents
------------

The model holds the home, every agent and the network. Each element is listed
in the table below.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Element
     - Contents
   * - Filter
     - One way for two lines, so a miss recalls a victim or claims a busy way.
       The entry holds the state (I, S or E), the sharer field, the owner and
       the claim by a waiting miss
   * - Trackers
     - Two general trackers and one recall tracker. Per line, a FIFO wait list
       whose head is the active transaction, with its ack counter and flags
       for CompAck, FwdAck and WriteData still due and for a response held
       until the acks are in
   * - Retry and grants
     - One FIFO entry per Retry with its agent and class, the unspent grants
       per agent and class, the promised and held trackers per class, a
       reserve and a limit per class, and CreditGrant in flight as a count
       per agent and class
   * - Agents
     - Per line the state (I, S, E or M), the data value and the outstanding
       request with its class. With WriteBack or Evict outstanding the state is
       the copy kept only to answer snoops. Per agent the unspent grants of
       each class and the retried requests in the order their Retry arrived
   * - Memory
     - One value per line, undefined while a dirty copy is newer
   * - I/O writer
     - One AXI ID issuing full-line writes, stashing or ordinary, to any line,
       a stash naming any agent. The next write starts once the previous one
       has released its line. Each write carries the value that differs from
       the line's last one, so a stale read cannot go unseen
   * - Ghost
     - The last value written per line, in the order the model applies writes
       (core stores, atomics and I/O writes)
   * - Network
     - One slot per message class and agent-line pair (request, snoop, snoop
       answer, CompAck, WriteData, home response, FwdData, StashData,
       StashAck). Any full slot can
       be delivered next, so delivery is unordered even between one sender and
       one receiver

rumur has no multiset type. The protocol never has two messages of one class
in flight for one agent and line, and every send asserts this, so the slots
hold exactly the messages of a multiset network.

Agents issue ReadShared, ReadUnique and Atomic from I, CleanUnique, Evict and
Atomic from S, Evict, WriteBack and Atomic from E, and WriteBack and Atomic from
M. A core store is allowed in E or M with no drop outstanding. The atomic
operation replaces the value by the other of the two values and returns the
old one, which is increment modulo two. A request is looked up
as soon as it reaches the head of its line, and its lookup writes the committed
entry in the same step. Every home action, the three-hop forwards, the
invalidation fan-out with ack counting, stale Evict and WriteBack, victim
recall and the claim of a busy way follow the specification.

2.2 Stashing writes
-------------------

An I/O write takes a general tracker that no grant has reserved and joins its
line's wait list like a request. Its lookup sends SnpInv to every holder, the
target of a stash included. An ordinary write commits I. A stash commits E
with its target as owner, keeping the way on a hit. On a miss it takes the
empty way, or the way of a victim whose line is idle while the recall tracker
is free, and otherwise it is dropped and commits as an ordinary write. Once
every ack is in, the write is visible: memory and the ghost take its value,
and a stash sends StashData with that value. The target accepts only with the
line in I and no request outstanding, which includes a pending Evict or
WriteBack, and it may decline in any state. An accepted stash releases the
line. A declined one sets a release pass, a home rule of its own that writes
the way as I and then releases the line, so the line is busy from the lookup
to the release.

The specification lets the home also drop a stash on a miss for reasons the
protocol cannot see (tickets waiting, a CAM hit on the victim, a refused
allocation). A dropped stash then behaves exactly as an ordinary write issued
to the same line, so the writer's free choice of an ordinary write stands for
that drop, and the model does not carry a separate flag.

2.3 Sharer encodings
--------------------

The constant ``NumPointers`` selects the encoding. At 3 it is the full map. At
1 it is the pointer and coarse encoding scaled down from LP64: one pointer,
overflowing to coarse mode at the second sharer. Groups of two agents over three
agents are not symmetric, so the coarse vector is one group that covers every
agent. Symmetry reduction stays sound, and every coarse behaviour remains:
Evict and WriteBack cannot clear the entry, invalidations go to every agent
including those without a copy, an ack is counted for each agent snooped, and a
CleanUnique can meet an entry that records its requester only as a possible
sharer.

2.4 QoS classes and the partition
---------------------------------

The constant ``NumClasses`` sets the number of classes. The earlier runs have
one class with reserve 0 and limit 2, which is the flow control after reset,
and the class runs have two. The model has no QoS values and no map register.
An uncredited request takes either class when it is issued, which stands for
the map entry of its QoS value under any map that software writes. Retry
carries the request's class, CreditGrant is in flight as a count per agent
and class, and a credited request carries the class of the grant it spends.
The classes are a scalarset, because the partition is symmetric in them.

The home keeps the counts of the specification as state, each changed in the
step that changes what it counts. They are the general trackers in use, the
trackers promised to each class (P), the unspent grants of each agent and
class (U), and the general trackers held by each class's agent requests,
promised ones included, and by its I/O writes. The grant queues are one FIFO
of agent and class pairs in the order of their Retries. The head of class c
is the oldest entry of class c, so the heads are ordered by age across
classes. The reserve and limit of each class are state too, and kept,
shared, kept_ok, shared_ok and eligible are computed from them and the counts
as the specification defines them.

An uncredited request of class c is allocated when queue c is empty, kept_ok
or shared_ok holds for c and no class is eligible. Otherwise it is retried
and joins the tail of the FIFO. A credited request takes its promised tracker
(U and P less one, held unchanged). Every step that can make a head eligible
(a release, a partition write, a promise freed by a wrong-class request)
sends the grants it makes due in the same step, one at a time, each to the
oldest head among the eligible classes, which is promised a tracker and
removed, until no class is eligible. Agents count their unspent grants per
class and spend each on their oldest retried request of that class, which is
resent with credit and that class. A CreditGrant can still overtake its
Retry.

The I/O writer picks a class and takes a general tracker only while
shared_ok holds for that class and no class is eligible. With
``PartWrites`` at 1, software can rewrite the reserve and limit of either
class at any step, to any pair that the register checks accept at this size.
That is a limit of 1 or 2, a reserve no larger than the limit, and reserves
that sum to at most 1, which is the sum limit of the reduced build (the
general trackers less one). A refused write changes nothing and is not
modelled.

Three points of timing are not in the model. A grant is sent in the step that
makes it due, so the Retry and CreditGrant queue never holds a grant back,
and a request never meets a class that is owed a grant. The terms "queue c is
empty" and "no class is eligible" of the allocation rule, and the I/O write's
wait for an eligible class, therefore never decide anything in the model, and
the invariant that no class is ever eligible between two steps checks the
grants instead. The I/O unit's turn against the grant queues and its limit
of 16 trackers are left out, because the writer issues one write. A partition
write takes effect at once, so the cycle in which either value may be used is
left to simulation.

A credited request of a class in which its agent has no unspent grant is
written in the model, behind the constant ``WrongClass``. The home answers it
with an error Comp and spends the agent's unspent grant of the other class,
whose tracker is free again. A faulty agent makes the request by spending a
grant on a retried read of the other class. An agent with one request
outstanding cannot hold a grant of one class and a retried request of
another, so the fault needs two lines per agent, and no run of ``make
model`` contains it (section 2.6).

2.5 Properties
--------------

The table below lists the properties that every run checks.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - Exclusive ownership
     - At most one usable E or M copy per line, and never alongside a usable
       S copy. A copy with an Evict or WriteBack outstanding is not usable
   * - Coverage
     - Every usable copy, stashed copies included, and every dirty copy kept
       for a drop, is recorded in the filter, has a snoop in flight to it, or
       is awaited by the WriteBack that holds its line
   * - Data
     - Every usable copy holds the ghost value. CompData and FwdData carry it
       when received, an atomic reads it, and dirty data written to memory
       equals it. StashData in flight carries it, and an accepted stash
       holds it. Memory, where defined, equals it
   * - Trackers
     - General trackers in use plus promised ones never exceed the number
       built, and a credited request from a correct agent always finds an
       unspent grant of its class
   * - Held counts
     - The trackers held by each class's agent requests equal its promised
       trackers plus its requests in the wait lists, and those held by its
       I/O writes equal its writes in the wait lists
   * - Held plus kept
     - No allocation or grant raises held(c) + kept(c) past L(c), checked in
       the step that takes the tracker. A partition write is not held to the
       rule (row 18 of section 6). An invariant that held(c) + kept(c) never
       exceeds L(c) applies only without partition writes, so it is checked
       only in the runs with one class
   * - Promised and unspent
     - P(c) equals the sum over agents of U(a,c), and each U(a,c) equals the
       grants of class c in flight to agent a, plus those it holds unspent,
       plus its credited requests of class c in flight
   * - Retried requests
     - For each agent and class, the queue entries, plus the grants in
       flight, plus the grants held unspent, equal the retried requests not
       yet resent (a Retry in flight included), so no retried request is
       forgotten or granted twice
   * - No stuck head
     - In no state is a class eligible. No request waits in a grant queue
       while a free, unpromised tracker that its class may take stands
       without a grant sent for it
   * - Deadlock
     - rumur's deadlock check (a state whose every rule leaves it unchanged).
       A quiescent state is not a deadlock because agents can always issue
   * - Completion
     - From every state, a state with no request outstanding and no
       transaction in progress can be reached (a rumur ``liveness``
       property), so no request is stuck. A second ``liveness`` property asks
       that a state with no tracker promised can be reached
   * - Reachability
     - Twenty-two ``cover`` properties and four inline covers name the races
       a run must reach, among them a stash accepted, a stash reaching a
       target with a request outstanding and one with a drop pending, a
       release pass, a request waiting behind a stash, a claim on a stash's
       way, a stash taking a victim way and one dropped for want of a way,
       and, among the older ones
       them a forward to an owner with a WriteBack outstanding, FwdAck ahead
       of FwdData, CreditGrant ahead of its Retry, CleanUnique from an agent
       that lost its copy, a dirty victim, a victim recall with a request
       waiting behind it, a claimed way and coarse invalidation of an agent
       without a copy. The class runs add four ``cover`` properties and four
       inline covers: Retries of both classes waiting, a class waiting at its
       limit while a tracker is free, held plus kept above a lowered limit,
       the I/O write held back by its class alone, a grant through a kept
       tracker, a grant that passes over an older head of the other class, an
       allocation while the other class waits, and grants restarted by a
       partition write

2.6 Sizes and what is left out
------------------------------

Three agents, two values and symmetry reduction over agents, lines and values
are used throughout. A single line with no request bound already has about
half a million states. Two lines multiply the per-line states, and two lines
with two requests outstanding, even without Atomic and CleanUnique, had passed
5.7 million states after 13 minutes. The model is therefore checked in two
cuts. The one-line runs contain every request type and every collision of three
agents on a line, with Retry. The two-line runs contain every request type with
one request outstanding at the agents in total. Transactions at the home still
overlap there, since a transaction waits for CompAck, FwdAck or WriteData after
its agent has finished, and victim recall, claims, installs and Retry across
lines are reached. These four runs have no I/O writer.

The stash runs add the writer to the two-line runs and had to be cut further.
With unbounded writes, ordinary writes and every request type, the full-map
run had passed 1.8 million states after 270 s with its queue still growing.
Limiting agents to ReadShared, Evict and WriteBack, and then the writer to
stashes on one line, each left a run that still grew past 1.3 million states
within 180 s. The stash runs therefore contain one I/O write, stashing or
ordinary, to any line and target, at any point of the agents' traffic. Agents
issue only ReadShared, Evict and WriteBack, still one at a time, and store in
E or M. One write with one request outstanding is the smallest case in which
the target's own request, its drop, a claim or a victim recall can cross the
stash. Retry cannot occur, because the write and one request fit the two
general trackers.

The class runs add two classes and partition writes at any step, and were cut
the furthest. Every run named here was made on one core while other jobs loaded
the machine far beyond its eight processors, so the processor time is given
beside the elapsed time where it was measured. With one line, three requests
outstanding, agents issuing ReadShared, Evict and WriteBack and one I/O write,
the full-map run had passed 900,000 states after 248 s with 254,000 states
still queued, and it did not finish within 900 s. Dropping WriteBack, or
keeping it and allowing two requests outstanding, left runs that did not finish
within 900 s either. Three requests without WriteBack and without the writer
finished with 338,623 states in 430 s (179 s of processor time), past the
limit. The class runs therefore have one line, two requests outstanding at the
agents in total, agents that issue only ReadShared and Evict and never store,
and one ordinary I/O write of either class. Two requests and the write fill the
two general trackers, and a transaction holds its tracker until CompAck after
its agent has finished, so Retry in both classes, grants through kept and
shared trackers, a class waiting at its limit and the writer held back by its
class are all reached, as the covers show.

The model leaves out the following:

- Collisions of requests from different agents on two lines at once, and a
  victim line whose active transaction has a second request waiting behind it
  when the claim is made.
- Filter errors and poison, fenced ways and parked misses, I/O reads,
  partial writes and maintenance operations.
- In the stash runs, ReadUnique, CleanUnique and Atomic, a second I/O write,
  and so a stash that meets a copy made by an earlier stash, and a write
  that starts while the previous write of its ID waits for StashAck. The
  constants ``AllOps``, ``MaxWrites`` and ``SameIdOverlap`` restore them for
  runs by hand, which exceed the time limit.
- Transaction identifiers, tracker indices, beats and credits on the link.
- Atomic operations other than one read-modify-write.
- Group expansion of a partial coarse vector (agents outside every set group),
  because the single group covers every agent.
- In the class runs, three requests at once, WriteBack, ReadUnique,
  CleanUnique, Atomic, core stores, stashing writes and a second line, and so
  requests of one agent in both classes at once, and a second I/O write.
- QoS values, the map register and the cycle in which a map write may or may
  not apply, the Retry counts and QOS_HELD, the memory port's QoS, recalls on
  general trackers (the model's recall tracker is reserved), classes 2 and 3
  and the reserves of a class the model cannot size (at two general trackers
  only one class can have a reserve at a time).
- A credited request of the wrong class, which only a faulty agent sends. It
  is written in the model (constant ``WrongClass``) but needs two lines and
  two requests outstanding at one agent, past the time limit, so it is left to
  simulation. A run with two lines, two requests outstanding and the fault was
  started and stopped during translation for want of time, so there is no
  result for it.

3 Pipeline model
================

3.1 Contents
------------

The model steps the pipeline one cycle per ``clock`` rule, with stages P1 to
P6 as the RTL places them. Its tables and inputs are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Element
     - Contents
   * - Filter row
     - One set of two ways for four lines (one way for three lines in
       pipe_park), each way valid with its tag
   * - Trackers
     - Three general trackers and one reserved recall tracker, each with its
       line, request kind, recorded way, and for a claim recall the claimed
       way and the waiting request
   * - Wait lists
     - Per line, in FIFO order, with the head as the active transaction
   * - Stage registers
     - P2 to P6, each with the operation, its tracker and line, the row read
       in P1, the busy and claimed masks of the P2 query, the P4 decision and
       the registered victim search
   * - Inputs
     - In every cycle a request header (read, which needs a way on a miss,
       drop, which empties its way on a hit, or stash, which keeps its way on
       a hit and takes one on a miss only at once), the release of up to two
       active transactions, the decline of an active stash that holds a way,
       and a refusal of P5 for a busy snoop unit or allocation port

A cycle acts as follows. P1 allocates the header of the cycle on the trackers
that were free at its start. Its CAM search does not see trackers released in
that cycle, and the request joins the wait list of its line, where it waits
if the line is held. P1 then takes at most one operation, either a ready
tracker or the new request, and reads its row. It takes one only while no
operation is in P2 to P6, which is the same-set interlock. The model may also
take nothing, which stands for an operation of another set and for the P6
write of another set of the bank, and ready trackers are taken in any order,
which covers the age order of the issue queue. P2 queries the busy-way mask
from the trackers' recorded ways and the claimed mask from the claim recalls,
counting trackers released in that cycle.

P4 decides hit or miss and, for a read miss, picks an empty unclaimed way, else
an idle unclaimed held way as victim, else claims an unclaimed held way. A
miss that finds every way claimed parks. The pick among allowed ways is free,
which covers the S over E preference and the pseudo-random choice. P4 then
searches the trackers for the victim or claimed line, including the request
that P1 allocates in the same cycle, and registers the result.

P5 decides from the registered search. A victim replays if any tracker holds
its line, one released in that cycle included, and also if P1 allocates a
request for that line in the same cycle. A claim replays unless its line has
a head (a tracker that is not waiting) that stays beyond the cycle. Either
replays when no recall tracker is free, and a pass that needs a snoop job or a
recall tracker can also be refused. Otherwise P5 allocates the recall tracker,
active at once for a victim and directly behind the head for a claim, and
the claiming miss waits. P6 writes the row and records the way that the
tracker holds, and a replayed or parked operation returns its tracker to the
ready or parked state there. An install pass moves the victim into its recall
tracker if the way still holds it, and writes the waiting request's line into
the way. A parked miss becomes ready in the cycle after an install in its set.

A stash miss picks an empty unclaimed way, else an idle unclaimed way as
victim, and never claims. With neither it is dropped in P4 and completes
without a way. A stash victim is dropped in P5, instead of replaying, when the
registered search finds a tracker on the victim's line, when no recall tracker
is free, or when P5 is refused. A stash that holds a way and is declined
becomes ready for a release pass, which P1 takes like any ready tracker and
under the same interlock. The pass reads the row, and its P6 writes back that
row with only the recorded way emptied, after which the tracker ends as
usual.

3.2 Properties
--------------

The table below lists the properties of the pipeline model.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Property
     - Statement
   * - Line in two ways
     - No two valid ways hold the same tag
   * - Way holding two lines
     - A tracker that recorded a way finds its own line in it
   * - Victim safety
     - At the P6 write of a victim, the way holds the victim line and no
       tracker has recorded it
   * - Claim safety
     - A claimed way is never filled by another miss, and one claim is
       pending per way at most
   * - Registered search
     - At P5 the search registered in P4 gives the same answer as a search of
       the trackers of that cycle, for victims and for claims
   * - Release pass
     - At its P6 the row equals the row read in P1, the way is the one its
       tracker recorded, and the way still holds the tracker's line
   * - Wait list order
     - Only the head of a line is in flight, every other entry waits, every
       busy tracker is queued on its own line, and a new request waits
       exactly when its wait list already has an entry
   * - Deadlock and completion
     - rumur's deadlock check, and a ``liveness`` property that the pipeline
       can always drain
   * - Reachability
     - ``cover`` properties for a victim replay on a held line and on a
       request allocated in its P5 cycle, a search that sees a request
       allocated in its P4 cycle, claim replays on an idle line, on a
       released head and on a request allocated in the cycle, replays for
       want of a recall tracker, a P5 refusal, a recall on a general tracker,
       a claim placed beside a new request, an install that finds the victim
       and one that finds the way empty, a miss passing over an empty claimed
       way, a parked miss woken, P1 waiting on the interlock, a stash taking
       a victim way, a stash dropped for a busy victim line, for want of a
       recall tracker and with every way busy or claimed, and a release pass
       on a claimed way. The two-way
       run drops the parking covers and the one-way run the cover of a
       claimed way passed over, because neither can reach them

3.3 What is left out
--------------------

The model leaves out the directory state and sharers, which the protocol model
covers, SECDED and fenced ways, I/O reads, maintenance and scrub sources, the
recall queue and its tickets (a stash drops whenever P5 is refused, which
stands for tickets waiting), and the
Retry and grant queue (a header finding no general tracker is dropped). Other
sets of the bank appear only as cycles in which P1 takes nothing, which also
stands for the cycle a new request that hit the CAM spends in P2 before it is
dropped. The refusal in P5 is free, so the delay of an allocation pulse and a
busy snoop unit are covered but not their timing. Two pending claims in two
ways need four general and two recall trackers, and a miss that finds both ways
claimed needs a fifth line and a fifth general tracker. The two-way model with
four general and two recall trackers, run by hand outside ``make model``, had
303,008 states and took 350 s, past the time limit. The limit of one claim per
way is therefore checked only as an invariant, and parking is checked with one
way and three lines, where a miss cannot pass over an empty claimed way. The
``liveness`` property asks only that the pipeline can drain. A run without the
busy-way mask passes it and only loses the claim covers, so the model does not
show that a miss in a full set stops replaying.

4 Running
=========

``make model`` builds and runs every variant below and fails if any check,
cover or time limit fails. It generates each variant from the model source by
changing constants, translates it with rumur (``--threads 1``), and compiles the
C with ``cc -O2 -mcx16``. Build products go to ``$(MODEL_BUILD)``, which is
``build/model`` by default. Each run is limited to ``MODEL_TIMEOUT`` seconds
(300). ``make model-full`` runs every variant without symmetry reduction for
the state counts of section 5. It takes longer than the check budget and is
limited by ``MODEL_FULL_TIMEOUT`` (3600 seconds per run).

The variants are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 22 14 16 48

   * - Variant
     - Encoding
     - Lines
     - Request bound
   * - protocol_fm_one
     - Full map
     - 1
     - None (three agents)
   * - protocol_lp_one
     - Coarse
     - 1
     - None (three agents)
   * - protocol_fm_two
     - Full map
     - 2
     - One outstanding in total
   * - protocol_lp_two
     - Coarse
     - 2
     - One outstanding in total
   * - protocol_fm_stash
     - Full map
     - 2
     - One outstanding in total, one I/O write
   * - protocol_lp_stash
     - Coarse
     - 2
     - One outstanding in total, one I/O write
   * - protocol_fm_qos
     - Full map
     - 1
     - Two outstanding in total, one I/O write, two classes
   * - protocol_lp_qos
     - Coarse
     - 1
     - Two outstanding in total, one I/O write, two classes
   * - pipe
     - None
     - 4 in one set of 2 ways
     - Three general trackers
   * - pipe_park
     - None
     - 3 in one set of 1 way
     - Three general trackers

5 Results
=========

Every check of ``make model`` passed in its last complete run, which was made
before the classes were added. The reduced figures of the earlier variants come
from one complete ``make model`` run, made with rumur v2025.02.02 on one core
per run, with symmetry reduction over agents, lines and values (ways, lines and
trackers for the pipeline). The times include the liveness check. Other jobs
shared the processors during the run, so the times are longer than on an idle
machine and vary between runs. An earlier run under heavier load found no error
but exceeded the 300 s limit on protocol_fm_two and protocol_lp_two, which then
passed with ``MODEL_TIMEOUT=1500`` in 270 s and 426 s.

After the stash was added, ``make model`` was run once more in full, with two
runs at a time beside other jobs, and every variant passed within the 300 s
limit with every cover hit. The whole target took 27 minutes. The reduced
figures below come from that run.

The classes changed the model source of every protocol variant. At one class
the partition reduces to the flow control of the earlier model, and the new
fields are constant or idle. Two earlier variants were run again with the
class source, built by ``make`` and run beside other jobs. protocol_fm_stash
found no error and counted 258,480 states, 74 fewer than the figure below, in
537 s elapsed and 110 s of processor time. protocol_fm_one found no error and
counted 542,256 states, 177 more than the figure below, in 325 s elapsed and
136 s of processor time, so it too ran past the 300 s limit in elapsed time.
rumur reduces symmetry heuristically by default, and its counts can then
depend on the layout of the state, which is the likely cause of the
differences, but they were not traced. The other four earlier protocol
variants were not run again, so their figures below are those of the earlier
source. The pipeline model did not change. The whole ``make model`` target was
not timed with the classes.

The two class runs were built by ``make`` with the flags of section 4 and run
side by side, one core each, with a limit of 900 s instead of 300 s, while
other jobs kept the machine's load average near 100 on its eight processors.
Each run got between a quarter and a third of a processor, so its elapsed
time is given with its processor time. Both passed, and both ran past the
300 s limit in elapsed time, so ``make model`` would fail them on the limit
under that load. Their processor times are within 300 s, but no run on an
idle machine was made to show the elapsed time there. protocol_lp_qos ended
less than a second inside its 900 s limit. ``make model-full`` was not run for
the class variants. The table below gives the figures.

.. list-table::
   :header-rows: 1
   :widths: 22 18 16 16 28

   * - Variant
     - States, reduced
     - Elapsed
     - Processor
     - Result
   * - protocol_fm_qos
     - 271,386
     - 548 s
     - 156 s
     - No error, every cover hit
   * - protocol_lp_qos
     - 391,084
     - 900 s
     - 221 s
     - No error, every cover hit

The unreduced figures come from ``make model-full``, which exceeds the
five-minute budget. protocol_lp_two without reduction takes about fifty
minutes and was not rerun for this release. The unreduced figures were
counted before the stash was added and were not counted again. The runs
without the writer gained only idle fields, but pipe_park now carries the
stash (its reduced count grew from 9,403 to 34,071 states), so its unreduced
figure is out of date. The unreduced two-way pipeline was stopped after 38
minutes without a result.

The table below gives the figures of both targets for each variant.

.. list-table::
   :header-rows: 1
   :widths: 22 20 14 20 14

   * - Variant
     - States, reduced
     - Time
     - States, unreduced
     - Time
   * - protocol_fm_one
     - 542,079
     - 183 s
     - 6,479,446
     - 2,420 s
   * - protocol_lp_one
     - 559,989
     - 171 s
     - 6,694,494
     - 1,146 s
   * - protocol_fm_two
     - 276,037
     - 165 s
     - 4,624,456
     - 3,145 s
   * - protocol_lp_two
     - 471,319
     - 146 s
     - Not rerun
     -
   * - protocol_fm_stash
     - 258,554
     - 65 s
     - Not run
     -
   * - protocol_lp_stash
     - 812,479
     - 218 s
     - Not run
     -
   * - pipe
     - 136,150
     - 256 s
     - Not run
     -
   * - pipe_park
     - 34,071
     - 28 s
     - 278,977
     - 268 s

6 Findings and decisions
========================

The protocol as decided passes both models. Each mechanism was then removed in
turn, and every removal gave a counterexample. The table below gives each trace
in short, the rule it confirms and the directed test that covers it. Every
rule is part of the protocol. Rows 1 to 9 and 11 to 13 have a directed test in
the top-level testbench, and row 10 has one only in the unit testbench of
hk_dir_pipe. The tests of rows 1, 7 and 11 check the rule but do not make the
whole trace, as the table says. The cycle of row 13 is not seen at the ports,
so its test sweeps the release of the head and the new request over a grid of
cycles around the claim, and a cover point counts the rounds that meet it. The
pipeline rows 8 to 13 were produced again with the model as it stands now,
each by removing its rule from a copy of the model.

.. list-table::
   :header-rows: 1
   :widths: 5 40 30 25

   * - No.
     - Counterexample without the rule
     - Rule
     - Directed test
   * - 1
     - Coarse encoding. A1 and A0 share the line in coarse mode and both send
       CleanUnique. A1's invalidates A0 and A1 becomes owner, then A2's
       ReadShared makes the entry coarse again. A0's CleanUnique finds its
       group bit set and gets Comp with no copy to upgrade
     - A requester is recorded exactly only by a full-map bit or a pointer.
       CleanUnique on a coarse entry is served as ReadUnique with data
     - ``top64/coarse_modes``, a CleanUnique on a coarse entry from a sharer
       that still holds its copy. No directed test makes a CleanUnique from
       an agent whose copy was invalidated while its group bit stays set
   * - 2
     - Coarse encoding. A0's ReadUnique invalidates A1 and A2 on a coarse
       entry but expects one ack for the group, so CompData E is sent after
       A1's ack while A2 still uses its S copy
     - An ack is counted for every agent snooped, including agents with no
       copy, which answer SnpResp I
     - ``top64/coarse_all_acks``, ``top64/coarse_acks_early``
   * - 3
     - Coarse encoding. An Evict clears a coarse entry while another sharer
       still holds the line, so that copy is no longer covered
     - Evict and WriteBack leave a coarse entry unchanged. The entry returns
       to pointer mode only when it becomes E or I
     - ``top64/coarse_modes`` (Evict), ``top64/wb_coarse_cross``
       (WriteBack)
   * - 4
     - A CreditGrant overtakes its Retry and is dropped. The reserved tracker
       is never used and the retried request waits forever (deadlock)
     - Agents count unspent grants and spend each on their oldest retried
       request
     - ``top/grant_before_retry``, ``top64/grant_before_retry``
   * - 5
     - A copy with an Evict outstanding is still used after the home commits
       the Evict, and a later ReadUnique does not snoop it
     - A copy with Evict or WriteBack outstanding only answers snoops
     - ``top/evict_comp``
   * - 6
     - A WriteBack from the owner releases its line at lookup. The dirty
       copy is then covered by nothing until WriteData arrives, and the next
       read takes stale memory
     - The line stays busy until WriteData arrives and, for M, is written
     - ``top/wb_owner``, ``top64/wb_owner``
   * - 7
     - The home does not wait for CompAck. The next transaction forwards to
       the new owner before its CompData arrives, and the owner cannot serve
       SnpFwdShared
     - A read or CleanUnique holds its line until CompAck, and a forward
       until FwdAck as well
     - ``top/hard_cases``, ``top64/hard_cases``, whose rounds with two
       CleanUniques and a ReadUnique sent at once forward each later request
       to the owner that the one before made, with SnpFwdUnique rather than
       SnpFwdShared
   * - 8
     - Without the victim search, a request for Y that P1 allocates while the
       miss is in P4 or P5 has no recorded way, and a miss in the set picks
       Y's way as victim. The recall joins Y's list beside that request, so
       two transactions run on Y
     - A victim whose line has any tracker replays
     - ``top/victim_unlooked``, ``top64/victim_unlooked``, unit
       ``dir_pipe/victim``
   * - 9
     - The search is made in P4 and registered. If it misses a request for Y
       allocated in the P4 cycle, the recall is queued behind that request as
       a second active transaction. If P5 misses a request for Y allocated in
       its own cycle, the request and the recall both become heads of Y
     - The P4 search compares the request allocated in its cycle, and P5
       refuses a victim named by a request allocated in the P5 cycle
     - ``top/victim_window``
   * - 10
     - Without the set interlock, two misses read the same empty row in
       consecutive cycles and both fill the same way
     - P1 holds an operation while its set is in P2 to P6
     - Unit ``dir_pipe/interlock`` only
   * - 11
     - When claimed ways may be chosen, a drop empties the claimed way and a
       miss on another line fills it before the install
     - A claimed way is excluded from every other miss, even when empty
     - ``top/claim_two``, a second miss in the set while a way is claimed.
       No directed test empties the claimed way before the install
   * - 12
     - The victim line's transaction ends between the miss's P2 query and
       P5, so the claim recall would be queued on an idle line with no
       transaction to wait behind
     - A claim whose line has no head at P5 replays, and the next pass finds
       the way idle
     - ``top/claim_release``, ``top64/claim_release``
   * - 13
     - The head of the claimed line Y is released in the claim's P5 cycle,
       and P1 allocates a request for Y in the same cycle. That request's CAM
       search sees neither the released head nor the new recall, so it
       becomes a head of Y beside the recall
     - A claim also replays when the head of its line is released in the P5
       cycle
     - ``top/claim_release``, ``top64/claim_release``

The stash was checked the same way. Each row below removes one of its rules
from a copy of the protocol model (full map, stash configuration), and the
trace given is the one rumur reported, each within 5 s. A copy of the pipeline model without the interlock for the release
pass was built but did not translate into a valid check, so that rule is
covered by the release-pass invariant only.

.. list-table::
   :header-rows: 1
   :widths: 5 40 30 25

   * - No.
     - Counterexample without the rule
     - Rule
     - Directed test
   * - 14
     - A1 sends ReadShared for X, which is in I everywhere. A stashing write
       to X naming A1 looks up first and commits E, A1. StashData reaches
       A1, which accepts although its ReadShared is outstanding. The
       ReadShared then looks up and finds A1 recorded as owner, a protocol
       error, and A1 holds E with a read still pending
     - The target accepts only with the line in I and no request
       outstanding
     - ``stash_decline_request``: A1's ReadShared delivered to the home
       after the stash's lookup and before its StashAck. Expected: decline,
       release pass writes I, the ReadShared then misses and gets CompData E
   * - 15
     - The same order, with A1 declining. The home releases the line
       without the release pass, so the entry stays E, A1 with no copy, and
       A1's ReadShared is taken as a read from the owner
     - A declined stash makes a release pass that writes its way as I
       before the line is released
     - ``stash_decline_request`` and ``stash_decline_random``, checking the
       second commit (entry I) before the next lookup on the line
   * - 16
     - A1 reads X and holds it in E. A stashing write to X naming A1
       invalidates the other holders but not A1, becomes visible, and A1
       still uses its old value of X
     - The stash's target is snooped like every other holder
     - ``stash_owner_target``: A1 holds X in E (and in M), stashing write
       to X naming A1. Expected: SnpInv to A1 before StashData, a dirty copy
       discarded, StashData carries the written line
   * - 17
     - A1 holds X in E and sends Evict. A recall of X invalidates A1, and the
       Evict arrives stale. A stashing write to X naming A1 commits E, A1,
       and A1 accepts with its Evict pending. The Evict's Comp then discards
       the stashed copy, the entry still records A1 as owner, and A1's next
       ReadShared is taken as a read from the owner
     - The target declines while an Evict or WriteBack is pending
     - ``stash_decline_drop``: A1's Evict (and WriteBack) of X outstanding
       when StashData arrives. Expected: decline, release pass writes I,
       the drop completes as stale, A1's next ReadShared misses

The models also settled the following points. An install can find the
claimed way empty, because the claim can be queued behind a head that has not
looked up yet and whose pass empties the way. The install then writes the
waiting request's entry and releases the recall tracker without a snoop. A
coarse S entry can remain with no holder left until it is recalled or meets a
ReadUnique, CleanUnique or Atomic, whose invalidations reach every agent. An
owner with an Evict outstanding serves SnpFwdShared from its kept copy and
keeps an S copy that is never used again, and the home drops the WriteData
state S of a WriteBack in that case. No request from the recorded owner other
than WriteBack, Evict or Atomic arises with agents that keep the rules, so the
error response for it is never exercised by the models.

For the stash the writer decided the following. The write becomes visible
when its acks are in, and memory and the last written value change there, so
a dirty owner's data is taken and then replaced. The home's free drop of a
stash on a miss is represented by an ordinary write to the same line, which
behaves identically from the lookup on. StashData always carries state E
and the target never receives it while another copy is usable, because the
line stays busy from the lookup to the release.

The partition was checked with the class runs as written, with no rule
removed. An early run, with three requests outstanding, also held partition
writes to the rule that held plus kept never grows past the limit (now the
constant ``WriteCharge`` at 1) and failed after 157 states with the trace of
row 18. protocol_fm_qos with ``WriteCharge`` at 1 fails after 127 states with
the same trace. The rules of the partition as specified allow it,
so it is not a fault of the model. It is put to the specification as an open
decision, and ``make model`` checks the rule for allocations and grants only.
Two rules of the partition were then removed in turn from copies of
protocol_fm_qos, and each removal gave the counterexample of row 19 or 20
within a second. The other rules (age order across classes, the grant
spent in its own class by the agent, the wrong-class error) were not removed,
for want of time. At one line every grant of an agent answers its single
request, so a grant spent in the wrong class cannot arise in these runs.

.. list-table::
   :header-rows: 1
   :widths: 5 40 30 25

   * - No.
     - Counterexample
     - Decision needed
     - Directed test
   * - 18
     - Class 0 has reserve 0 and a limit above 1. A1's ReadShared of class 1
       takes one general tracker and an I/O write of class 0 takes the
       other as a shared tracker, so held(0) is 1. Software then writes
       QOS_PART0 with reserve 1 and limit 1, which the register checks
       accept. kept(0) becomes 1 and held(0) + kept(0) is 2, past the
       limit of 1. When a tracker frees, a class-0 agent request may take
       the kept tracker, and class 0 then holds two trackers against a
       limit of 1
     - Either the rule is stated over allocations and grants, and a raised
       reserve may take a class past its limit while its I/O operations
       hold trackers, as a lowered limit may, or kept(c) is capped at L(c)
       less Hio(c) so that the limit always stands and the reserve yields
       to the I/O operations already admitted. The model checks the first
     - ``top/qos_reserve_raise_io``: class 1 at reserve 0 and limit 8, eight
       I/O reads of class 1 held by a stalled R channel, then QOS_PART1
       written with reserve 4 and limit 8, then class-1 agent requests.
       Checks QOS_HELD1 and the partition assertions against the decision

A weakness of the wrong-class rule was found by reasoning while the faulty
agent was written, and no run shows it. The home can detect a wrong class
only when the agent has no unspent grant of the class it names. Suppose agent
A holds an unspent grant of class 1 that arrived ahead of its Retry, and a
grant of class 0 is still in flight to it for a retried class-0 request. If A
spends the class-1 grant on that class-0 request, the home counts the
class-0 grant as spent and allocates. When the class-0 grant arrives, A holds
it with no class-0 request retried, and the home still counts A's class-1
grant as unspent. A tracker then stays promised to class 1 until A's next
class-0 Retry, whose resend is taken as the wrong-class error and frees it,
and A's retried class-1 request is never granted. The partition stays
consistent, but a tracker is lost to the faulty agent for as long as it
sends no class-0 request that is retried. The directed test
``top/qos_wrong_class_hidden`` should make this order and check the counts, and
the specification should say that the tracker is recovered only then.

The class runs also settled the following points. A class held at its limit
with requests queued blocks no other class, and a younger head of the other
class is granted over it (the inline cover of a grant passing over an older
head). A partition write that raises a limit or lowers a reserve sends the
grants it makes due with no release, as row 29 of the design review (Review
of QoS tracker partitioning) asks.
Held plus kept stays above a lowered limit until the class drains, and no
allocation or grant raises it further. The I/O write of a class at its limit
waits while the other class still allocates.

The table below gives the two removals, in the form of rows 1 to 17.

.. list-table::
   :header-rows: 1
   :widths: 5 40 30 25

   * - No.
     - Counterexample without the rule
     - Rule
     - Directed test
   * - 19
     - A1 and A2 send ReadShared of class 1. A1's is allocated, software
       lowers the limit of class 1 to 1, and A2's is retried although a
       tracker is free. Software raises the limit to 2 again. With grants
       sent only on a release, A2's head waits with a free tracker that its
       class may take and no grant sent, and the invariant that no class is
       eligible fails
     - Every step that makes a head eligible sends its grants, a partition
       write included
     - ``top/qos_limit_raise``, ``top/qos_reserve_lower`` (and their
       ``top64`` versions)
   * - 20
     - Software writes reserve 1 and limit 1 for class 1. An I/O write of
       class 1 then takes the kept tracker, and held(1) + kept(1) grows to
       2, past the limit of 1
     - I/O operations take only shared trackers
     - ``top/qos_io_reserve``, ``top64/qos_io_reserve``
