.. ============================================================================
.. interface.rst  Hokitika-HN interface specification
.. ============================================================================

####################################
Hokitika-HN Interface Specification
####################################

.. sectnum::

.. contents::
   :local:
   :depth: 1

Design
======

Hokitika-HN is the home node of one memory slice of a coherent mesh. Memory is
interleaved by line address over 16 slices, and every line homed in this slice
is ordered by this block. The block keeps an inclusive snoop filter of 2,048
sets by 12 ways for the lines of its slice, serializes the requests to each line
in 64 transaction trackers, sends snoops to the caching agents, and reads and
writes memory through a 256-bit AXI4 master. An I/O-coherent AXI4 slave and an
APB maintenance port are part of the interface. The general trackers are
shared by four QoS classes, each with a reserve and a limit that software
sets.

Two variants are built from one RTL. FM32 serves 32 agents with a full-map
sharer vector. LP64 serves 64 agents with four sharer pointers that overflow to
a coarse vector of eight groups of eight agents. The variant is selected by
defining ``HK_LP64`` for the whole build. Agent identifiers are 5 bits in FM32
and 6 bits in LP64, and every field named *agent* below has that width.

The mesh is reliable and unordered. It never loses or duplicates a message, and
it promises no order between any two messages, even between one sender and one
receiver. The protocol is built for that network: a line's requests wait at the
home in a per-line queue, never in the network, and every transaction closes
only when every message it caused has been answered.

Clock and reset
===============

The block has one clock, ``clk``, with a target of 425 MHz, and one reset,
``rst_n``, which is synchronous and active low. The SoC asserts and deasserts
it synchronously. There is no other clock or reset domain.

``rst_n`` is sampled by one register at the block edge, and each unit takes its
reset from registers of its own fed by that one, so the units are reset two
clock edges after the port. Reset timing is counted in rising edges of ``clk``.
Edge 0 of an assertion is the first edge at which ``rst_n`` is sampled low, and
edge 0 of a deassertion is the first edge at which it is sampled high. Cycle
*n* is the clock cycle that follows edge *n*, so cycle -1 ends at edge 0. The
block's registers take their reset values at edge 2 of the assertion and at
every edge up to edge 1 of the deassertion, and they run again from edge 2 of
the deassertion. A single edge at which ``rst_n`` is sampled low is a complete
reset.

Reset clears every control state. From edge 2 of the deassertion the block
writes every row of the filter as empty, eight banks in parallel, which takes
256 cycles. The filter initialization ends in cycle 257, the first cycle in
which the I/O slave and the filter pipeline accept work.

The block-edge register gates every ready and valid output of the link, memory,
I/O and APB ports: ``lnk_in_crd_rtn``, ``lnk_out_valid``, ``mem_awvalid``,
``mem_wvalid``, ``mem_bready``, ``mem_arvalid``, ``mem_rready``,
``io_awready``, ``io_wready``, ``io_bvalid``, ``io_arready``, ``io_rvalid``,
``apb_pready`` and ``apb_pslverr``. These outputs are low from cycle 0 of the
assertion to cycle 0 of the deassertion, both included. ``rst_n`` reaches no
output in the cycle in which it falls, so a transfer whose handshake is in
cycle -1 of the assertion still completes at edge 0. That is the last transfer
to complete at any port before the reset, and it is lost with every other
operation in flight. The units keep running until edge 2 and are then reset,
so neither its effect nor its response survives. An APB write that completes
at edge 0, for example, changes its register only until edge 2.
``io_rlast`` and ``irq`` come from reset registers and are low from cycle 2
of the assertion, ``io_rlast`` until the first R beat is presented.

The table below gives the cycle of the deassertion from which each port works
again.

.. table:: Ports after reset

   ==================  =========================================================
   Port                From the deassertion
   ==================  =========================================================
   Inbound link        No credit is returned before cycle 258. The home returns
                       8 credits on each of REQ, RSP and DAT in cycles 258 to
                       265, so the first flit may arrive in cycle 259
   Outbound link       Every credit return that is sampled at edge 0 or later
                       is counted, so the receiver may return credits from
                       cycle -1 on. Returns sampled earlier are dropped, and the
                       counters start from zero. No flit is sent before the
                       filter initialization ends
   Memory master       BREADY and RREADY may be high from cycle 1. No AR or AW
                       is issued before the filter initialization ends
   I/O slave           AWREADY and ARREADY are first high in cycle 257, so the
                       first AR or AW is accepted at edge 258
   APB                 PREADY and PSLVERR are low in cycle 0. An access whose
                       setup phase is in cycle 0 or later completes normally,
                       during the initialization as well. An access phase that
                       is already under way in cycle 0, because the master
                       held it through the reset or set it up in cycle -1,
                       has PREADY low in cycles 0 and 1 and ends in cycle 2.
                       It is answered as an access whose first access cycle
                       is cycle 1, so a read returns the reset value of its
                       register and a write takes effect at edge 3
   ==================  =========================================================

The filter holds no usable state after a reset. The agents, the memory and
the I/O master around the block must therefore be reset with it, and a
transfer in flight at reset is lost. The APB master need not be reset with the
block. An access that it gives up during the reset is lost, and one that it
holds through the reset completes as the table gives.

Ports
=====

All ports are synchronous to ``clk``. Widths that depend on the variant are
given for FM32 and LP64.

The table below lists the global ports.

.. table:: Global ports

   ============  =====  ======  ================================================
   Name          Dir    Width   Description
   ============  =====  ======  ================================================
   clk           in     1       Clock
   rst_n         in     1       Synchronous reset, active low (section 2)
   slice_id      in     4       Slice strap, compared with line address bits 3:0
   irq           out    1       Error interrupt, a level (section 16)
   ============  =====  ======  ================================================

The table below lists the link ports. ``HDR_W`` is 105 bits in FM32 and 108
bits in LP64 (section 4.2).

.. table:: Link ports

   ==================  =====  ======  ==========================================
   Name                Dir    Width   Description
   ==================  =====  ======  ==========================================
   lnk_in_valid        in     1       An inbound flit is present
   lnk_in_ch           in     2       Its channel (section 4.1)
   lnk_in_hdr          in     HDR_W   Its header
   lnk_in_data         in     256     Its data field
   lnk_in_crd_rtn      out    4       One credit returned per asserted bit,
                                      indexed by channel code
   lnk_out_valid       out    1       An outbound flit is present
   lnk_out_ch          out    2       Its channel
   lnk_out_hdr         out    HDR_W   Its header
   lnk_out_data        out    256     Its data field
   lnk_out_crd_rtn     in     4       One credit returned per asserted bit,
                                      indexed by channel code
   ==================  =====  ======  ==========================================

The memory master is a standard AXI4 master with 256-bit data. Its ports carry
the prefix ``mem_``. The table below lists them and the values the block drives.

.. table:: Memory master ports

   ========================  ======  =====  =========================================
   Name                      Dir     Width  Value or use
   ========================  ======  =====  =========================================
   mem_awvalid, awready      out/in  1      Write address handshake
   mem_awid                  out     4      Write buffer entry, 16 IDs
   mem_awaddr                out     48     Line address, bits 5:0 zero
   mem_awlen                 out     8      1 (two beats)
   mem_awsize                out     3      5 (32 bytes)
   mem_awburst               out     2      INCR
   mem_awlock                out     1      0
   mem_awcache               out     4      0010
   mem_awprot                out     3      000
   mem_awqos                 out     4      QoS value of the write (section 11)
   mem_wvalid, wready        out/in  1      Write data handshake
   mem_wdata                 out     256    Beat 0 then beat 1
   mem_wstrb                 out     32     All ones
   mem_wlast                 out     1      Set on beat 1
   mem_wuser                 out     1      Poison of the line, on both beats
   mem_bvalid, bready        in/out  1      Write response handshake
   mem_bid                   in      4      Write ID
   mem_bresp                 in      2      OKAY, or an error that is logged
   mem_arvalid, arready      out/in  1      Read address handshake
   mem_arid                  out     5      Read slot, 32 IDs
   mem_araddr                out     48     Line address, bits 5:0 zero
   mem_arlen                 out     8      1 (two beats)
   mem_arsize                out     3      5
   mem_arburst               out     2      INCR
   mem_arlock                out     1      0
   mem_arcache               out     4      0010
   mem_arprot                out     3      000
   mem_arqos                 out     4      QoS value of the read (section 11)
   mem_rvalid, rready        in/out  1      Read data handshake
   mem_rid                   in      5      Read ID
   mem_rdata                 in      256    Beat 0 then beat 1
   mem_rresp                 in      2      An error poisons the line
   mem_rlast                 in      1      Set on beat 1
   mem_ruser                 in      1      Poison of the beat
   ========================  ======  =====  =========================================

The I/O slave is an AXI4 slave with 256-bit data and an ID width set by the
top-level parameter ``IO_ID_W`` (8 by default). Its ports carry the prefix
``io_``. The table below lists them with the use the block makes of each.
Section 15 gives its rules.

.. table:: I/O slave ports

   ========================  ======  =========  ==============================================
   Name                      Dir     Width      Value or use
   ========================  ======  =========  ==============================================
   io_awvalid, awready       in/out  1          Write address handshake
   io_awid                   in      IO_ID_W    Write ID
   io_awaddr                 in      48         Start address, any alignment
   io_awlen                  in      8          Beats minus one
   io_awsize                 in      3          0 to 5 (1 to 32 bytes per beat)
   io_awburst                in      2          FIXED, INCR or WRAP
   io_awlock                 in      1          1 marks an exclusive access (section 15.1)
   io_awcache, io_awprot     in      4, 3       Ignored
   io_awqos                  in      4          QoS value of the write (section 10.2)
   io_awuser                 in      1 + agent  Stash request and target agent (section 17.1)
   io_wvalid, wready         in/out  1          Write data handshake
   io_wdata                  in      256        Data on the byte lanes of each transfer
   io_wstrb                  in      32         Byte strobes
   io_wlast                  in      1          Set by the master on the last beat, not used
   io_bvalid, bready         out/in  1          Write response handshake
   io_bid                    out     IO_ID_W    ID of the write
   io_bresp                  out     2          OKAY or SLVERR
   io_arvalid, arready       in/out  1          Read address handshake
   io_arid                   in      IO_ID_W    Read ID
   io_araddr                 in      48         Start address, any alignment
   io_arlen                  in      8          Beats minus one
   io_arsize                 in      3          0 to 5
   io_arburst                in      2          FIXED, INCR or WRAP
   io_arlock                 in      1          1 marks an exclusive access
   io_arcache, io_arprot     in      4, 3       Ignored
   io_arqos                  in      4          QoS value of the read (section 10.2)
   io_rvalid, rready         out/in  1          Read data handshake
   io_rid                    out     IO_ID_W    ID of the read
   io_rdata                  out     256        Half-line that holds the transfer
   io_rresp                  out     2          OKAY or SLVERR
   io_rlast                  out     1          Set on the last beat of the burst
   ========================  ======  =========  ==============================================

The APB port is a 32-bit APB slave with the ports ``apb_psel``, ``apb_penable``,
``apb_pwrite``, ``apb_paddr`` (12 bits), ``apb_pwdata``, ``apb_prdata``,
``apb_pready`` and ``apb_pslverr``. Section 16 gives its registers and timing.

Link layer
==========

Channels and credits
--------------------

Each direction carries one flit per cycle. A flit has a header and a 256-bit
data field and travels on one of four channels. Each channel has its own
credits, so a full channel never blocks another. The table below gives the
channel codes.

.. table:: Channel codes

   =====  =====  ===================================================
   Code   Name   Carries
   =====  =====  ===================================================
   0      REQ    Requests from agents
   1      RSP    Responses without data, in both directions
   2      DAT    Data messages, in both directions
   3      SNP    Snoops from the home
   =====  =====  ===================================================

Credits are counted per channel by the sender. Every sender's counters reset to
zero. The receiver returns credits by asserting bit *ch* of its credit-return
port for one cycle per credit, at most one credit per channel per cycle. A
sender must not send a flit on a channel for which it holds no credit. A
receiver may give the home at most 63 credits on a channel at any time. The
home sends nothing on REQ, and the receiver never returns a credit on it.

The home's inbound buffers hold 8 REQ, 8 RSP and 8 DAT flits. After
initialization the home returns 8 credits on each of these channels, one per
cycle, and from then on returns one credit for each flit it has consumed.
Requests are consumed within a few cycles, by allocation, by joining a wait
list, by Retry or by an error response, while the outbound link has room for
their answers. Each request is answered by at least one flit and the link
carries one flit per cycle, so requests wait in the inbound buffer while
answers fill the outbound link or the receiver withholds credits. Responses
and data are always consumed, because each is expected by a tracker whose data
slot is already allocated. On the outbound link the home sends a flit only with
a credit. Agents must eventually sink every response, snoop and data flit
without waiting for any request of their own.

Flit header
-----------

The header is the packed structure ``flit_hdr_t``. Its fields, from the most
significant bit, are given in the table below. A field that a message does not
use is zero.

.. table:: Header fields

   ========  =====  ============  ============  =================================================
   Field     Width  FM32 bits     LP64 bits     Meaning
   ========  =====  ============  ============  =================================================
   opcode    5      104:100       107:103       Message (section 5)
   src       agent  99:95         102:97        Sending agent, on flits sent by agents
   dst       agent  94:90         96:91         Receiving agent, on flits sent to agents
   txn       8      89:82         90:83         Requester's transaction identifier
   htid      6      81:76         82:77         Home tracker index
   addr      48     75:28         76:29         Physical address
   fwd_id    agent  27:23         28:23         Requester, on forwarding snoops
   fwd_txn   8      22:15         22:15         Requester's txn, on forwarding snoops
   state     2      14:13         14:13         Cache state: 0 I, 1 S, 2 E, 3 M
   atom_op   3      12:10         12:10         Atomic operation (section 12)
   qos       4      9:6           9:6           QoS value of a request (section 10.2)
   cls       2      5:4           5:4           QoS class (section 10.2)
   beat      1      3             3             Data beat index
   poison    1      2             2             Data is poisoned
   credit    1      1             1             Request is sent with a credit grant
   err       1      0             0             Error response
   ========  =====  ============  ============  =================================================

A physical address is 48 bits and a line is 64 bytes. The line address is
``addr[47:6]``. Its bits 3:0 (``addr[9:6]``) select the slice, the next 11 bits
(``addr[20:10]``) the filter set, and the remaining 27 bits form the tag. Every
message about a line carries the line's address. Only Atomic uses
``addr[5:3]``, which selects a 64-bit word.

A data message is two flits, beat 0 (bytes 0 to 31 of the line) and beat 1.
The two beats of one message may arrive in either order and with other flits
between them. Both carry the same header apart from ``beat``, and the line's
poison.

Messages
========

The table below lists every message with its channel, direction and the header
fields it uses besides ``opcode``.

.. table:: Messages

   ======  ================  =====  ===============  ==================================================
   Code    Message           Chan   Direction        Fields used
   ======  ================  =====  ===============  ==================================================
   0x01    ReadShared        REQ    agent to home    src, txn, addr, qos, credit, cls
   0x02    ReadUnique        REQ    agent to home    src, txn, addr, qos, credit, cls
   0x03    CleanUnique       REQ    agent to home    src, txn, addr, qos, credit, cls
   0x04    WriteBack         REQ    agent to home    src, txn, addr, qos, credit, cls
   0x05    Evict             REQ    agent to home    src, txn, addr, qos, credit, cls
   0x06    Atomic            REQ    agent to home    src, txn, addr, atom_op, qos, credit, cls; data
   0x08    SnpResp           RSP    agent to home    src, htid, addr, state
   0x09    FwdAck            RSP    agent to home    src, htid, addr
   0x0a    CompAck           RSP    agent to home    src, txn, htid, addr
   0x0b    StashAck          RSP    agent to home    src, htid, addr, state
   0x0c    SnpRespData       DAT    agent to home    src, htid, addr, state, beat, poison; data
   0x0d    FwdAckData        DAT    agent to home    src, htid, addr, beat, poison; data
   0x0e    WriteData         DAT    agent to home    src, txn, htid, addr, state, beat, poison; data
   0x10    Comp              RSP    home to agent    dst, txn, htid, addr, err
   0x11    CompDBID          RSP    home to agent    dst, txn, htid, addr
   0x12    Retry             RSP    home to agent    dst, txn, addr, cls
   0x13    CreditGrant       RSP    home to agent    dst, cls
   0x14    SnpInv            SNP    home to agent    dst, htid, addr
   0x15    SnpFwdShared      SNP    home to agent    dst, htid, addr, fwd_id, fwd_txn
   0x16    SnpFwdUnique      SNP    home to agent    dst, htid, addr, fwd_id, fwd_txn
   0x17    SnpCopy           SNP    home to agent    dst, htid, addr
   0x18    CompData          DAT    home to agent    dst, txn, htid, addr, state, beat, poison; data
   0x19    AtomicResult      DAT    home to agent    dst, txn, htid, addr, poison; data[63:0]
   0x1a    StashData         DAT    home to agent    dst, htid, addr, state, beat; data
   0x1c    FwdData           DAT    agent to agent   src, dst, txn, htid, addr, state, beat, poison;
                                                     data
   ======  ================  =====  ===============  ==================================================

A request carries its QoS value in ``qos``, and in ``cls`` the class of the
credit grant it spends when ``credit`` is set. The ``cls`` of a request sent
without a credit is ignored, and agents send it as 0. Retry carries the class
of the retried request and CreditGrant the class of its grant (section 10.2).

Any other code on a channel is a protocol error (section 13). FwdData travels
from the owner to the requester through the mesh and is never seen by the home.
Its ``txn`` is the requester's (the snoop's ``fwd_txn``) and its ``htid`` the
snoop's, so that the requester can send CompAck to the right tracker.
StashData and StashAck carry the stash of an I/O write (section 17).

Directory
=========

The filter records every line of the slice that any agent may hold. An entry
holds a state, a sharer field and an owner. The states are I (the way is
empty), S (one or more clean sharers, memory up to date) and E (exactly one
owner, which may hold the line in E or M). The table below gives the entry
layout, from the most significant bit. Each entry is protected by its own
SECDED code of 8 check bits (Hamming code plus overall parity), and the
all-zero word is an empty entry with no error.

.. table:: Directory entry

   ===========  ==========  ==========================================================
   Field        FM32 bits   LP64 bits
   ===========  ==========  ==========================================================
   Tag          27          27
   State        2           2
   Sharers      32          29: a mode bit, four 6-bit pointers and four pointer valid
                            bits, or eight coarse group bits in coarse mode
   Owner        5           6
   Check bits   8           8
   Total        74          72
   ===========  ==========  ==========================================================

A transaction looks its line up once and writes its line's final entry in that
same pass. That write is the transaction's *commit*, and the committed entries
of a line form the sequence that verification compares. Copies that are still
being invalidated or recalled after the commit are covered by the tracker that
waits for their acknowledgements. A stashing write whose stash is declined, or
whose line is poisoned, commits a second time in its release pass (section
17.3). That is the only transaction with two commits.

Home actions
============

Requests
--------

Requests to one line are served one at a time, in the order given in section
9.1 (Requests to one line). The table below gives the home's action and the
committed entry for each request and entry state. R is the requester. "From
memory" means the data of the read issued with the lookup (section 11), and
CompData waits for it.

.. table:: Home action per request and entry

   ===========  =====================  ================================================  =====================
   Request      Entry found            Home action                                       Committed entry
   ===========  =====================  ================================================  =====================
   ReadShared   miss                   CompData E from memory                            E, owner R
   ReadShared   S                      CompData S from memory                            S, R added
   ReadShared   E, owner not R         SnpFwdShared to the owner. The owner sends        S, owner and R
                                       FwdData S to R and FwdAck, or FwdAckData when
                                       dirty, which the home writes to memory
   ReadUnique   miss                   CompData E from memory                            E, owner R
   ReadUnique   S                      SnpInv to every sharer but R, CompData E when     E, owner R
                                       every ack and the memory data are in
   ReadUnique   E, owner not R         SnpFwdUnique to the owner, which sends FwdData    E, owner R
                                       E or M to R and FwdAck
   CleanUnique  S with R a sharer      SnpInv to every other sharer, Comp when every     E, owner R
                                       ack is in
   CleanUnique  anything else          As ReadUnique (R lost its copy to a crossing      E, owner R
                                       invalidation), memory read issued at the lookup
   WriteBack    E, owner R             CompDBID. WriteData M is written to memory,       I
                                       other states are dropped
   WriteBack    S with R a sharer      CompDBID, WriteData dropped                       S without R, or I
   WriteBack    R not recorded         CompDBID, WriteData dropped (stale)               unchanged
   Evict        R owner or sharer      Comp                                              without R, or I
   Evict        R not recorded         Comp (stale)                                      unchanged
   Atomic       any                    SnpInv to every holder, R included. Dirty data    I
                                       replaces the memory data, the operation is
                                       applied, the line is written to memory and
                                       AtomicResult returns the old word
   ===========  =====================  ================================================  =====================

ReadShared, ReadUnique and CleanUnique from the recorded E owner are protocol
errors (section 13). WriteBack and Evict from the owner are normal.

A miss that installs its line takes an empty way of the set if there is one.
Otherwise it takes a victim, preferring S entries to E entries. Among equal
ways, empty ways included, the choice is pseudo-random, so which way a line
lands in is free and seen only through the maintenance and error-log
registers. The victim's entry leaves the filter in the same write
that installs the new line, and a recall tracker sends SnpInv to every holder
of the victim, writes any dirty data it receives to memory, and keeps the
victim line busy until every ack is in. Section 9.5 gives the case in which
every way of the set is in use.

Completion
----------

The home waits for CompAck after CompData or Comp of ReadShared, ReadUnique and
CleanUnique, and for FwdAck or FwdAckData after a forwarding snoop, in either
order. Invalidation acks may arrive before or after the memory data. CompData
after SnpInv is sent only when every ack and the data are in. A WriteBack
waits for its WriteData. A transaction that writes memory keeps its line busy
until the write is in the write buffer, where every later read sees it. The
line is released when everything the transaction sent has left and everything it
waits for has arrived. A stashing write waits, besides, for its StashAck or
for its release pass (section 17.3). The next request in the line's wait list
then looks up.

Responses, snoops and data leave in this order of priority whenever their
channel has a credit: responses, then snoops, then data.

Stashing writes
---------------

An I/O write can name an agent, its *target*, whose cache is to receive the
written line (section 17). A write that names one and passes the checks of
section 17.1 is a *stashing write*. It snoops as any I/O write does: every
holder of the line, the target included when it is one, is sent SnpInv, and a
partial write merges its bytes as section 15.3 gives. Only its commit differs.
The table below gives the way it uses and the entry it commits.

.. table:: Commit of a stashing write

   ===============================  ==============================================  ================
   Entry found                      Way used                                        Committed entry
   ===============================  ==============================================  ================
   S or E, any owner or sharers     The line's own way                              E, owner target
   Miss, with an empty way          An empty way that no miss has claimed, chosen   E, owner target
                                    as for any miss
   Miss, with a victim it can take  The victim's way. The victim leaves the         E, owner target
                                    filter and is recalled as in section 7.1
   Miss, any other case             None. The stash is dropped, and the write goes  Nothing
                                    on as an ordinary write
   ===============================  ==============================================  ================

A miss with no empty way can take a victim only when its pass, in its decision
cycle, is given a recall tracker under the rule for a pass without a ticket
(section 10.1), and the CAM search on the victim's line finds no tracker
holding it. The victim is chosen by the preference of section 7.1 among the
ways that no tracker holds and no miss has claimed. When no such way exists,
when no recall tracker is given, when the snoop unit cannot take the victim's
recall job in that cycle, or when the CAM search hits, the stash is dropped at
the lookup. A victim recall of an ordinary miss waits for the snoop unit
instead, by repeating its pass. A stashing write therefore never takes a ticket in the
recall queue, never claims a way and never repeats its pass for the stash, so
its B response is never later than that of the same write without a stash. A
miss in a set with a fenced way is answered with SLVERR as any I/O write is
(section 15.4), and its stash is dropped.

Agent rules
===========

The protocol relies on the rules below, which every agent must keep.

1. An agent has at most one request outstanding per line, and at most 8
   requests outstanding to one home slice, counting requests that were retried
   and wait for a credit grant. It sends ReadShared from I, ReadUnique from I or
   S, CleanUnique from S, WriteBack from E or M, Evict from S or E, and Atomic
   from any state.
2. Once an agent sends Evict or WriteBack, its core can no longer read or write
   the line. The agent keeps the data only to answer snoops, until Comp or
   CompDBID arrives. Coherence is stated over the copies a core can use.
3. After CompDBID the agent sends WriteData, two beats, with ``state`` set to
   its state at that moment (M, E, S or I). The home writes memory only from M.
4. An agent answers every snoop without waiting for any request of its own, and
   a snoop for a line it does not hold is answered with SnpResp I. The answers
   are given in the table below.
5. The agent sends CompAck after CompData or Comp of ReadShared, ReadUnique or
   CleanUnique, and after FwdData, but not after a Comp with ``err`` set.
6. CompData with state I is poisoned and must not be cached. The agent uses it
   once and sends CompAck.
7. Retry carries the txn and the class of the retried request, and
   CreditGrant a class. An agent counts its unspent CreditGrants per home and
   class, and spends each one, as soon as it has a request of that class
   retried by that home, on the oldest such request in the order the Retries
   arrived. It resends that request with ``credit`` set, the grant's class in
   ``cls`` and the request's own ``qos``. A CreditGrant can arrive before the
   Retry it answers.
8. Every data message an agent sends carries the poison of the line it holds,
   and an agent keeps the poison of every line it receives.
9. An agent sinks both beats of every StashData, in any state, and answers
   with exactly one StashAck once it has both, without waiting for any request
   of its own. The StashAck carries the ``htid`` and ``addr`` of the StashData,
   and ``state`` E to accept or I to decline. The agent may accept only when it
   holds the line in I, has no request outstanding for it (a retried request
   included) and has no Evict or WriteBack pending for it. On acceptance it
   holds the line in E, clean, with the data of the StashData. In every other
   case it declines and discards the data, and it may also decline for want of
   room. A StashAck is not a request and does not count towards rule 1.

The table below gives the snoop answers.

.. table:: Snoop answers

   ==============  =========================  ===========================================================
   Snoop           Agent holds                Answer
   ==============  =========================  ===========================================================
   SnpInv          I, S or E                  SnpResp I, line dropped
   SnpInv          M                          SnpRespData I with the line, line dropped
   SnpFwdShared    E                          FwdData S to fwd_id, FwdAck; keeps S
   SnpFwdShared    M                          FwdData S to fwd_id, FwdAckData with the line; keeps S
   SnpFwdUnique    E or M                     FwdData E or M to fwd_id, FwdAck; goes to I
   SnpCopy         E or M                     SnpRespData with the line and its state; keeps it
   ==============  =========================  ===========================================================

An agent with a pending Evict or WriteBack answers from its retained copy as if
it still held the line. An owner that answers SnpFwdShared while its WriteBack
is pending keeps S until CompDBID and then reports S in WriteData.

Ordering and races
==================

This section gives the outcome wherever two operations can meet on one line or
one resource. Everything not listed here is unordered.

Requests to one line
--------------------

The order point of an operation on a line is the cycle in which the trackers
take it, by allocating it a tracker or by linking it into the line's wait list.
Agent requests and I/O operations are ordered alike. An operation whose line is
busy joins the tail of the line's wait list and looks up only when it reaches
the head, so the operations on one line are committed in the order the trackers
took them. Requests to different lines are unordered.

An operation that the trackers have not taken yet is not ordered against the
others on its line. Agent requests leave the inbound request buffer in the
order the home accepted them, so two agent requests to one line are committed
in that order, unless the first is retried. A retried request holds no place
in the order, and the request resent with a credit is ordered when the
trackers take it. An I/O operation is taken when it gets the request port
(section 15.6), and it may get the port while agent requests accepted before it
still wait in the inbound request buffer. The order of an agent request and an
I/O operation on one line is therefore free until the trackers have taken the
first of them, and either may be committed first.

A line is busy from the cycle the trackers take its first operation until its
last transaction is released, and a victim line is busy while its recall is in
progress.

Crossing requests and snoops
----------------------------

Because each transaction closes only when every ack is in, a request that
crosses a snoop in the network is looked up after the snoop has been answered.
The outcomes are these.

* A forward reaching an owner whose WriteBack is in flight. The owner answers
  from its retained copy. If the snoop was SnpFwdUnique, the WriteBack later
  finds R not recorded and is dropped as stale (WriteData state I). If it was
  SnpFwdShared, the line was written to memory by FwdAckData, the WriteBack
  finds R a sharer, and R is removed (WriteData state S).
* An Evict crossing SnpInv or a forward is answered in the same way, and the
  Evict then finds R not recorded and gets Comp.
* A CleanUnique from a sharer whose copy was invalidated by a crossing
  ReadUnique finds R not recorded (or another owner) and is served as
  ReadUnique, with CompData.
* Invalidation acks and the memory data may arrive in either order. FwdAck and
  CompAck may arrive in either order, and CompAck may arrive before FwdAck.
* A CreditGrant may overtake its Retry (rule 7 of section 8).
* A request of the target's own for the line, sent before the StashData
  arrives, waits in the line's wait list, because the line is busy from the
  stashing write's lookup to its release. The target therefore declines (rule 9
  of section 8), and its request looks up after the release pass. A WriteBack
  or Evict of the target's that crosses the stash's SnpInv is then stale,
  because the target is not recorded.
* No snoop of a later operation reaches the target before the target has
  answered the stash. The next operation on the line looks up only after the
  stash has ended, and then finds either the target as E owner, already
  holding the line, or no entry.
* An I/O read of a line whose stash is in progress waits in the wait list
  like any other operation. After an accepted stash it sends SnpCopy to the
  target, and otherwise it reads memory, which holds the written line.
* A walk recall or a claim queued behind a stashing write finds, when it
  reaches the head, the target's E entry after an accepted stash, or no entry
  after a release pass.

Pipeline
--------

The filter pipeline admits one operation per cycle. An operation whose set is
being read or written by an older operation waits until that write is done, so
two operations on one set are committed in the order they entered the
pipeline. A read and a write to the same filter bank in one cycle conflict, and
the write goes first. These waits change no outcome.

Memory reads and writes
-----------------------

A read is issued with the lookup, never earlier, because an older transaction
on the line may still write memory. A transaction that writes memory releases
its line only after the write is in the write buffer, and a read that matches a
buffered write takes its data from the youngest matching write and issues no
memory read, unless that write leaves the buffer first. A write that finds an
unissued write of its line in the buffer replaces it, so only the younger
reaches memory. Otherwise two writes to one line reach memory in the order
they entered the buffer.

Victims and full sets
---------------------

A way whose line is held by any tracker is never chosen as a victim, including
a line whose operation a tracker has taken but that has not looked up yet. When
the choice would hit such a line, the operation is repeated. When every usable
way of a set is held, the miss claims one held way (an S entry before an E
entry), a recall is queued on that way's line directly behind its active
transaction, and the miss waits. When the recall reaches the head, its pass
moves the way's entry, if the way still holds that line, into the recall
tracker and installs the waiting request's line. A claimed way stays reserved
for its miss even if the active transaction empties it. Only one miss can claim
a way. A miss that finds every usable way held and claimed waits and looks up
again, oldest first, when a claim in its set resolves. A miss therefore waits
for at most one transaction on another line, plus the claims ahead of it in
that set.

A victim recall and a claim each need a recall tracker, which the miss is given
in age order through the recall queue (section 10.1). The miss of a stashing
write neither repeats nor claims, and takes a victim only under the rule of
section 7.3.

I/O traffic
-----------

I/O operations (section 15) join the same per-line wait lists as agent
requests and are ordered with them as section 9.1 (Requests to one line) gives.
Section 15.5 gives the orders that hold between I/O operations.

Flow control and fairness
=========================

A request is allocated a tracker, linked into its line's wait list, retried or
answered with an error in the cycle after it is accepted, or one cycle later
when a victim recall is allocated in that cycle or the queue of Retry and
CreditGrant messages is nearly full. It also waits for every cycle in which an
I/O operation takes the request port (section 15.6), and for every cycle in
which a recall holds the port (section 10.1). Of the 64 trackers, 56 are
general and 8 are reserved for recalls. A recall takes a reserved tracker, or
a free general tracker under the rules of section 10.1.

The general trackers are divided among four QoS classes by the partition of
section 10.2, which decides when a request is allocated or retried, when a
credit grant is sent, and when an I/O operation or a recall may take a general
tracker. After reset every QoS value maps to class 0, which has no reserve and
may hold all 56 general trackers, and the partition reduces to the flow control
of one class given in the paragraphs below.

The home sends Retry to a request without a credit when no general tracker is
free for it or when any credit grant is owed. Each Retry adds one entry to the
grant queue, which is therefore at most 256 entries deep in FM32 and 512 in
LP64 (rule 1 of section 8). Each general tracker that becomes free while the
queue is not empty is promised to the agent at the queue's head, which is
removed from the queue and sent CreditGrant. A request with ``credit`` set
takes the tracker promised to it, so it is never retried, and a request is
retried at most once. A request with ``credit`` set whose agent holds no
unspent grant is a protocol error (section 10.2.4).

I/O operations also take general trackers, but they are never retried. An
I/O operation that finds no free general tracker beyond the promised ones, or
finds the grant queue not empty when it is not its turn, waits in the I/O
unit and asks again. While the grant queue is not empty and an I/O operation
is waiting, freed general trackers go alternately to the head of the grant
queue and to the I/O unit, so that neither side starves the other. Between two
I/O allocations there is therefore at most one grant, and between two grants
at most one I/O allocation.

A request therefore waits, after its Retry, for the grants queued ahead of it,
for at most one I/O allocation per grant, and for requests granted after it
whose resends reach the home before its own. At most one request of each other
agent on its line can be among those or already hold a tracker, because an
agent has at most one request outstanding per line. With 32 agents
and no I/O operation on its line, no request waits behind more than 31 other
completions on its line. With 64 agents the bound is 63. I/O operations on the
same line can add up to 16 completions to either bound, because at most 16 are
outstanding.

Both bounds assume that no other request to the line is allocated without a
credit between the request's CreditGrant and the allocation of its resend.
That holds while the general trackers stay full, as in the fairness
measurement of section 18, or while the grant queue is not empty.
Otherwise an agent whose earlier request on the line completes in that
interval can send another one, which is allocated ahead of the resend and adds
one completion, or more when the resend is delayed long enough for several.

Recall queue
------------

Three kinds of pass need a recall tracker: the victim recall and the claim of
an agent miss (section 9.5), and the recall of a maintenance walk pass (section
16.4). They are given recall trackers in age order through a recall queue of
tickets. The victim recall of a stashing write also needs one, but it is only
ever a pass without a ticket, and a refusal drops the stash instead of giving
it a ticket (section 7.3). A miss uses the ticket of its general tracker (0 to
55) and the walk has one ticket of its own (56), so the queue holds at most 57
tickets.

A pass is refused for want of a recall tracker when it needs one, nothing else
refuses it and no recall tracker is available to it. An operation that holds
no ticket takes one when a pass of its operation is refused for want of a
recall tracker, and it becomes the youngest ticket in the queue. The ticket is
taken in the cycle after the decision of that pass and is held from the next
cycle to the cycle in which it ends. The operation keeps its ticket across its
later passes.

The two lifetimes below set the bounds of this section and of section 16.7. L
is the longest life of a recall tracker, from its allocation on an idle line or
its arrival at the head of its line's wait list to its release. A recall
tracker lives for one snoop round trip to the line's holders, plus the time to
post a dirty line to the write buffer. A is the longest time a transaction
spends at the head of its line, from its acceptance on an idle line or the
release of its predecessor to its own release, less every cycle in which the
ticket of its own general tracker waits (as the bound below defines a wait). A
therefore does not grow with the waits that the bound limits. A recall queued
behind a head is released within A + L of its allocation, and every recall
tracker busy in some cycle is released within A + L of that cycle, because the
head that a claim or a walk recall queues behind holds its line in the filter,
so it hits and never waits on a ticket.

Gifts
~~~~~

A ticket's operation can proceed except while it is a miss that waits for a
claim in its set to resolve, from the cycle after the decision of the pass that
finds every usable way of its set held and claimed to the wake-up after which
it looks up again. The miss is parked from the second cycle after that decision
to the wake-up, unless its set is woken in the first, and it makes no pass while
it is parked. The walk's operation can always proceed. An operation has one
pass at a time in stages P2 to P5 and the cycle after the decision.

A ticket holds a tracker from the cycle after the gift to the cycle in which it
passes the tracker on or ends. The spare count is the number of free reserved
trackers less the number of tickets that hold a tracker. A ticket that uses its
tracker ends in the cycle after that decision, so in that cycle the tracker is
counted as both busy and held, and the spare count is one lower than the
number of free reserved trackers held for no ticket.

In each cycle in which the spare count is above zero, a reserved tracker is
given to the oldest held ticket that holds no tracker and whose operation can
proceed. At most one tracker is given in each cycle, and none to a ticket that
ends in that cycle. A tracker is not given to a ticket whose pass is in stage
P3 or P4. In those two cycles the gift waits and does not pass to a younger
ticket.

A tracker given to a ticket is always a reserved tracker, and the next pass of
the ticket's operation takes it. A pass whose ticket holds no tracker is refused
for want of one. The ticket uses the tracker, passes it on or
ends by the cycle after the decision of the first pass of its operation that
enters stage P3 after the gift, which is called one pass below.

A pass of an operation without a ticket is given a recall tracker when, in its
decision cycle, every held ticket holds a tracker, not counting a ticket whose
miss is parked in that cycle and in the cycle before, and a tracker is free for
it. It takes a reserved tracker if the spare count is above zero, or else a
shared general tracker in a cycle in which the partition lets a recall take
one (section 10.2.5). A pending request pulse owns the allocation port for one
cycle, so a pass without a ticket is refused for want of a recall tracker in
the cycle after a recall and a request were allocated together. In every other
case it is refused for want of a recall tracker.

The queue forms these conditions from registers a cycle after the decisions
that change them, to keep the decision stage short. Two cases follow from this,
and the bound below allows for both. A pass without a ticket can be refused in
the first two cycles after the decision that parks a waiting miss, even when
that miss holds the only ticket without a tracker. A pass without a ticket that
is refused holds its ticket only from the second cycle after its decision, so a
pass without a ticket that decides in the next cycle can be given a reserved
tracker ahead of it.

Ends and pass-ons
~~~~~~~~~~~~~~~~~

A ticket ends in the cycle after the decision of a pass that uses its tracker,
or of a pass that no longer needs a recall tracker (the line hit, a way became
empty, the miss was poisoned in a fenced set, or the walk found no way left to
take in its set). A tracker held for a ticket that ends unused is free again.

A ticket passes its tracker on in the cycle after the decision of a pass that
held the tracker when it entered stage P3 and did not use it, or of a pass that
parks the miss, and it keeps its place in the queue. This happens when the miss
parks because every usable way of its set is held and claimed, when the
victim line is held by a tracker that the busy-way mask did not show, and when the claimed line has no
transaction at its head. A tracker given while a pass of the operation is in
stage P5 or in the cycle after is kept for the next pass, unless the pass in
flight parks the miss. The ticket is given a tracker again, in its place, when
it can proceed.

Request port
~~~~~~~~~~~~

A pass whose ticket holds a tracker when the pass enters stage P3 holds the
request port in the cycle before its decision and in its decision cycle, so no
request or I/O operation is allocated a tracker in those two cycles, and no
tracker is released in its decision cycle. Such a pass is therefore never
refused because its line's head is released, or a request for its line
allocated, in its decision cycle. A pass that holds no tracker and is refused
that way is refused for want of a recall tracker, and takes a ticket if it has
none. Such a refusal therefore happens at most once to each ticket, at the pass
that takes it, because the ticket's later passes either hold no tracker or hold
the port.

Bound
~~~~~

A ticket waits from the start of its wait to the cycle in which it is given a
tracker. The wait starts in the latest of these cycles: the cycle after the
decision that took the ticket, the cycle in which the ticket last passed a
tracker on, and the first cycle after a wait for a claim in which its operation
can proceed again. The ticket's position k is 1 plus
the number of tickets older than it in the cycle in which the wait starts, plus
1 for each tracker that an older ticket passes on during the wait. The ticket
is given a tracker within k / 8 rounded up rounds of A + L + 40 cycles, that is
within

  ceil(k / 8) x (A + L + 40) cycles

of the start of its wait, where 40 cycles is the longest walk pass (section
16.7). The bound holds for victim recalls, claims and the walk alike. A wait in
which the ticket's operation stops being able to proceed ends without a gift,
and a new wait starts when the operation can proceed again.

The bound holds because each of the 8 reserved trackers is free and given
again within every round. A busy tracker is released within A + L. A tracker
given to a miss is used, passed on or freed before the miss leaves the head of
its line. The miss's ticket does not wait while it holds the tracker, so this
happens within A of the gift, and a recall that the tracker starts is released
within L of that. A tracker given to the walk is used or freed within one walk
pass, and a recall that it starts is released within A + L.

QoS partition
-------------

The partition keeps one kind of traffic, such as a prefetch stream or a busy
I/O master, from holding every general tracker and so stretching the wait of
the requests that matter. Each class c has a reserve R(c), general trackers
kept for its agent requests, and a limit L(c) on the general trackers it
holds. Software sets both in QOS_PARTc (section 16.2). The partition decides
only which request, I/O operation or recall takes a free general tracker, and
when Retry and CreditGrant are sent. Wait lists, the filter pipeline, snoops
and the 8 reserved recall trackers are not affected.

Classes
~~~~~~~

There are four classes, 0 to 3, and QOS_MAP gives each of the 16 QoS values
one of them. An agent request carries its QoS value in ``qos``. A request sent
without a credit is of the class that the map gives its value when the request
enters the head of the inbound request buffer. A request accepted at the
inbound port after the last cycle of the access of a QOS_MAP write therefore
takes the new map, and one accepted earlier takes the old map or the new one.
A request sent with a credit is of the class in its ``cls``, which the home
uses instead of the map. An I/O operation is of the class that the map gives
its AWQOS or ARQOS at its address handshake. A handshake at the edge that ends
a QOS_MAP write uses the map from before that write.

A transaction's class never changes. Retry carries the class of the retried
request, CreditGrant the class of the queue it is sent from, and the agent
resends the request with that class in ``cls`` (rule 7 of section 8).

Counts
~~~~~~

A general tracker is *promised* to class c from the cycle in which the home
queues a CreditGrant of class c until a request with ``credit`` set spends
that grant or an error gives it up (section 10.2.4). The partition decides
from the counts in the table below, each as registered at the start of the
cycle.

.. table:: Partition counts

   ========  ==================================================================
   Count     Definition
   ========  ==================================================================
   G         Free general trackers, of the 56. A promised tracker is free. The
             tracker of an I/O read is busy until the I/O unit frees it after
             the last R beat
   P(c)      Trackers promised to class c. P is the sum over the classes
   F         G - P, the free trackers that are not promised
   Ha(c)     General trackers held by agent requests of class c, promised
             trackers included
   Hio(c)    General trackers held by I/O operations of class c
   held(c)   Ha(c) + Hio(c), which QOS_HELD shows
   kept(c)   R(c) - Ha(c), or 0 when that is negative. K is the sum over the
             classes
   shared    F - K, or 0 when that is negative
   U(a, c)   CreditGrants of class c sent to agent a and not yet spent
   ========  ==================================================================

A general tracker held by a recall belongs to no class. It lowers G, and with
it F and shared, and no other count.

Class c *may take a kept tracker* (kept_ok) when kept(c) and F are both above
0, and it *may take a shared tracker* (shared_ok) when shared is above 0 and
held(c) + kept(c) is below L(c). An agent request of class c may take a general
tracker when either holds, and an I/O operation of class c only when shared_ok
holds.

An agent request that takes a tracker while kept(c) is above 0 lowers kept(c)
by one, so held(c) + kept(c) stays the same. The sum grows only when an agent
request takes a tracker with kept(c) at 0 or an I/O operation takes one. Both
need shared_ok, so the sum grows only while it is below L(c) and never grows
past it. I/O operations never use a reserve, and a master that stalls R cannot
hold the trackers kept for agent requests. Unless a reserve has just been
raised (section 10.2.6), F is never below K, so a class with kept(c) above 0
can always take a kept tracker.

Grants
~~~~~~

There is one grant queue per class. Each Retry adds an entry to the queue of
its class, so each queue is in the order of its Retries, and the queues
together hold at most 256 entries in FM32 and 512 in LP64 (rule 1 of section
8). The *age* of a queue head is the order of its Retry among the Retries of
all classes. Class c is *eligible* in a cycle when its queue is not empty and
kept_ok or shared_ok holds for it.

In every cycle in which some class is eligible and the queue of Retry and
CreditGrant messages has room, the home queues one CreditGrant for the
outbound link, unless the I/O unit has the turn and an I/O operation waits
(section 10.2.5). The grant goes to the agent of the oldest head among the
eligible classes and carries that class in ``cls``. The head leaves its queue
and a tracker is promised to the class, so P(c), Ha(c) and U(a, c) rise by
one. This holds whatever made the class eligible: a released tracker, a
register write, or a grant given up by an error. A class that is at its limit
or has nothing queued therefore holds back no other class.
For each agent and class, the k-th CreditGrant answers the k-th Retry.

Requests
~~~~~~~~

A request of class c sent without a credit is allocated a tracker when queue c
is empty, kept_ok or shared_ok holds for class c, and no class is eligible in
that cycle. Otherwise it is sent Retry with c in ``cls``, which adds an entry
to queue c and one to QOS_RETRYc.COUNT. A request with a bad opcode or wrong
slice bits is answered with an error and neither allocated nor retried (section
13).

A request of class c sent by agent a with ``credit`` set spends a grant. When
U(a, c) is above 0, the request takes the tracker promised to class c, which
lowers U(a, c) and P(c) by one and leaves Ha(c) as it was. If the request has a
bad opcode or wrong slice bits it is answered with an error (section 13), and
its grant is spent all the same. U(a, c), P(c) and Ha(c) then fall by one, and
the promised tracker is free again.

When U(a, c) is 0, the request is a protocol error (CREDIT, section 13). It
takes no tracker and is answered with Comp with ``err`` set, which carries
``dst``, ``txn`` and ``addr`` and a ``cls`` of 0. If agent a holds an unspent
grant of another class, the grant of the lowest such class d is given up.
U(a, d), P(d) and Ha(d) fall by one and the tracker promised to it is free
again, so that a grant that the agent has used in the wrong class leaves no
tracker promised. A request with a bad opcode or wrong slice bits and no
unspent grant of its class is reported as both errors and answered with one
Comp.

I/O operations and recalls
~~~~~~~~~~~~~~~~~~~~~~~~~~

An I/O operation of class c takes only a shared tracker. It is *ready* in a
cycle when, at the end of the cycle before, it had not been allocated a
tracker and the order rules of section 15.5 let it enter the trackers: a read
once every earlier read with its ID has been allocated one, and a write once
its last W beat is in and every earlier write with its ID is visible. A burst
refused with SLVERR (section 15.1) is never ready and holds back no other.
Readiness does not depend on the class, so an operation stays ready while its
class may not take a tracker. An I/O operation of class c *waits* in a cycle
in which it is ready and shared_ok holds for class c. It is allocated in a
cycle in which shared_ok holds for class c, it has the request port (section
15.6) and either no class is eligible or the I/O unit has the turn. The turn
passes to the I/O unit with each CreditGrant queued while an I/O operation
waits, and back with each I/O allocation. No CreditGrant is queued while the
I/O unit has the turn and an I/O operation waits. While grants are owed and I/O
operations wait, freed trackers therefore go to the grant queues and to the
I/O unit in turn, as in the one-class case.

I/O operations are never retried. One whose class may not take a tracker
stays in the I/O unit and does not hold back operations of other classes,
within the order rules of section 15.5. The I/O unit still holds at most 16
general trackers (section 15.6). A stashing write is an I/O write of its
class.

A recall that takes a general tracker under the rules of section 10.1 takes a
shared one. It may do so only in a cycle in which no class is eligible and
shared exceeds the number of trackers that a request sent without a credit
or an I/O operation takes in the same cycle. A credited request takes the
tracker promised to it and does not count.

Register writes
~~~~~~~~~~~~~~~

A write of QOS_PARTc is refused with PSLVERR and changes nothing when its
LIMIT is 0, its RESERVE exceeds its LIMIT, its LIMIT exceeds 56, or the
reserves of the four classes, with the new one in place of the old, would sum
to more than 52. Every other write of the partition's registers is accepted.
R(c) therefore never exceeds L(c), and at least 4 general trackers lie outside
every reserve, so every class can reach one.

An accepted write changes its register at the clock edge that ends its access
(section 16.1). The partition uses the new map, reserves and limits for its
decisions from the second cycle after that edge, and in the first cycle after
it may use the old values or the new ones. The classes of requests and I/O
operations follow the map as section 10.2.1 gives. Grants already sent stand.

A lowered limit takes nothing back. The sum held(c) + kept(c) may stay above
the new L(c), and so may a raised reserve leave it, while the class's I/O
operations hold trackers (kept(c) counts only its agent requests). The rule
that the sum never grows past the limit is about allocations and grants, not
about register writes. The class then takes no shared tracker until the sum is below
the limit again, and it drains as its trackers are released. A lowered
reserve turns trackers kept for the class into shared ones. A raised reserve
can make K exceed F. No tracker is shared then, and every class with kept(c)
above 0 may take a free one, so trackers go, as they become free, to the
classes short of their reserve in the age order of their queue heads, until F
is again at least K. A class that a write makes eligible receives grants under
the rule of section 10.2.3 by the second cycle after the edge that ends the
write's access. On an outbound link that holds a credit and has no other flit
to send, the first of these CreditGrants is at the port by the fourth cycle
after that edge.

QOS_RETRYc.COUNT counts the Retries of class c and stops at FFFF. A Retry is
counted in the cycle after the home decides it. A write of QOS_CTRL with CLEAR
set clears the four counts at the edge that ends its access, so a Retry
counted in the last cycle of that access is lost. Every write of QOS_CTRL
loads MEM_QOS from its bits 3:0, so software that sets CLEAR writes MEM_QOS
with the value it wants. Section 11 gives the use of MEM_QOS.

Reset
~~~~~

A reset sets every class of QOS_MAP to 0, every reserve to 0, every limit to
56 and MEM_QOS to 0, empties the grant queues and clears every count of this
section, U(a, c) and QOS_RETRYc included. Every request and I/O operation is
then of class 0, kept(c) and K are 0, shared equals F, and shared_ok holds for
class 0 whenever F is above 0. The rules of this section are then exactly the
flow control of one class given at the start of section 10.

Wait bounds
~~~~~~~~~~~

The wait W of a retried request runs from the cycle in which the home decides
its Retry to the cycle in which it queues the CreditGrant that answers that
Retry. The agent's time to resend is not part of it. The two bounds in
cycles below assume that no write of QOS_PARTc takes effect during the wait,
and that F is not below K when it starts. They use the quantities in the table
below, which a test can measure.

.. table:: Quantities of the wait bounds

   ======  ====================================================================
   Name    Definition
   ======  ====================================================================
   n       Position of the Retry in the queue of its class when it is added: 1
           plus the entries ahead of it
   m       Entries in the queues of the other classes at that time, all older
           than it
   T(c)    The longest time for which a general tracker is held for an agent
           request of class c, from the cycle in which it is promised or
           allocated to the cycle after its release. It includes the agent's
           time from CreditGrant to resend with the mesh's delays, the wait in
           the line's wait list and the transaction
   Tmax    The same for every general tracker: agent requests of every class,
           I/O operations (a read until the cycle after the I/O unit frees its
           tracker) and recalls
   J       Cycles of the wait in which no CreditGrant is queued because the I/O
           unit has the turn. J is 0 without I/O traffic. A run of such
           cycles lasts at most 16 cycles plus those in which a recall holds
           the request port (section 15.6)
   S       Cycles of the wait in which the queue of Retry and CreditGrant
           messages has no room
   N       56 - (R(0) + R(1) + R(2) + R(3)), the general trackers outside every
           reserve, at least 4
   ======  ====================================================================

For a class c with a reserve of at least 1, the wait is bounded by

  W <= ceil(n / R(c)) x T(c) + m + J + S cycles.

While the Retry waits in queue c, no agent request of class c is allocated
without a grant, because such a request is retried. Take the k-th grant of
class c in the wait. T(c) after the later of the start of the wait and the
(k - R(c))-th such grant, class c holds trackers only for the grants between
the two, at most R(c) - 1 of them, so kept(c) is at least 1. With F not below
K, the class is then eligible in every cycle until its k-th grant, and in each
of those cycles the grant goes to class c unless it goes to an older head of
another class (at most m in the wait), the I/O unit has the turn (J) or the
queue has no room (S). The n-th grant answers the Retry. The bound does not
depend on how long I/O operations, recalls or other classes hold their
trackers. T(c) does include waits in wait lists, where a request of class c
can wait for transactions of other classes on its line.

For a class c with no reserve and a limit L(c) of at least N, the wait is
bounded by

  W <= ceil((n + m + J + S) / N) x (Tmax + N) cycles.

The N general trackers outside every reserve are, at every moment, shared,
held by agent requests beyond the reserve of their class, or held by I/O
operations and recalls. Class c holds only such trackers, so with L(c) at least
N it is eligible in every cycle in which shared is above 0. In such a cycle at
most one shared tracker is taken, because no recall and no request without a
credit is allocated while a class is eligible. Every tracker held at the start
of a window of Tmax + N cycles is free again within Tmax of it, so the window
holds at least N cycles in which class c is eligible, unless the Retry is
answered first. Each of those cycles sends a grant to one of the n - 1 + m
older entries or to the Retry's own, or counts in J or in S. This bound rests
on the age order of the queue heads and on the lifetime of every general
tracker, so an I/O master that stalls R lengthens it through Tmax. A limit
below N can stop the class while its own trackers drain, which the bound does
not cover.

Within a class, the completion bound of the one-class case holds for a line
that only requests of that class use. No request to such a line waits, after
its Retry, behind more than 31 other completions on the line in FM32 or 63 in
LP64, plus up to 16 of I/O operations, under the assumption given in section
10 about the interval from its CreditGrant to its resend. Requests of other
classes to the line are not ordered by its grant queue, and they add
completions whenever their class may take a tracker and the request's class
is not eligible.

A Retry and its CreditGrant leave through one queue, so measured at the
outbound port the wait can exceed W by at most the cycles the CreditGrant
spends in that queue.

Memory port
===========

A read is issued with the lookup of every ReadShared, ReadUnique, Atomic, I/O
read and partial I/O write, whether the operation is new or leaves a wait list,
and by a CleanUnique that is served as ReadUnique. When the home forwards, or
when its data will not be used, the read is dropped and its data discarded on
arrival, so the tracker may be released before the read returns. Memory data
never overwrites dirty data that an agent has sent for the same transaction.

The write buffer holds 16 lines until their write responses. Memory bursts are
two beats. Up to 32 reads and 16 writes are outstanding, each on its own ID,
and reads and writes with different IDs may complete in any order.

Every read and write carries in ARQOS or AWQOS the QoS value of the tracker
whose access it is. That is the ``qos`` of an agent request (a resend with a
credit carries its own), the AWQOS or ARQOS of an I/O operation, or, for a
recall tracker, the value of QOS_CTRL.MEM_QOS in the cycle in which the tracker
was allocated. Victim recalls, claims and walk recalls take that value,
whether their tracker is a reserved or a general one. Each write buffer entry
keeps the value of the write it holds until the write is issued. The block
makes no other use of the value.

Each beat carries a poison bit in RUSER and WUSER. A line read with an error
response or a poisoned beat is poisoned, and CompData and AtomicResult carry
its poison. Dirty data from an agent replaces the line's poison with the
poison it carries. A poisoned line is written to memory with WUSER set, so
poisoned data is never stored as good data.

Atomics
=======

Atomic operates on the 64-bit word at ``addr[5:3]`` of its line. The request's
data field carries the operands: ``data[63:0]`` is the operand and
``data[127:64]`` the new value of compare-and-swap. The table below lists the
operations. Every operation returns the old word in AtomicResult
``data[63:0]``, with the rest of the data field zero.

.. table:: Atomic operations

   =======  ============  ==================================================
   atom_op  Operation     New word
   =======  ============  ==================================================
   0        Add           old + operand, modulo 2^64
   1        Swap          operand
   2        CAS           data[127:64] if old = operand, else old
   3        Signed min    the smaller of old and operand, as signed numbers
   4        Signed max    the larger, as signed numbers
   5        Unsigned min  the smaller, as unsigned numbers
   6        Unsigned max  the larger, as unsigned numbers
   =======  ============  ==================================================

The home invalidates every cached copy, the requester's included, applies the
operation to the current line and writes the line to memory. AtomicResult is
the completion, and the agent sends no CompAck. A poisoned line gives a
poisoned AtomicResult and stays poisoned in memory.

Errors
======

Nothing hangs on an error: every request completes. The table below gives the
response to each error. Every error is also reported to the error log of the
maintenance unit, which counts it and can raise the interrupt (section 16).

.. table:: Error responses

   +--------------------------------------------+-----------------------------------------------------------------+
   | Error                                      | Response                                                        |
   +============================================+=================================================================+
   | Single-bit filter error                    | Corrected in the lookup, the corrected row is written back      |
   +--------------------------------------------+-----------------------------------------------------------------+
   | Double-bit filter error                    | The way is fenced: it is rewritten as a fence entry, never hit  |
   |                                            | or victimized, and stays fenced until reset or a clearing sweep |
   |                                            | (section 16). A ReadShared, ReadUnique or CleanUnique           |
   |                                            | that misses in that set gets CompData with state I and poison,  |
   |                                            | and nothing is committed. An Atomic that misses there gets a    |
   |                                            | poisoned AtomicResult of 0 and memory is not written. A         |
   |                                            | WriteBack from an unrecorded requester in that set whose        |
   |                                            | WriteData has state M is written to memory with its poison      |
   +--------------------------------------------+-----------------------------------------------------------------+
   | Memory read error response                 | The line is poisoned (section 11)                               |
   +--------------------------------------------+-----------------------------------------------------------------+
   | Memory write error response                | Logged only                                                     |
   +--------------------------------------------+-----------------------------------------------------------------+
   | Bad request opcode or wrong slice bits     | Comp with err set, no tracker, no state change. A request       |
   |                                            | with credit set spends its grant (section 10.2.4)               |
   +--------------------------------------------+-----------------------------------------------------------------+
   | Request with credit set whose agent holds  | Comp with err set and cls 0, no tracker, no state change. The   |
   | no unspent grant of its class              | agent's unspent grant of the lowest other class, if it has one, |
   |                                            | is given up and its tracker is free again (section 10.2.4)      |
   +--------------------------------------------+-----------------------------------------------------------------+
   | ReadShared, ReadUnique or CleanUnique      | Comp with err set, no state change, no CompAck expected         |
   | from the recorded E owner                  |                                                                 |
   +--------------------------------------------+-----------------------------------------------------------------+
   | Response or data no tracker expects, or    | Dropped, its credit returned, reported as a protocol error      |
   | from a sender its tracker does not expect  | (section 13.1)                                                  |
   +--------------------------------------------+-----------------------------------------------------------------+

A fenced way cannot be cleared safely while any agent may hold a line it
tracked, because the lost tag leaves no way to snoop those copies. Misses in a
fenced set are therefore never installed, so no later request is served stale
data as good. Software clears fences only after flushing every agent, through a
sweep (section 16).

Sender checks
-------------

A response or data message is taken only when the tracker named by its
``htid`` waits for that message and its ``src`` is an agent the tracker
expects it from. The table below gives the expected senders.

.. table:: Expected senders

   ===============================  ==========================================================
   Message                          Taken from
   ===============================  ==========================================================
   CompAck, WriteData               The tracker's requester
   FwdAck, FwdAckData               The owner that the tracker's forwarding snoop went to
   SnpResp, SnpRespData             An agent that the tracker's SnpInv went to, while the
                                    tracker's ack count is not zero
   StashAck                         The target of the tracker's stashing write, with the
                                    line's address, once the StashData has been sent and
                                    until one StashAck has been taken
   ===============================  ==========================================================

Any other response or data message is dropped before it changes any state or
data, its credit is returned, and it is reported to the error log as a
protocol error with its line and ``src``. The report says *stray* when the
tracker waits for no such message and *sender* when it waits for one from
another agent. A data message is reported once, by its beat 0. A StashAck
whose tracker waits for one but that comes from another agent or names
another line is reported as *sender*. A StashAck whose tracker waits for
none, a second StashAck for one stash included, is reported as *stray*.

The home does not keep, for every tracker, the set of agents it snooped and
that have not answered, which would take one bit per tracker and agent. Each
tracker keeps the agent of a snoop that went to one agent only, and for an
invalidation of several agents the groups of four agents (eight in LP64) that
it went to. Answers are counted against the ack count. A forward, an owner's
recall and an invalidation of a single sharer are therefore checked against
their one agent, and a second answer from it is dropped once the first has
been counted. The checks have these limits:

* A SnpResp or SnpRespData from an agent that was not snooped, but shares a
  group with one that was, is taken by an invalidation of several sharers.
* A second answer from a snooped agent is taken while other answers are still
  owed, or in the few cycles after its first answer arrives, before that
  answer is counted.
* A second StashAck that arrives after its tracker has been released and
  given to a later stashing write of the same line and target, which has sent
  its StashData, is taken as that write's answer.

Each such message takes the place of an answer still owed, so the tracker can
end its wait before that answer arrives. Only an agent that breaks the agent
rules of section 8 sends one.

LP64 variant
============

Sharer field
------------

In LP64 the sharer field of an entry is 29 bits wide and is either in pointer
mode, in which up to four slots each record one sharer, or in coarse mode, in
which eight group bits each cover eight agents. The table below gives its
layout, with bit 0 the least significant bit of the field.

.. table:: LP64 sharer field

   ============  ==========  =============================================================
   Field         Bits        Meaning
   ============  ==========  =============================================================
   mode          28          0 in pointer mode, 1 in coarse mode
   slot k valid  7k+6        Pointer mode: slot k (k = 0 to 3) records a sharer
   slot k agent  7k+5:7k     Pointer mode: the agent recorded in slot k
   group g       g           Coarse mode: any of agents 8g to 8g+7 may hold the line
                             (g = 0 to 7). Bits 27:8 are zero
   ============  ==========  =============================================================

Every bit that is not in use is zero. A slot that is not valid is all zero. An
E entry has a zero sharer field, which is pointer mode with no valid slot, and
an S entry has a zero owner. An I entry is zero throughout.

In pointer mode an agent is recorded as a sharer when it is in a valid slot.
A new sharer takes the free slot with the lowest number, and
slots are never moved. A removed sharer's slot is cleared and the other slots
keep their places. An S entry whose last valid slot is cleared becomes I. When
a ReadShared is forwarded from an E owner, the committed S entry has the owner
in slot 0 and R in slot 1. A ReadShared from an agent that is already recorded
leaves the field unchanged.

A ReadShared that finds an S entry with four valid slots, none of them R's,
converts the entry to coarse mode. The group bit of each of the four recorded
agents and that of R are set, and the rest of the field is zero. In coarse mode
a ReadShared sets R's group bit. An entry leaves coarse mode only when it is
committed as E or I, and it is then in pointer mode.

Requests on a coarse entry
--------------------------

A group bit records only that its agents may hold the line. In the table of
section 7.1, R is taken as a sharer of a coarse entry when its group bit is
set, with the exceptions below.

* A CleanUnique is served as an upgrade (Comp) only when R is in a valid slot
  of a pointer-mode entry. A CleanUnique that finds a coarse entry is served
  as ReadUnique: the memory read is issued at the lookup, every agent of every
  set group but R is invalidated, and R receives CompData E.
* An Evict or WriteBack from an agent whose group bit is set gets Comp, or
  CompDBID with its WriteData dropped, and nothing is committed, so the group
  bits stay as they were. An Evict or WriteBack from an agent whose group bit
  is clear is stale, as in section 7.1.

A coarse S entry can therefore remain with no holder until it is recalled as
a victim or meets a ReadUnique, CleanUnique or Atomic.

Invalidation and acks
---------------------

The table below gives the agents that each invalidation snoops. Forwarding
snoops and SnpCopy go to the E owner, as in FM32.

.. table:: LP64 invalidation targets

   +------------------------------------+-------------------------+-----------------------------------------------+
   | Operation on an S entry            | Pointer mode            | Coarse mode                                   |
   +====================================+=========================+===============================================+
   | ReadUnique, CleanUnique            | Every valid slot but R  | Every agent of every set group but R          |
   +------------------------------------+-------------------------+-----------------------------------------------+
   | Atomic                             | Every valid slot        | Every agent of every set group, R included    |
   +------------------------------------+-------------------------+-----------------------------------------------+
   | Victim recall, I/O write,          | Every valid slot        | Every agent of every set group                |
   | maintenance recall                 |                         |                                               |
   +------------------------------------+-------------------------+-----------------------------------------------+

Every agent snooped answers, whether or not it holds the line (rule 4 of
section 8), and the home counts one ack for each. A coarse invalidation with
*n* group bits set therefore waits for 8n acks, or 8n - 1 for a ReadUnique or
CleanUnique whose requester lies in a set group, and the count runs from 0 to
64. The home sends at most one snoop per cycle, and the snoops of one
operation go in no specified order.

I/O port
========

The I/O slave gives an AXI4 master coherent access to the lines of this slice.
Every I/O operation covers one line. A read takes a copy of the current data
and changes no directory entry. A write invalidates every cached copy and
writes the whole line to memory, and it can also place the line in one
agent's cache (section 17). I/O operations use the general trackers and
the per-line wait lists of agent requests, so they are ordered with agent
requests on each line (section 9.1). Up to 16 operations, reads and writes
together, are outstanding at once. Each operation has a QoS class, which the
map gives its AWQOS or ARQOS at its address handshake, and it takes only a
shared general tracker of the partition (section 10.2).

Accepted bursts
---------------

A burst is served when it meets every condition below. Any other burst is
answered with SLVERR and has no other effect than a count of a dropped stash
when it is a write that asks for one (section 17.4). It takes no tracker,
snoops no agent, changes no entry and reads or writes no memory. A read
answered this way returns all of its beats (AxLEN + 1) with SLVERR. A write
answered this way takes all of its W beats and then returns one B with SLVERR.

* AxSIZE is 5 or less.
* AxBURST is FIXED, INCR or WRAP.
* A FIXED burst has at most 16 beats.
* A WRAP burst has 2, 4, 8 or 16 beats, its address is aligned to AxSIZE, and
  its wrap container (beats times bytes per beat) is 64 bytes or less.
* An INCR burst ends in the line it starts in: with *A* the start address
  aligned down to AxSIZE, the byte at *A* + (AxLEN + 1) x 2^AxSIZE - 1 lies in
  the line of the start address.
* The slice bits of the address (``addr[9:6]``) equal ``slice_id``.

Transfers follow the AXI4 address rules: each transfer covers the byte lanes
from its address up to the end of its AxSIZE-aligned container, and a FIXED
burst repeats the same transfer. An exclusive access (AxLOCK set) is served as
a normal access and answered OKAY, never EXOKAY, which tells the master that
the exclusive access failed. AxCACHE and AxPROT are ignored.

Reads
-----

A read looks its line up once. When the entry is E, the owner is sent SnpCopy,
answers with the line and keeps its state, and the read returns that data.
Otherwise (S, or a miss) the read returns the line as memory holds it,
including any write still in the write buffer. The memory read is issued with
the lookup, as for ReadShared. The read changes no entry and writes no
memory.

Each R beat carries in ``io_rdata`` the whole 32-byte half of the line that
holds the transfer (half 0 for line bytes 0 to 31), whatever AxSIZE is, and
``io_rlast`` on the last beat. The value returned is the line at the read's
commit point (section 15.5), and every beat of one burst comes from that one
value. If the line is poisoned (a memory read error response, a poisoned
RUSER beat, or poisoned data from the owner), every beat of the burst has
SLVERR. The data of a beat with SLVERR is not defined.

The read releases its line as soon as the data is in the tracker's
data-buffer line, whether or not the R channel is ready. Its tracker, which
holds that data, is freed after the last R beat.

Writes
------

The W beats of a write are collected by the I/O unit. Each beat writes the
bytes whose WSTRB bit is set and that lie within its transfer's byte lanes.
Other strobes are ignored. Later beats of a FIXED burst overwrite earlier
ones. A write whose written bytes cover all 64 bytes of the line is a
full-line write. Any other write, including one with no strobe set, is a
partial write.

A write looks its line up once its last W beat is in and the previous write
with the same ID is visible (section 15.5). Every holder of the line (the
owner, or every sharer) is sent SnpInv and the entry is committed as I, or as
E with the target as owner for a stashing write (section 7.3). The write then
waits for an ack from every snooped agent.

* A full-line write discards any dirty data the owner returns and writes the
  new line to memory, not poisoned.
* A partial write reads memory with the lookup. It merges its bytes over the
  owner's dirty data when the owner returns SnpRespData, and over the memory
  data otherwise, and writes the whole merged line to memory. The merged line
  keeps the poison of the data it was merged into.

A write that misses commits nothing unless it is a stashing write. A write is
*visible* once every ack is in and its line is in the write buffer: from then
on every read of the line, by an agent or by the I/O port, returns the new
data. B is sent only after the write is visible. An ordinary write releases
its line when it is visible, and a stashing write keeps it until its stash is
answered (section 17.3). B is SLVERR when a partial write merged into poisoned
data, and OKAY otherwise.

Errors and fenced sets
----------------------

An I/O read or write that misses in a set that holds a fenced way (section
13) gets SLVERR on every R beat or on B. It snoops nobody, changes no entry
and writes no memory, because the lost tag of the fenced way may hide a dirty
owner of the line. An operation that hits in such a set is served normally.
The table below gives every case in which the I/O port answers SLVERR.

.. table:: I/O error responses

   ==========================================  ==================================================
   Case                                        Response and effect
   ==========================================  ==================================================
   Burst outside the accepted set (15.1)       SLVERR on every R beat, or B SLVERR after all W
                                               beats. No other effect
   Read or write that misses in a fenced set   SLVERR on every R beat, or B SLVERR. No other
                                               effect
   Read of a poisoned line                     SLVERR on every R beat
   Partial write merged into poisoned data     Line written to memory with its poison, B SLVERR
   ==========================================  ==================================================

Ordering
--------

Each I/O operation has one commit point on its line, which falls after its
acceptance (for a write, after its last W beat) and before its response (the
first R beat, or BVALID). I/O operations and agent requests on one line are
committed one at a time, in the order given in section 9.1 (Requests to one
line), and a read returns the data of the last write committed on the line
before it. The orders below hold between I/O operations.

* R beats of reads with one ID leave in the order the reads were accepted on
  AR, each burst complete before the next with that ID starts. Bursts with
  different IDs may leave in any order, and the block does not interleave the
  beats of two bursts.
* Writes with one ID become visible in the order they were accepted on AW,
  because a write starts its lookup only after the previous write with that ID
  is visible. B responses for one ID leave in AW order. Stashing and ordinary
  writes follow the same rule, so a stash never delays a later write with its
  ID. Writes with different IDs proceed in parallel and are unordered.
* A read enters the trackers only after every earlier read with its ID has
  entered. Among the reads that may enter and whose class may take a tracker,
  the one accepted first on AR enters first. A read whose class may not take
  a tracker waits and lets other reads pass. While every read is of one class,
  as after reset, reads therefore enter in AR order whatever their IDs, and
  two reads of one line are committed in AR order. Otherwise two reads of one
  line are committed in AR order when they have one ID, and in either order
  when their IDs differ.
* A write enters once its last W beat is in, the same-ID rule above allows
  and its class may take a tracker. Writes with different IDs may enter in any
  order.
* Reads and writes are unordered with each other, even with one ID. A read
  accepted after the B of a write to its line returns that write's data or a
  later value.
* A write never holds a line while it waits for another write, and a read
  never holds a line while it waits for its turn on R, so I/O operations
  cannot block a victim recall or a claim in a full set. A stashing write
  holds its line after it is visible only until the target's StashAck, which
  agents send without waiting for any request (rule 9 of section 8).

Flow control and limits
-----------------------

The I/O unit holds 16 operation slots. An operation takes a slot when AR or AW
accepts it and frees it with its last R beat or its B handshake. A slot is in
use from the cycle after that acceptance up to and including the cycle of that
last beat or handshake. A stashing write keeps its slot after its B handshake
until its tracker is released (section 17.3). The release is not seen at the
ports. It follows the StashAck, or the release pass, by a few cycles that this
specification does not fix, so such a slot is known only to stay in use until
both the B handshake and the arrival of the StashAck (or the release pass's
commit) are past. AWREADY and ARREADY are low while every slot is in use.
Section 2 gives their values during reset and filter initialization.

The slots are shared by every class. Operations that wait because their class
may not take a tracker keep their slots, so 16 of them hold AWREADY and
ARREADY low for every class until their class may proceed. The same-ID rules
above hold across classes, so an operation waits behind an older operation
with its ID whose class may not proceed. A master that must keep its classes
apart gives each class IDs of its own.

Outside reset, ARREADY and AWREADY in a cycle depend only on the number of slots
free in that cycle and on the address channels in the cycle before, never on
ARVALID or AWVALID in the same cycle. A channel *waits* in a cycle when its
valid was high in the cycle before without a handshake, so by the AXI4 rules
its valid is still high. The *turn* in a cycle names the channel that was not
served last. After a cycle with an address handshake on one channel alone, the
turn is the other channel. After a cycle with handshakes on both channels or on
neither, the turn is unchanged. The turn is AR after reset. The table below
gives both readies in a cycle outside reset and filter initialization.

.. table:: Address readies

   ===================================  ==============================  ==============================
   Slots free in the cycle              ARREADY                         AWREADY
   ===================================  ==============================  ==============================
   None                                 Low                             Low
   Two or more                          High                            High
   One, and only AR waits               High                            Low
   One, and only AW waits               Low                             High
   One, and both or neither wait        High when the turn is AR        High when the turn is AW
   ===================================  ==============================  ==============================

With one slot free, only one channel is offered it, and the offer passes from
one waiting channel to the other only through a handshake. A channel that waits
is therefore accepted in the first or the second cycle with a free slot from
the start of its wait, so a steady stream on one channel cannot starve the
other. When neither channel waits, the slot is offered to the turn, and a valid
raised on the other channel is accepted one cycle later at the earliest.

WREADY can be high only while a write accepted on AW still expects W beats, so
W beats never arrive ahead of their AW, and W beats follow AW order as AXI4
requires. Outside reset, every ready, valid, ID, response and data output of
the I/O port is driven from state that was registered at the clock edge that
starts the cycle, so no output depends on an input in the same cycle. An
operation holds at most one general tracker, and a stashing write keeps its
slot until its tracker is released, so I/O operations hold at most 16 of the 56
general trackers (``IO_TRK_MAX``) and a master that stalls R or B cannot take
the trackers agents need. I/O operations are never retried. Because a slot is
freed only by its response, the master must eventually accept every R and B
beat without waiting for another transfer on this port. The slot of a stashing
write also waits for the target's StashAck, which rule 9 of section 8 requires.

An I/O operation enters the trackers through the request port that agent
requests use. It takes the port in a cycle in which no agent request is
presented, and in at least one cycle of every 16 while it is ready and a
tracker is available to it (section 10.2.5), not counting the cycles in which a
recall holds the port (section 10.1). Its lookup then competes for the filter
pipeline as a request does.

The port is sized for these rates: one AR and one AW per cycle, one W beat per
cycle, one R beat per cycle while RREADY is high, and up to 16 operations in
flight, several in each direction. The I/O port has no performance target of
its own.

Reset
-----

Section 2 gives the cycles of a reset's assertion and deassertion in which the
I/O port works, and requires the I/O master to be reset with the block. An
operation in flight when reset is asserted ends without a response, and so
does its stash (section 17.6). No operation is accepted before edge 258 of the
deassertion, so WREADY, BVALID and RVALID stay low until then.

Maintenance port
================

The maintenance unit holds the block's registers, the error log, the
clean-and-invalidate of an address range, the filter sweep and the ECC scrub.
Software reaches it through the APB port. Walks and scrub passes are issued
into the filter pipeline as low-priority operations, and their recalls use the
recall trackers of section 10, so agent traffic keeps running while they work.

APB access
----------

The port is an APB slave with a 12-bit byte address and 32-bit data.
Registers are word aligned. The table below gives the response of each kind
of access.

.. table:: APB responses

   ===============================================  =======  ===========================
   Access                                           PSLVERR  Effect
   ===============================================  =======  ===========================
   Read of a mapped register                        0        PRDATA holds the register
   Read of a write-only register                    0        PRDATA is 0
   Read of an unmapped address                      1        PRDATA is 0
   Write to an RW, W1C or write-only register       0        As the register table gives
   Write to a read-only register                    1        None
   Write to an unmapped address                     1        None
   Write to WALK_CMD while WALK_STATUS.BUSY is set  1        None
   Write to WALK_CMD with both RANGE and SWEEP set  1        None
   Write to QOS_PARTc that section 10.2.6 refuses   1        None
   ===============================================  =======  ===========================

Every access takes exactly one wait state, whatever its response, except one
whose access phase is under way at the end of a reset (section 2). PREADY is
low in the first cycle of the access phase and high in the second, which ends
the access, and PSLVERR and PRDATA are valid with it. PREADY, PSLVERR and PRDATA
are driven from registers loaded at the end of the first access cycle, so
outside reset they depend on no input in the cycle in which they are driven. A
read returns the value that the register held in the first cycle of its access
phase. The response of a write, including the refusal of a WALK_CMD write while
BUSY is set and the refusal of a QOS_PARTc write, is decided in the first cycle
of its access phase, and the write takes effect at the clock edge that ends the
access, so the next access sees it.

An address is unmapped when it is not in the register table or when
``apb_paddr[1:0]`` is not zero. Reads have no side effect. Bits that the table
does not list read as 0, and writes to them are ignored. Section 2 gives the
cycles of a reset's assertion and deassertion in which the port works.

Register map
------------

The table below lists every register with its fields. Access types are RO (read
only), RW (read and write), W1C (read, and write 1 to clear a bit) and WO (write
only, reads as 0). Reset values are given in hexadecimal.

.. table:: Maintenance registers

   =======  =================  ==========  =====  ======  ============  =============================================
   Address  Register           Field       Bits   Access  Reset         Meaning
   =======  =================  ==========  =====  ======  ============  =============================================
   0x000    HK_ID              MAGIC       31:16  RO      484E          Block identifier
   0x000    HK_ID              VERSION     15:8   RO      03            Register map version
   0x000    HK_ID              VARIANT     0      RO      0 or 1        0 for FM32, 1 for LP64
   0x004    HK_CONFIG          LOG_DEPTH   31:28  RO      8             Records the error log holds
   0x004    HK_CONFIG          RECALL_TRK  27:24  RO      8             Reserved recall trackers
   0x004    HK_CONFIG          TRACKERS    23:16  RO      40            Trackers (64)
   0x004    HK_CONFIG          SET_BITS    15:12  RO      B             Set index bits (2,048 sets)
   0x004    HK_CONFIG          WAYS        11:8   RO      C             Ways per set (12)
   0x004    HK_CONFIG          AGENTS      7:0    RO      20 or 40      Agents served (32 in FM32, 64 in LP64)
   0x010    SCRUB_CTRL         ENABLE      0      RW      0             Scrub passes are issued
   0x014    SCRUB_INTERVAL     CYCLES      23:0   RW      010000        Cycles from one scrub pass to the next,
                                                                        less one. Values below 16 act as 16
   0x018    SCRUB_STATUS       ROUNDS      31:16  RO      0             Scrub rounds completed, modulo 65,536
   0x018    SCRUB_STATUS       NEXT_SET    10:0   RO      0             Set of the next scrub pass
   0x020    WALK_START_LO      ADDR        31:6   RW      0             Start address bits 31:6
   0x024    WALK_START_HI      ADDR        15:0   RW      0             Start address bits 47:32
   0x028    WALK_END_LO        ADDR        31:6   RW      0             End address bits 31:6
   0x02C    WALK_END_HI        ADDR        15:0   RW      0             End address bits 47:32
   0x030    WALK_CMD           CLEAR       2      WO      0             With SWEEP, clear the ways fenced before
                                                                        the latest FLUSH_DONE write
   0x030    WALK_CMD           SWEEP       1      WO      0             Start a sweep
   0x030    WALK_CMD           RANGE       0      WO      0             Start a range clean-and-invalidate
   0x034    WALK_STATUS        LINE_MODE   6      RO      0             The range walk visits lines, not sets
   0x034    WALK_STATUS        OP          5:4    RO      0             Latest command: 0 none, 1 range, 2 sweep
   0x034    WALK_STATUS        CLEARED     3      RO      0             The walk cleared at least one fence
   0x034    WALK_STATUS        FENCE_MET   2      RO      0             The walk met a fenced way that it left
                                                                        fenced
   0x034    WALK_STATUS        DONE        1      RO      0             The walk has ended. Cleared by the next
                                                                        command
   0x034    WALK_STATUS        BUSY        0      RO      0             A walk is in progress
   0x038    WALK_PROGRESS      SET         10:0   RO      0             Set of the walk's latest pass
   0x03C    WALK_RECALLS       COUNT       23:0   RO      0             Recalls started or queued by the walk
   0x040    FENCE_SEQ          FLUSHED     31:16  RO      0             Number captured by the latest FLUSH_DONE
                                                                        write
   0x040    FENCE_SEQ          CURRENT     15:0   RO      0             Stamp given to new fences
   0x044    FLUSH_DONE         (any)       31:0   WO      0             Agents flushed: FLUSHED takes CURRENT and
                                                                        CURRENT advances by one, modulo 65,536
   0x050    STASH_CTRL         CLEAR       1      WO      0             Write 1 to clear the three stash counts
   0x050    STASH_CTRL         ENABLE      0      RW      0             I/O writes may stash (section 17.1)
   0x054    STASH_ACCEPTED     COUNT       15:0   RO      0             Stashes accepted, saturating at FFFF
   0x058    STASH_DECLINED     COUNT       15:0   RO      0             Stashes declined, saturating at FFFF
   0x05C    STASH_DROPPED      COUNT       15:0   RO      0             Stashes dropped, saturating at FFFF
   0x080    ERR_STATUS         CLASS       6:0    W1C     0             Sticky status, bit c for error class c
   0x084    ERR_ENABLE         CLASS       6:0    RW      0             Interrupt enable, bit c for class c
   0x088    ERR_QUEUE          OVERFLOW    31:16  RO      0             Reports not queued, saturating at FFFF
   0x088    ERR_QUEUE          COUNT       3:0    RO      0             Records in the queue, 0 to 8
   0x08C    ERR_POP            (any)       31:0   WO      0             Remove the head record
   0x090    ERR_CLEAR          OVERFLOW    16     WO      0             Clear ERR_QUEUE.OVERFLOW
   0x090    ERR_CLEAR          COUNTERS    6:0    WO      0             Clear ERR_COUNT of class c for each bit c
   0x0A0    ERR_HEAD_INFO      VALID       31     RO      0             The queue holds a record
   0x0A0    ERR_HEAD_INFO      SRC_VALID   30     RO      0             SRC holds an agent or an AXI ID
   0x0A0    ERR_HEAD_INFO      LOC_VALID   29     RO      0             SET and WAY name a filter way
   0x0A0    ERR_HEAD_INFO      SET         26:16  RO      0             Filter set
   0x0A0    ERR_HEAD_INFO      WAY         11:8   RO      0             Filter way
   0x0A0    ERR_HEAD_INFO      DETAIL      6:4    RO      0             Protocol error kind
   0x0A0    ERR_HEAD_INFO      CLASS       2:0    RO      0             Error class
   0x0A4    ERR_HEAD_ADDR_LO   ADDR        31:6   RO      0             Line address bits 31:6
   0x0A8    ERR_HEAD_ADDR_HI   ADDR        15:0   RO      0             Line address bits 47:32
   0x0AC    ERR_HEAD_CODE      SRC         23:16  RO      0             Agent or AXI ID
   0x0AC    ERR_HEAD_CODE      SYNDROME    7:0    RO      0             SECDED syndrome
   0x0C0    ERR_COUNT0 to 6    COUNT       15:0   RO      0             Reports of class c at 0x0C0 + 4c,
                                                                        saturating at FFFF
   0x100    QOS_MAP            CLASSv      31:0   RW      0             Class of QoS value v in bits 2v+1:2v
   0x110    QOS_PART0 to 3     LIMIT       21:16  RW      38            Limit L(c) of class c at 0x110 + 4c,
                                                                        1 to 56
   0x110    QOS_PART0 to 3     RESERVE     5:0    RW      0             Reserve R(c) of class c, at most LIMIT
   0x120    QOS_HELD           HELDc       29:0   RO      0             held(c) in bits 8c+5:8c, the other bits 0
   0x124    QOS_CTRL           CLEAR       8      WO      0             Write 1 to clear the four Retry counts
   0x124    QOS_CTRL           MEM_QOS     3:0    RW      0             ARQOS and AWQOS of recall trackers
   0x130    QOS_RETRY0 to 3    COUNT       15:0   RO      0             Retries of class c at 0x130 + 4c,
                                                                        saturating at FFFF
   =======  =================  ==========  =====  ======  ============  =============================================

The head record fields read as 0 while the queue is empty.

Error log
---------

Every error of section 13 is reported to the log with its class. The table
below gives the classes and the fields each record carries. A field not named
for a class reads as 0.

.. table:: Error classes

   =====  ==========  ==============================================  ===============================================
   Class  Name        Reported when                                   Record fields
   =====  ==========  ==============================================  ===============================================
   0      CORR        A filter pass finds a single-bit error          SET, WAY and SYNDROME of the lowest corrected
                                                                      way, ADDR the line of its corrected entry (tag
                                                                      zero when the way is empty)
   1      UNCORR      A filter pass finds an uncorrectable error      SET, WAY and SYNDROME of the lowest such way,
                      and fences the way                              ADDR with the set and slice bits only
   2      MEM_RD      A memory read returns an error response on      ADDR, SRC the RID
                      either beat, one report per read
   3      MEM_WR      A memory write returns an error response        ADDR, SRC the BID
   4      POISON      An agent sends a data message with poison       ADDR, SRC the agent
   5      PROTO       A protocol error of section 13                  DETAIL, ADDR, SRC the agent
   6      FENCE       A range walk or sweep leaves a fenced way in    SET and WAY of the lowest way left fenced, ADDR
                      a set it visits                                 with the set and slice bits only
   =====  ==========  ==============================================  ===============================================

The table below gives the DETAIL codes of class PROTO.

.. table:: Protocol error kinds

   ======  ==========  =============================================================
   DETAIL  Name        Error
   ======  ==========  =============================================================
   0       OPCODE      An opcode that is not valid on its channel
   1       SLICE       A request whose slice bits differ from ``slice_id``
   2       OWNER       ReadShared, ReadUnique or CleanUnique from the recorded owner
   3       STRAY       A response or data message that no tracker expects
   4       SENDER      A response or data message from an agent that the tracker
                       it names does not expect it from
   5       CREDIT      A request with ``credit`` set whose agent holds no unspent
                       grant of its class (section 10.2.4)
   ======  ==========  =============================================================

A filter pass reports at most one CORR and one UNCORR record, for the lowest
way of each kind, and every other way is still corrected or fenced. A poisoned
data message gives one record, made on its beat 0.

Each report adds one to the counter of its class and sets the class bit of
ERR_STATUS, whether or not the record is queued. The records enter a queue of
8 in the order the log receives them. Each source of reports has one holding
register. In every cycle the occupied holding register of the first source in
the order filter corrections, filter fences, memory, ingress, protocol
decisions, walk and credited requests moves its record to the queue, or drops
it when the queue is full. A report that finds its holding register still
occupied is dropped too, and every dropped record adds one to
ERR_QUEUE.OVERFLOW.

Software reads the head record through ERR_HEAD_INFO, ERR_HEAD_ADDR_LO,
ERR_HEAD_ADDR_HI and ERR_HEAD_CODE, and then writes ERR_POP to remove it. A
write to ERR_POP with the queue empty has no effect.

The ``irq`` output is a level. It is high while any bit of ERR_STATUS and the
same bit of ERR_ENABLE are both set, from one cycle after that state is
reached, and it falls one cycle after software clears the status bit or the
enable.

A write to ERR_STATUS, ERR_CLEAR or ERR_POP takes effect at the edge that ends
its access (section 16.1), and a report can reach the log in the last cycle of
that access. The report then sets its status bit even when the write clears
that bit. A counter or ERR_QUEUE.OVERFLOW that the write clears ends at 0,
without the report or the dropped record of that cycle. A record that moves
from its holding register in that cycle is dropped when the queue is full at
the start of the cycle, even if the write is to ERR_POP.

Range clean and sweep
---------------------

A write of WALK_CMD with RANGE set starts a clean-and-invalidate of the lines
from WALK_START to WALK_END, both included. A write with SWEEP set walks every
set and recalls every valid entry, which flushes the slice from the filter.
Only the lines homed in this slice are affected. WALK_STATUS.BUSY is set from
the write until the walk ends, when DONE is set. A command clears DONE,
FENCE_MET, CLEARED and WALK_RECALLS. CLEAR is ignored without SWEEP, and a
write with neither RANGE nor SWEEP has no effect. A range whose end is below
its start visits no set, leaves LINE_MODE clear and ends at once. The walk
takes WALK_START and WALK_END when its command is written, so a later write to
them changes only the next walk.

A walk visits its sets one at a time. A range that holds fewer than 2,048
lines of this slice visits only the set of each of those lines
(WALK_STATUS.LINE_MODE), and any other walk visits all 2,048 sets in order.
On a set, the walk issues passes through the filter pipeline. Each pass reads
the set and takes the lowest way that holds a line the walk must recall and
that the walk has not yet taken on this set, so each way is taken at most once
per visit. The line's recall then goes one of three ways:

* The line is not held by a tracker. A recall tracker is allocated, the pass
  writes the way as empty, and the recall tracker sends SnpInv to every holder
  and writes dirty data to memory, as for a filter victim.
* The line is held by a tracker. A recall tracker is allocated and placed in
  the line's wait list directly behind the line's head, whether or not the head
  has looked up, and ahead of every request already waiting. When it reaches
  the head, its pass looks the line up and, if the filter still holds it, moves
  the entry into the recall tracker and recalls it as above. Otherwise the
  recall ends with nothing to do.
* No recall tracker can be given to the walk, the line's head is being
  released in that cycle, or a request for the line is being allocated in that
  cycle. The pass is refused and the walk issues it again at once. A pass
  refused for want of a recall tracker takes the walk's ticket in the recall
  queue (section 10.1).

A pass that finds no way left to take finishes the set. A walk therefore stays
on a set until every entry that it must recall has been recalled or has a
recall queued, and never replays a recall behind a line that agents request
continuously. The walk ends when it has finished its last set, every recall
tracker that it allocated has been released, and every write that was in the
write buffer at that moment has its write response. At DONE, every line of the
range that the filter held when the command was written has been recalled at
least once since the command: invalidated in every agent, with its dirty data
in memory. Only a line that agents requested again after its recall can be
cached at DONE.

Agent requests are served as usual during a walk, with no error and no Retry
due to the walk. A request to a line with a recall active or queued waits
behind it in the line's wait list, then misses and reads memory, which holds
the recalled data. A request to a line whose set the walk has not reached yet
is served as usual, and the walk recalls the line later. A line installed in a
set that the walk has finished stays cached at DONE, so software that needs the
whole range uncached at DONE must keep agents from requesting it during the
walk.

A way fenced by an uncorrectable error cannot be recalled, because its tag is
lost. When a range walk or a sweep visits a set that has a fenced way and
leaves it fenced, it sets WALK_STATUS.FENCE_MET and reports a FENCE record for
the set. A sweep started with CLEAR writes as empty every fenced way whose
stamp differs from FENCE_SEQ.CURRENT at its pass, sets CLEARED, and reports
FENCE only for the ways it leaves fenced.

Fences
------

A pass of any kind that finds an uncorrectable error reports UNCORR and
rewrites the way as a fence entry whose stamp is FENCE_SEQ.CURRENT. A fence
entry has the same effect as the uncorrectable way (section 13): it is never
hit or victimized, and misses in its set are poisoned. The entry stays until
reset or until a sweep with CLEAR clears it.

Software writes FLUSH_DONE only after every agent has written back and
invalidated every line of this slice. The write copies CURRENT into FLUSHED and
advances CURRENT by one. A sweep with CLEAR clears only fence entries stamped
with an older number, so a way fenced after the write, even by an upset
before the sweep reaches its set, stays fenced until the next FLUSH_DONE write
and clearing sweep, or until reset. Because the stamp is compared for
equality, a fence that outlives 65,536 FLUSH_DONE writes without a clearing
sweep may be kept, never cleared early.

A fence takes its stamp when a pass first finds the error, so an upset that
happened before the FLUSH_DONE write but was found after it also stays fenced.
A pass that finds the error in the last cycle of the FLUSH_DONE access stamps
the number from before the write, so the next sweep with CLEAR clears that
fence. To clear every fence, software runs a sweep, flushes the agents, writes
FLUSH_DONE and then runs a sweep with CLEAR.

ECC scrub
---------

While SCRUB_CTRL.ENABLE is set, the unit issues a scrub pass on set
SCRUB_STATUS.NEXT_SET every SCRUB_INTERVAL.CYCLES + 1 cycles, values below 16
acting as 16, and then advances NEXT_SET, wrapping from 2,047 to 0 and counting
a round. A scrub pass reads the set, writes the row back with every single-bit
error corrected, and fences every way with an uncorrectable error, reporting
both as for any pass. It changes no valid entry. The interval is counted from
the cycle in which the previous pass took its slot, so a scrub pass that waits
for its slot delays the next one, and clearing ENABLE stops the passes without
resetting NEXT_SET. A write to SCRUB_INTERVAL applies to the interval in
progress. The next pass is offered CYCLES + 1 cycles after the previous one
took its slot, counted with the new value, or in the second cycle after the
write's edge when that cycle has already passed. Clearing ENABLE drops a pass
that has not taken its slot, and setting it starts a new interval, whose pass
is offered CYCLES + 1 cycles after the edge that set ENABLE.

Pipeline slots and duration
---------------------------

Walk and scrub passes share one pipeline source, which has the lowest
priority. The source offers one pass until that pass takes a slot, and then
turns to a ready pass of the other kind, so when both kinds are ready they take
turns. Each pass counts the cycles in which it is ready without a slot, whether
or not the source offers it. Once a pass has counted 15, it takes the slot of
the next cycle in which it is offered ahead of every other source, unless its
set is still in the pipeline. While agents offer a request in every cycle, each
kind of pass therefore takes at most one slot in 16, and an offered maintenance
pass gets a slot within 16 cycles of its set leaving the pipeline.

Each walk pass takes at most 40 cycles from the result of the previous one.
Both kinds count at the same time, so by 15 cycles after the walk pass is
issued, it and any scrub pass that takes its turn first have both counted 15.
Each takes its slot within 10 cycles of being offered with its count done, once
its set has left the pipeline and no write holds its bank. This gives up to 35
cycles from the walk pass's issue to its slot and five more to its result.
While no scrub pass is ready the walk pass takes its slot within 25 cycles, but
the bounds below use 40 cycles throughout. A refused pass is issued again at
once.

A walk takes its recall trackers from the pool that serves the victim recalls
and claims of agent misses, through the recall queue of section 10.1, where its
ticket waits in age order with theirs and has the same bound. A and L are the
lifetimes defined there.

The wait of a walk pass runs to a change of WALK_RECALLS.COUNT from the latest
earlier one of these: the write of WALK_CMD, the end of the filter
initialization, a change of WALK_PROGRESS.SET and a change of
WALK_RECALLS.COUNT. The first wait of a command written during the
initialization is therefore counted from the initialization's end. It is
counted only while the set that WALK_PROGRESS.SET names holds a way that the
walk must still take. With k the position of the walk's ticket in the recall
queue (section 10.1), the wait is at most

  81 + ceil(k / 8) x (A + L + 40) cycles

which is one walk pass (40 cycles) to the refusal that starts the ticket's
wait, the wait, one cycle for the gift and one more walk pass (40 cycles). A
pass that holds the walk's tracker holds the request port and the releases, so
it finds its line idle or with a head to queue behind, and it uses the tracker
or ends the ticket. The walk's ticket therefore never passes a tracker on, and
each wait of a walk pass holds at most one wait of the ticket. k is at most 57
plus the number of trackers that older tickets pass on during the wait.

A walk's duration is set by the turnover of the recall trackers. A walk that
visits V sets and recalls or queues R entries issues V + R passes, plus one
for each refusal. With B the longest write response time, a walk that leaves
the 8 reserved recall trackers to itself ends within

  40 (V + R) + L (R / 8 + 1) + A + B cycles

and, with victim recalls and claims competing for the recall trackers, within

  40 V + (81 + ceil(K / 8) x (A + L + 40)) R + A + L + B cycles

where K is the largest position of the walk's ticket in any of its waits.

A sweep over full sets has V = 2,048 and R up to 24,576.

Reset
-----

A reset returns every maintenance register to its reset value at edge 2 of
its assertion (section 2), empties the error log and its holding registers,
clears the counters and the sticky status, stops the scrub and abandons a walk
in progress without setting DONE. The registers of the QoS partition return to
the values that section 10.2 gives, which are those of a block with one
class. FENCE_SEQ returns to 0, and the filter
initialization (section 2) erases every fence entry. A walk command written
during the initialization is accepted, and its passes, like scrub passes, start
when the initialization ends.

I/O stash
=========

A write on the I/O port can place the line it writes in the cache of one
agent, its *target*, in state E. A core that consumes the data a device writes
then finds the line in its own cache instead of missing to memory. The stash is
a hint, which the home may drop and the target may decline. The write itself
is served as section 15.3 gives, with the same snoops, memory write, B
response and same-ID order, and the stash never makes its B response later.
The stash adds three things: a commit with the target as owner (section 7.3),
a StashData to the target once the write is visible, and a wait for the
target's StashAck, during which the line stays busy.

Stash requests
--------------

A write asks for a stash through ``io_awuser``, which is sampled with the
other AW fields at the AW handshake. The table below gives its fields.

.. table:: io_awuser fields

   ======  =========  =========  ==============================================
   Field   FM32 bits  LP64 bits  Meaning
   ======  =========  =========  ==============================================
   valid   5          6          The write asks for a stash
   target  4:0        5:0        Agent whose cache is to receive the line
   ======  =========  =========  ==============================================

A write whose ``valid`` bit is set is a stashing write unless its stash is
dropped at the AW handshake or at its lookup. It is dropped at the AW
handshake when STASH_CTRL.ENABLE is clear or when the burst is answered with
SLVERR (section 15.1). It is dropped at the lookup when the write misses in a
set with a fenced way (section 15.4), or misses and can take no way under the
rule of section 7.3. A write whose stash is dropped is an ordinary write in
every respect. Any agent may be named as the target, and ``target`` is
ignored when ``valid`` is clear.

ENABLE is sampled at each write's AW handshake. A handshake at the clock edge
that ends an APB write to STASH_CTRL uses the value from before that write,
because the write takes effect at that edge (section 16.1). A change of ENABLE
therefore applies only to writes whose AW handshake is later than the edge
that ends the APB write. Writes accepted earlier keep their decision, and
clearing ENABLE does not stop a stash in progress. Every write to STASH_CTRL
loads ENABLE from bit 0, so software that sets CLEAR writes bit 0 with the
ENABLE value it wants.

Delivery
--------

A stashing write is visible, as any write is, once every ack is in and its
line is in the write buffer (section 15.3). From that cycle its B response may
be sent and the next write with its ID may start its lookup, as for an
ordinary write, and the home sends StashData to the target. The order of the
B response, the StashData and the successor's lookup is free.

StashData is two beats, beat 0 then beat 1, read from the line that the
write's tracker holds in the data buffer. That line is the written line,
merged for a partial write. Memory holds the same line by then, so the copy is
clean and is sent in state E. The header carries the target in ``dst``, the
write's tracker in ``htid``, the line address with bits 5:0 zero in ``addr``
and E in ``state``. Its ``txn`` and ``poison`` fields are zero.

A partial write that merged into poisoned data sends no StashData. Its B
response is SLVERR (section 15.3), and its stash ends with a release pass, as
a declined stash does.

Answer and release
------------------

The target answers the StashData with one StashAck (rule 9 of section 8). A
``state`` of E accepts the stash, and any other value declines it. The home
takes a StashAck only under the sender check of section 13.1.

* An accepted stash ends the transaction. The committed entry, E with the
  target as owner, stands, and the tracker is released.
* A declined stash, and a poisoned one that sent no StashData, end with a
  *release pass*. The tracker issues a pass into the filter pipeline that
  writes as I the way it recorded at the lookup, and it is released after
  that write.

The release pass is the stashing write's second commit (section 6). It needs no
tracker and no way. The way it writes has been held for the write since the
lookup, so no other operation has taken it, and the pass writes no other way of
the row. It enters the pipeline with the priority of a request that leaves a
wait list, ahead of new requests, I/O operations and maintenance passes. Its
order against operations on other lines is free and changes no outcome. For a
poisoned stash, the order of the release pass and the B response is free. A
release pass that finds its way fenced by a double-bit error (section 13)
writes nothing, so the fence stays, and that transaction then has no second
commit.

The line stays busy from the stashing write's lookup to its release, and the
write's I/O slot stays in use until the release (section 15.6). Section 9.2
gives the outcome of operations that cross the stash on its line.

Outcomes and counts
-------------------

Every write whose ``valid`` bit is set at its AW handshake ends in the first
case of the table below that applies to it, and adds one to the count that the
table gives once its case is decided.

.. table:: Stash outcomes

   ======================================  ============  ==========================================  ==============
   Case                                    Decided at    Effect                                      Count
   ======================================  ============  ==========================================  ==============
   STASH_CTRL.ENABLE clear                 AW handshake  Ordinary write                              STASH_DROPPED
   Burst outside the accepted set (15.1)   AW handshake  SLVERR, no other effect                     STASH_DROPPED
   Miss in a set with a fenced way         Lookup        B SLVERR, no other effect (15.4)            STASH_DROPPED
   Miss with no empty way, and no recall   Lookup        Ordinary write, nothing committed           STASH_DROPPED
   tracker given to the pass at once
   (none free, or tickets waiting), or
   the snoop unit busy in that cycle
   Miss with no empty way, and every way   Lookup        Ordinary write, nothing committed           STASH_DROPPED
   held by a tracker or claimed
   Miss whose victim line the CAM search   Lookup        Ordinary write, nothing committed           STASH_DROPPED
   finds held
   Partial write merged into poisoned      Visibility    B SLVERR, no StashData, release pass        STASH_DROPPED
   data
   Target declines                         StashAck      Release pass                                STASH_DECLINED
   Target accepts                          StashAck      Target holds the line in E, entry stands    STASH_ACCEPTED
   ======================================  ============  ==========================================  ==============

The three counts are 16 bits wide and saturate at FFFF. A stash in progress is
in no count, and a StashAck that is dropped as a protocol error (section 13.1)
changes none. While no count has saturated or been cleared since reset and no
stash is in progress, the three counts therefore add up to the number of
writes that asked for a stash. A count is updated a few cycles after the event
that decides its case, by a delay that this specification does not fix. The
order of an update and an APB read in those cycles is free, so a read is exact
once every stashing write has ended and the block is idle.

A write of STASH_CTRL with CLEAR set clears the three counts at the edge that
ends its access. A case counted in the last cycle of that access is lost, and
its count ends at 0.

LP64
----

In LP64 ``target`` is 6 bits wide and names any of the 64 agents. A stashing
write invalidates as any I/O write does (section 14.3). On a coarse entry it
snoops every agent of every set group, the target included, and with all
eight group bits set it waits for 64 acks. Its committed entry, like every E
entry, is in pointer mode with a zero sharer field and the target in the
6-bit owner field, so a stash that hits a coarse entry returns it to pointer
mode.

Reset
-----

A reset ends every stash in progress with the other operations in flight, and
a StashData or StashAck in flight is lost. The agents are reset with the block
(section 2), so after the reset no agent keeps a stashed line or owes a
StashAck, and the filter initialization erases every entry, a committed stash
included. STASH_CTRL.ENABLE and the three counts return to 0, so no write
stashes after a reset until software sets ENABLE again. The APB port works
during the filter initialization, so ENABLE can be set before the first AW
handshake at edge 258 of the deassertion. That first write stashes when the
APB write that sets ENABLE ends at edge 257 or earlier.

Performance
===========

The figures below are the block's targets, each with the condition under which
it is measured.

.. table:: Performance targets

   +------------------------------------------+-------------+---------------------------------------------------------------+
   | Figure                                   | Target      | Condition                                                     |
   +==========================================+=============+===============================================================+
   | Header accepted to first snoop or        | 7 cycles    | Unloaded block, no competing traffic. The cycle in which the  |
   | memory read issued                       |             | request header is accepted is cycle 0                         |
   +------------------------------------------+-------------+---------------------------------------------------------------+
   | Completions on a line that a request     | 32          | All agents issue ReadUnique to one line for 20,000 cycles,    |
   | waits behind after its first Retry       |             | while traffic to other lines keeps the general trackers full. |
   |                                          |             | The figure counts the commits of the line's entry by other    |
   |                                          |             | transactions from the request's first Retry to the commit     |
   |                                          |             | that makes its agent the owner                                |
   +------------------------------------------+-------------+---------------------------------------------------------------+
   | AXI read data busy                       | 90%         | Streaming cold misses against a memory of 50-cycle latency,   |
   |                                          |             | with 36 to 56 misses outstanding                              |
   +------------------------------------------+-------------+---------------------------------------------------------------+
   | Clock                                    | 425 MHz     | ASAP7, slow corner                                            |
   +------------------------------------------+-------------+---------------------------------------------------------------+

Verification hooks
==================

The directory pipeline has a port ``commit`` (interface ``hk_commit_if``) that a
bound monitor can watch. It pulses ``valid`` for every write of an operation's
entry, with the line, the new entry and the tracker, and ``vic_valid`` with the
line and recall tracker of a victim that leaves the filter in the same write.
Two consecutive commits of the same entry for one line count as one. The
commit of a request's lookup comes no earlier than the fifth cycle after the
cycle in which its header was accepted at the inbound port. A walk
recall commits the recalled line with an entry of state I and the recall
tracker, in the pass that moves the entry into the tracker. A stashing write
commits its E entry with its own tracker at its lookup, and a release pass
commits the line with an entry of state I and the same tracker. Scrub passes,
corrections, fences and fence clears commit nothing.

The partition of section 10.2 runs over an interface ``hk_qos_if`` between the
maintenance unit and the trackers, whose view ``mon`` a bound monitor can
watch. It shows the map, reserves, limits and MEM_QOS as the registers hold
them, ``held`` of each class as registered at the start of the cycle, and a
pulse of ``retry_valid`` with the class in ``retry_cls`` in the cycle after the
home decides each Retry.

The filter's error injection works on the RAM model's rows. Set *s* is kept in
bank ``s[2:0]``, row ``s[10:3]``, and way *w* in way group ``w / 3`` of that
bank. The table below gives where way ``k = w mod 3`` and its fields sit in the
row, with the bits above the third way zero. In each way's word, bit 7 is the
overall parity, which makes the word's parity even, and bits 6 to 0 are the
Hamming check bits. Flipping any two bits of a word gives an uncorrectable
error. A fence entry is a valid code word with state 3, the stamp in tag bits
15:0, and every other entry bit zero.

.. table:: Filter row layout

   ================  ===============  ===============
   Field             FM32             LP64
   ================  ===============  ===============
   Way k in the row  74k+73 : 74k     72k+71 : 72k
   Unused row bits   255 : 222        255 : 216
   Entry             73 : 8           71 : 8
   Tag               73 : 47          71 : 45
   State             46 : 45          44 : 43
   Sharers           44 : 13          42 : 14
   Owner             12 : 8           13 : 8
   Overall parity    7                7
   Hamming bits      6 : 0            6 : 0
   ================  ===============  ===============

Field bits are given within the way's word. Bit *i* of the LP64 sharer field
(section 14.1) is bit 14 + *i* of the word, and bit *i* of the FM32 sharer
vector, agent *i*, is bit 13 + *i*.
