// ============================================================================
// hk_tracker_fv.sv  Formal harness of the trackers and Retry
// ============================================================================

module hk_tracker_fv
  import hk_pkg::*;
#(
    parameter int GRANT_WAIT_MAX = 20,
    parameter int HEAD_WAIT_MAX  = 2 * NUM_TRK + 4
) (
    input logic clk,

    // Requests
    input logic     req_valid,
    input logic     req_bad,
    input opcode_e  req_opcode,
    input agent_t   req_src,
    input logic     req_line_sel,
    input logic     req_credit,

    // Pipeline
    input logic       q_take,
    input logic       n_take,
    input logic       vic_line_sel,

    // Decisions
    input logic hold_valid,
    input tid_t hold_tid,
    input logic rc_valid,
    input logic cl_valid,
    input tid_t cl_tid,
    input logic wk_valid,
    input logic park_valid,
    input tid_t park_tid,
    input logic replay_valid,
    input tid_t replay_tid,
    input logic inst_valid,
    input tid_t inst_tid,
    input tid_t inst_aux,
    input logic rel_pass_valid,
    input tid_t rel_pass_tid,
    input logic rel0_valid,
    input tid_t rel0_tid,
    input logic rel1_valid,
    input tid_t rel1_tid,

    // I/O unit
    input logic       io_req_valid,
    input logic       io_line_sel,
    input logic [1:0] io_kind_sel,
    input logic       io_stash_sel,
    input logic       io_free_valid,
    input tid_t       io_free_tid,

    // Outbound responses
    input logic rsp_ready
);

  // ---- Reset ------------------------------------------------------------------
  // One reset cycle at the start, then none.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // ---- Interfaces -------------------------------------------------------------
  hk_req_if    req ();
  hk_lookup_if lookup ();
  hk_busy_if   busy ();
  hk_trk_if    trk ();
  hk_atom_if   atom ();
  hk_io_trk_if io ();
  hk_msg_if    rsp_out ();

  logic alloc_valid;
  tid_t alloc_tid;

  hk_tracker u_trk (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req.dst),
      .lookup     (lookup.trk),
      .busy       (busy.trk),
      .trk        (trk.trk),
      .atom       (atom.trk),
      .io         (io.trk),
      .rsp_out    (rsp_out.src),
      .alloc_valid(alloc_valid),
      .alloc_tid  (alloc_tid)
  );

  // ---- Stimulus -----------------------------------------------------------------
  // Two lines, named by a select bit. The recall, claim and walk lines are
  // the victim line the pipeline gave one cycle earlier. The transaction
  // identifier, the busy-way query and the ways are not part of these proofs.
  logic      vic_sel_q;
  line_t     vic_line_q;
  flit_hdr_t req_hdr;

  // Only the select bit is registered, so the upper line bits stay constant
  // and drop out of the model.
  always_ff @(posedge clk) vic_sel_q <= vic_line_sel;

  assign vic_line_q = line_t'(vic_sel_q);

  always_comb begin
    req_hdr         = '0;
    req_hdr.opcode  = req_opcode;
    req_hdr.src     = req_src;
    req_hdr.addr    = line_addr(line_t'(req_line_sel));
    req_hdr.credit  = req_credit;
  end

  assign req.valid = req_valid;
  assign req.hdr   = req_hdr;
  assign req.opnd  = '0;
  assign req.bad   = req_bad;

  assign lookup.q_take = q_take;
  assign lookup.n_take = n_take;

  assign busy.q_valid  = 1'b0;
  assign busy.q_set    = '0;
  assign busy.vic_line = line_t'(vic_line_sel);
  assign busy.q_req    = 1'b0;
  assign busy.q_walk   = 1'b0;
  assign busy.q_tid    = '0;

  assign trk.hold_valid   = hold_valid;
  assign trk.hold_tid     = hold_tid;
  assign trk.hold_set     = '0;
  assign trk.hold_way     = '0;
  assign trk.rc_valid     = rc_valid;
  assign trk.rc_line      = vic_line_q;
  assign trk.cl_valid     = cl_valid;
  assign trk.cl_tid       = cl_tid;
  assign trk.cl_set       = '0;
  assign trk.cl_way       = '0;
  assign trk.cl_line      = vic_line_q;
  assign trk.wk_valid     = wk_valid;
  assign trk.wk_line      = vic_line_q;
  assign trk.tk_need      = 1'b0;
  assign trk.tk_park      = 1'b0;
  assign trk.park_valid   = park_valid;
  assign trk.park_tid     = park_tid;
  assign trk.replay_valid = replay_valid;
  assign trk.replay_tid   = replay_tid;
  assign trk.inst_valid   = inst_valid;
  assign trk.inst_tid     = inst_tid;
  assign trk.inst_aux     = inst_aux;
  assign trk.rel_pass_valid = rel_pass_valid;
  assign trk.rel_pass_tid   = rel_pass_tid;
  assign trk.rel_valid[0] = rel0_valid;
  assign trk.rel_tid[0]   = rel0_tid;
  assign trk.rel_valid[1] = rel1_valid;
  assign trk.rel_tid[1]   = rel1_tid;

  // Ack counters are not part of these proofs.
  assign trk.ack_load_valid   = 1'b0;
  assign trk.ack_load_tid     = '0;
  assign trk.ack_cnt          = '0;
  assign trk.ack_dec_valid[0] = 1'b0;
  assign trk.ack_dec_tid[0]   = '0;
  assign trk.ack_dec_valid[1] = 1'b0;
  assign trk.ack_dec_tid[1]   = '0;

  assign io.req_valid  = io_req_valid;
  assign io.req_line   = line_t'(io_line_sel);
  assign io.req_opcode = (io_kind_sel == 2'd0) ? OP_IO_READ :
                         (io_kind_sel == 2'd1) ? OP_IO_FULL : OP_IO_PART;
  assign io.req_slot   = '0;
  assign io.req_stash  = '{valid: io_stash_sel && io_kind_sel != 2'd0, target: '0};
  assign io.free_valid = io_free_valid;
  assign io.free_tid   = io_free_tid;

  assign rsp_out.ready    = rsp_ready;
  assign rsp_out.done     = 1'b0;
  assign rsp_out.done_tid = '0;

  // ---- Reference --------------------------------------------------------------
  logic ok_alloc;
  logic ok_order;
  logic ok_head;
  logic ok_grant_order;
  logic env_req;
  logic env_decide;
  logic env_release;
  logic env_recall;
  logic env_io_free;

  hk_tracker_ref #(
      .HEAD_WAIT_MAX(HEAD_WAIT_MAX)
  ) u_ref (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid     (req.valid),
      .req_ready     (req.ready),
      .req_bad       (req.bad),
      .req_credit    (req.hdr.credit),
      .req_src       (req.hdr.src),
      .rsp_valid     (rsp_out.valid),
      .rsp_ready     (rsp_out.ready),
      .rsp_hdr       (rsp_out.hdr),
      .n_valid       (lookup.n_valid),
      .n_op          (lookup.n_op),
      .n_take        (lookup.n_take),
      .n_kill        (lookup.n_kill),
      .alloc_valid   (alloc_valid),
      .alloc_tid     (alloc_tid),
      .rc_valid      (trk.rc_valid),
      .rc_line       (trk.rc_line),
      .rc_ok         (trk.rc_ok),
      .rc_tid        (trk.rc_tid),
      .cl_valid      (trk.cl_valid),
      .cl_tid        (trk.cl_tid),
      .cl_line       (trk.cl_line),
      .cl_ok         (trk.cl_ok),
      .wk_valid      (trk.wk_valid),
      .wk_line       (trk.wk_line),
      .wk_ok         (trk.wk_ok),
      .wk_queued     (trk.wk_queued),
      .io_free_valid (io.free_valid),
      .io_free_tid   (io.free_tid),
      .q_valid       (lookup.q_valid),
      .q_op          (lookup.q_op),
      .q_take        (lookup.q_take),
      .hold_valid    (trk.hold_valid),
      .hold_tid      (trk.hold_tid),
      .replay_valid  (trk.replay_valid),
      .replay_tid    (trk.replay_tid),
      .park_valid    (trk.park_valid),
      .park_tid      (trk.park_tid),
      .inst_valid    (trk.inst_valid),
      .inst_tid      (trk.inst_tid),
      .inst_aux      (trk.inst_aux),
      .rel_pass_valid(trk.rel_pass_valid),
      .rel_pass_tid  (trk.rel_pass_tid),
      .rel_valid     (trk.rel_valid),
      .rel_tid       (trk.rel_tid),
      .ent_valid     (trk.ent_valid),
      .ent_line      (trk.ent_line),
      .ok_alloc      (ok_alloc),
      .ok_order      (ok_order),
      .ok_head       (ok_head),
      .ok_grant_order(ok_grant_order),
      .env_req       (env_req),
      .env_decide    (env_decide),
      .env_release   (env_release),
      .env_recall    (env_recall),
      .env_io_free   (env_io_free)
  );

  // ---- Environment ------------------------------------------------------------
  // Ingress holds a request until it is taken, the I/O unit holds its
  // operation until admitted, and the pipeline takes only what is offered.
  // The header and the I/O operation are built from the select inputs alone,
  // so holding those holds them.
  logic    req_wait_q;
  opcode_e req_opcode_q;
  agent_t  req_src_q;
  logic    req_line_q;
  logic    req_credit_q;
  logic    io_wait_q;
  logic    io_line_q;
  opcode_e io_opcode_q;
  logic    io_stash_q;

  always_ff @(posedge clk) begin
    req_wait_q   <= rst_n && req.valid && !req.ready;
    req_opcode_q <= req_opcode;
    req_src_q    <= req_src;
    req_line_q   <= req_line_sel;
    req_credit_q <= req_credit;
    io_wait_q    <= rst_n && io.req_valid && !io.admit;
    io_line_q    <= io_line_sel;
    io_opcode_q  <= io.req_opcode;
    io_stash_q   <= io.req_stash.valid;
  end

  m_req_hold :
  assume property (@(posedge clk)
    !req_wait_q || (req.valid && req_opcode == req_opcode_q && req_src == req_src_q
                    && req_line_sel == req_line_q && req_credit == req_credit_q));
  m_io_hold :
  assume property (@(posedge clk)
    !io_wait_q || (io.req_valid && io_line_sel == io_line_q && io.req_opcode == io_opcode_q
                   && io.req_stash.valid == io_stash_q));
  m_q_take :
  assume property (@(posedge clk) !lookup.q_take || lookup.q_valid);
  m_n_take :
  assume property (@(posedge clk) !lookup.n_take || (lookup.n_valid && !lookup.q_take));
  m_req :
  assume property (@(posedge clk) !rst_n || env_req);
  m_decide :
  assume property (@(posedge clk) !rst_n || env_decide);
  m_release :
  assume property (@(posedge clk) !rst_n || env_release);

  // The race unit asks for a release pass only for a stashing write, once it
  // has committed. The reference checks the rest of the pass obligation.
  m_rel_pass :
  assume property (@(posedge clk) !rst_n || !trk.rel_pass_valid
                   || trk.ent_stash[trk.rel_pass_tid].valid);
  m_recall :
  assume property (@(posedge clk) !rst_n || env_recall);
  m_io_free :
  assume property (@(posedge clk) !rst_n || env_io_free);

  // ---- Properties ---------------------------------------------------------------
  // Each task proves one group; the others stay assertions of the simulation.
  logic [TID_W:0] free_gen;
  int             free_rsv;

  always_comb begin
    free_gen = '0;
    free_rsv = 0;
    for (int i = 0; i < NUM_GEN_TRK; i++) begin
      if (!trk.ent_valid[i] && !u_trk.io_keep[i]) free_gen = free_gen + 1'b1;
    end
    for (int i = NUM_GEN_TRK; i < NUM_TRK; i++) if (!trk.ent_valid[i]) free_rsv++;
  end

  // The alloc task proves these properties. The other tasks take them as
  // given, which is sound because the alloc task proves them for every depth
  // under the same assumptions.
`ifdef FV_ALLOC
`define FV_ALLOC_CHECK assert
`elsif FV_ALLOC_GIVEN
`define FV_ALLOC_CHECK assume
`endif

`ifdef FV_ALLOC_CHECK
  p_alloc :
  `FV_ALLOC_CHECK property (@(posedge clk) !rst_n || ok_alloc);
  p_gen_free :
  `FV_ALLOC_CHECK property (@(posedge clk) !rst_n || u_trk.gen_free == free_gen);
  p_resv :
  `FV_ALLOC_CHECK property (@(posedge clk)
    !rst_n || u_trk.u_retry.resv_cnt <= u_trk.u_retry.gen_free);
  // No pass reaches the recall queue here, so it stays empty and its spare
  // count is the free reserved trackers.
  p_queue_idle :
  `FV_ALLOC_CHECK property (@(posedge clk)
    !rst_n || (u_trk.u_recall.tkt_v == '0 && !u_trk.u_recall.s5_held && !u_trk.u_recall.s5_asg
               && !u_trk.u_recall.s4_asg && !u_trk.u_recall.ev_v && !u_trk.u_recall.elig_any
               && u_trk.u_recall.tkt_asg == '0 && int'(u_trk.u_recall.spare) == free_rsv));
`undef FV_ALLOC_CHECK
`endif

`ifdef FV_GRANT_WAIT
  localparam int GW_W = $clog2(GRANT_WAIT_MAX + 2);

  logic [GW_W-1:0] grant_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || u_trk.u_retry.grant || u_trk.u_retry.fifo_empty) grant_wait <= '0;
    else if (u_trk.u_retry.unreserved && rsp_out.ready && int'(grant_wait) <= GRANT_WAIT_MAX)
      grant_wait <= grant_wait + 1'b1;
  end

  p_grant_wait :
  assert property (@(posedge clk) !rst_n || int'(grant_wait) <= GRANT_WAIT_MAX);

  // ---- Grant wait invariants ------------------------------------------------
  // Only a waiting I/O operation's turn holds the FIFO head for long. During
  // the turn every counted cycle also advances the I/O wait, except one
  // behind a pending request pulse, and each such pulse has spent a
  // reservation. A full response queue has just taken a grant. Outside a
  // turn the head is granted at the next counted cycle, so the wait stays
  // within a full I/O wait, the reservations and one cycle.
  localparam int IO_WAIT_LIMIT = 15;
  localparam int RSP_QUEUE_DEPTH = 4;
  localparam int GW_BOUND = IO_WAIT_LIMIT + NUM_GEN_TRK + 1;

  a_gw_pend :
  assert property (@(posedge clk)
    !rst_n || !u_trk.pend_v
    || (trk.ent_valid[u_trk.pend_tid] && int'(u_trk.pend_tid) < NUM_GEN_TRK));
  a_gw_turn :
  assert property (@(posedge clk) !rst_n || !u_trk.u_retry.io_turn || io_wait_q);
  a_gw_full :
  assert property (@(posedge clk)
    !rst_n || int'(u_trk.u_retry.rspq_count) < RSP_QUEUE_DEPTH || grant_wait == '0);
  a_gw_empty :
  assert property (@(posedge clk) !rst_n || !u_trk.u_retry.fifo_empty || grant_wait == '0);
  a_gw_io :
  assert property (@(posedge clk)
    !rst_n || !u_trk.u_retry.io_turn
    || int'(grant_wait) + int'(u_trk.u_retry.resv_cnt) + int'(u_trk.pend_v)
       <= int'(u_trk.io_wait) + NUM_GEN_TRK);
  a_gw_bound :
  assert property (@(posedge clk) !rst_n || int'(grant_wait) <= GW_BOUND);
`endif

`ifdef FV_GRANT_ORDER
  p_grant_order :
  assert property (@(posedge clk) !rst_n || ok_grant_order);
`endif

`ifdef FV_LIST_INV
  // ---- Wait-list invariants -----------------------------------------------
  // The trackers of a line form one chain in the reference's order: a tracker
  // has ahead of it only valid trackers of its line, of two such trackers one
  // is ahead of the other, the next link of a tracker names the tracker
  // directly behind it, and the tail has none behind it. A tracker waits
  // exactly when another is ahead of it, and the phases follow the
  // reference's states. A release pass is pending only on a valid tracker
  // without an install flag.
  localparam logic [2:0] PH_WAIT = 3'd0;
  localparam logic [2:0] PH_READY = 3'd1;
  localparam logic [2:0] PH_ISSUED = 3'd2;
  localparam logic [2:0] PH_ACTIVE = 3'd3;
  localparam logic [2:0] PH_PARKED = 3'd4;
  localparam logic [2:0] PH_INSTALL = 3'd5;
  localparam logic [2:0] ST_FREE = 3'd0;
  localparam logic [2:0] ST_WAIT = 3'd1;
  localparam logic [2:0] ST_PIPE = 3'd2;
  localparam logic [2:0] ST_ACTIVE = 3'd3;
  localparam logic [2:0] ST_PARKED = 3'd4;
  localparam logic [2:0] ST_CLAIM = 3'd5;

  logic inv_view;
  logic inv_chain;
  logic inv_link;
  logic inv_phase;
  logic inv_late;
  logic inv_issue;
  logic inv_pass;

  assign inv_pass = u_trk.pass_q == u_ref.pass_s && (u_ref.pass_s & ~u_ref.sv) == '0
                    && (u_ref.pass_s & u_ref.install) == '0;

  always_comb begin
    logic [2:0] ph;
    logic [2:0] st;
    logic       behind;

    inv_view  = u_trk.ent_v == u_ref.sv && u_trk.io_keep == u_ref.keep
                && u_trk.pend_v == u_ref.pend_v
                && (!u_trk.pend_v || u_trk.pend_tid == u_ref.pend_tid);
    inv_chain = 1'b1;
    inv_link  = 1'b1;
    inv_phase = 1'b1;
    inv_late  = 1'b1;

    for (int i = 0; i < NUM_TRK; i++) begin
      ph = 3'(u_trk.phase_q[i]);
      st = 3'(u_ref.st[i]);

      if (!u_ref.sv[i]) begin
        if (u_ref.ahead[i] != '0 || st != ST_FREE) inv_chain = 1'b0;
        if (u_trk.inst_q[i]) inv_late = 1'b0;
      end else begin
        if (u_trk.line_q[i] != u_ref.line_s[i] || st == ST_FREE) inv_view = 1'b0;
        if (u_ref.ahead[i][i] || (u_ref.ahead[i] & ~u_ref.sv) != '0) inv_chain = 1'b0;

        // Order within a line
        behind = 1'b0;
        for (int j = 0; j < NUM_TRK; j++) begin
          if (u_ref.sv[j] && j != i && u_ref.ahead[j][i]) behind = 1'b1;
          if (u_ref.ahead[i][j] && u_ref.line_s[j] != u_ref.line_s[i]) inv_chain = 1'b0;
          if (u_ref.sv[j] && j != i && u_ref.line_s[j] == u_ref.line_s[i]
              && u_ref.ahead[i][j] == u_ref.ahead[j][i])
            inv_chain = 1'b0;
          if (u_ref.ahead[i][j] && (u_ref.ahead[j] & ~u_ref.ahead[i]) != '0) inv_chain = 1'b0;
        end

        // Links
        if (u_trk.tail_q[i] == behind) inv_link = 1'b0;
        if (!u_trk.tail_q[i] && (!u_ref.sv[u_trk.next_q[i]]
            || u_ref.ahead[u_trk.next_q[i]] != (u_ref.ahead[i] | (tid_mask_t'(1) << i))))
          inv_link = 1'b0;

        // Phases
        if ((u_ref.ahead[i] != '0) != (ph == PH_WAIT)) inv_phase = 1'b0;
        if (u_ref.ahead[i] != '0 && st != ST_WAIT) inv_phase = 1'b0;
        if (ph == PH_READY && st != ST_WAIT && st != ST_PARKED) inv_phase = 1'b0;
        if ((ph == PH_ISSUED) != (st == ST_PIPE)) inv_phase = 1'b0;
        if ((ph == PH_ACTIVE) != (st == ST_ACTIVE)) inv_phase = 1'b0;
        if ((ph == PH_INSTALL) != (st == ST_CLAIM)) inv_phase = 1'b0;
        if (ph == PH_PARKED && st != ST_PARKED) inv_phase = 1'b0;
        if (ph > PH_INSTALL) inv_phase = 1'b0;

        // Install flags, written a cycle after the allocation
        if (u_trk.rec_late_m[i]) begin
          if (u_trk.rec_inst_q != u_ref.install[i] || ph == PH_READY) inv_late = 1'b0;
          if (u_trk.rec_inst_q && u_ref.ahead[i] == '0) inv_late = 1'b0;
        end else begin
          if (u_trk.inst_q[i] && !u_ref.install[i]) inv_late = 1'b0;
          if (u_ref.install[i] && st != ST_ACTIVE && !u_trk.inst_q[i]) inv_late = 1'b0;
        end
        if (u_ref.install[i] && u_trk.aux_q[i] != u_ref.aux_s[i]) inv_late = 1'b0;

        // Victim line compares of the previous cycle
        if (u_trk.new_late_m[i]) begin
          if (u_trk.new_same != (u_trk.line_q[i] == vic_line_q)) inv_late = 1'b0;
        end else if (u_trk.rec_late_m[i]) begin
          if (u_trk.rec_same != (u_trk.line_q[i] == vic_line_q)) inv_late = 1'b0;
        end else if (u_trk.vic_match_q[i] != (u_trk.line_q[i] == vic_line_q)) begin
          inv_late = 1'b0;
        end
      end
    end
    // Allocations of the previous cycle, as the trackers and the age matrix
    // hold them
    if ((u_trk.new_late_m & u_trk.rec_late_m) != '0) inv_late = 1'b0;
    if (((u_trk.new_late_m | u_trk.rec_late_m) & ~u_trk.ent_v) != '0) inv_late = 1'b0;
    if (u_trk.new_late_m != tid_bit(u_trk.u_issue.new_valid_q, u_trk.u_issue.new_tid_q))
      inv_late = 1'b0;
    if (u_trk.rec_late_m != tid_bit(u_trk.u_issue.rec_valid_q, u_trk.u_issue.rec_tid_q))
      inv_late = 1'b0;
  end

  // Offered and next trackers are ready, and the offer carries its tracker
  always_comb begin
    logic [TID_W-1:0] c;
    tid_mask_t        aged;

    c = u_trk.u_issue.cand_tid;
    inv_issue = 1'b1;
    if (u_trk.u_issue.cand_m != tid_bit(u_trk.u_issue.cand_valid, c)) inv_issue = 1'b0;
    if (u_trk.u_issue.next_m != tid_bit(u_trk.u_issue.next_valid, u_trk.u_issue.next_tid))
      inv_issue = 1'b0;
    if ((u_trk.u_issue.cand_m & u_trk.u_issue.next_m) != '0) inv_issue = 1'b0;
    if (((u_trk.u_issue.cand_m | u_trk.u_issue.next_m | u_trk.u_issue.pool_q)
         & ~u_trk.ready_m) != '0)
      inv_issue = 1'b0;

    // The age matrix orders the trackers allocated two or more cycles ago,
    // and only those are pooled.
    aged = u_trk.ent_v & ~u_trk.new_late_m & ~u_trk.rec_late_m;
    if ((u_trk.u_issue.pool_q & ~aged) != '0) inv_issue = 1'b0;
    for (int i = 0; i < NUM_TRK; i++) begin
      for (int j = 0; j < NUM_TRK; j++) begin
        if (aged[i] && aged[j]) begin
          if (i == j && u_trk.u_issue.older[i][j]) inv_issue = 1'b0;
          if (i != j && u_trk.u_issue.older[i][j] == u_trk.u_issue.older[j][i]) inv_issue = 1'b0;
          if (u_trk.u_issue.older[i][j] && ((u_trk.u_issue.older[j] & aged)
                                            & ~u_trk.u_issue.older[i]) != '0)
            inv_issue = 1'b0;
        end
      end
    end

    if (u_trk.u_issue.cand_valid) begin
      if (u_trk.q_op_q.tid != c || u_trk.q_op_q.line != u_trk.line_q[c]) inv_issue = 1'b0;
      if ((u_trk.q_op_q.kind == LK_INSTALL) != u_trk.inst_q[c]) inv_issue = 1'b0;
      if ((u_trk.q_op_q.kind == LK_RELEASE) != u_trk.pass_q[c]) inv_issue = 1'b0;
      if (u_trk.inst_q[c] && u_trk.q_op_q.aux_tid != u_trk.aux_q[c]) inv_issue = 1'b0;
    end
  end

  a_inv_list :
  assert property (@(posedge clk)
    !rst_n || (inv_view && inv_chain && inv_link && inv_phase && inv_late && inv_issue
               && inv_pass));
`endif

`ifdef FV_GRANT_QUEUE
  // ---- Grant queue invariants -----------------------------------------------
  // The reference queue of unanswered Retries is the grants waiting in the
  // response queue, oldest first, followed by the grant FIFO. Each agent's
  // retried requests are its queued Retries and its unspent grants.
  localparam int GQ_DEPTH = NUM_AGENTS * MAX_AGENT_REQ;
  localparam int GQ_W = $clog2(GQ_DEPTH);
  localparam int RQ_DEPTH = 4;
  localparam int RQ_W = $clog2(RQ_DEPTH);

  logic [GQ_W:0] rq_grants;
  logic          gq_match;
  logic          gq_agents;

  always_comb begin
    logic [GQ_W:0] queued;
    logic [RQ_W-1:0] slot;
    logic [GQ_W-1:0] pos;

    rq_grants = '0;
    gq_match  = 1'b1;
    for (int k = 0; k < RQ_DEPTH; k++) begin
      slot = u_trk.u_retry.rspq_rd + RQ_W'(k);
      pos  = u_ref.gq_rd + GQ_W'(rq_grants);
      if (k < int'(u_trk.u_retry.rspq_count)
          && u_trk.u_retry.rspq_mem[slot].opcode == OP_CREDIT_GRANT) begin
        if (u_trk.u_retry.rspq_mem[slot].dst != u_ref.gq[pos]) gq_match = 1'b0;
        rq_grants = rq_grants + 1'b1;
      end
    end
    for (int j = 0; j < GQ_DEPTH; j++) begin
      pos = u_ref.gq_rd + GQ_W'(rq_grants) + GQ_W'(j);
      if (j < int'(u_trk.u_retry.fifo_count)
          && u_trk.u_retry.fifo_mem[u_trk.u_retry.fifo_rd + GQ_W'(j)] != u_ref.gq[pos])
        gq_match = 1'b0;
    end

    gq_agents = 1'b1;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      queued = '0;
      for (int j = 0; j < GQ_DEPTH; j++) begin
        pos = u_ref.gq_rd + GQ_W'(j);
        if (j < int'(u_ref.gq_count) && u_ref.gq[pos] == agent_t'(a)) queued = queued + 1'b1;
      end
      if (int'(u_ref.retried[a]) != int'(queued) + int'(u_ref.unspent[a])) gq_agents = 1'b0;
      if (int'(u_ref.retried[a]) > MAX_AGENT_REQ) gq_agents = 1'b0;
    end
  end

  a_gq_ptr :
  assert property (@(posedge clk)
    !rst_n || (u_ref.gq_wr == u_ref.gq_rd + GQ_W'(u_ref.gq_count)
               && int'(u_ref.gq_count) <= GQ_DEPTH));
  a_fifo_ptr :
  assert property (@(posedge clk)
    !rst_n || (u_trk.u_retry.fifo_wr == u_trk.u_retry.fifo_rd + GQ_W'(u_trk.u_retry.fifo_count)
               && int'(u_trk.u_retry.fifo_count) <= GQ_DEPTH));
  a_rspq_ptr :
  assert property (@(posedge clk)
    !rst_n || (u_trk.u_retry.rspq_wr == u_trk.u_retry.rspq_rd + RQ_W'(u_trk.u_retry.rspq_count)
               && int'(u_trk.u_retry.rspq_count) <= RQ_DEPTH));
  a_gq_count :
  assert property (@(posedge clk)
    !rst_n || int'(u_ref.gq_count) == int'(u_trk.u_retry.fifo_count) + int'(rq_grants));
  a_gq_match :
  assert property (@(posedge clk) !rst_n || gq_match);
  a_gq_agents :
  assert property (@(posedge clk) !rst_n || gq_agents);
`endif

`ifdef FV_ORDER
  p_order :
  assert property (@(posedge clk) !rst_n || ok_order);
`endif

`ifdef FV_HEAD
  p_head :
  assert property (@(posedge clk) !rst_n || ok_head);

  // ---- Issue wait -------------------------------------------------------------
  // The issue task proves of hk_tracker_issue alone that a ready tracker is
  // taken within HEAD_WAIT_MAX moving offers, given the obligations of the
  // trackers. Here the obligations are proved, the bound is taken as given,
  // and a waiting head is shown to be a ready tracker. The bound at a cycle
  // depends only on earlier cycles, in which the obligations hold.
  tid_mask_t is_valid;
  logic      is_ok;
  logic      is_late;
  logic      is_pass_late;
  logic      is_below;

  hk_tracker_issue_env #(
      .HEAD_WAIT_MAX(HEAD_WAIT_MAX)
  ) u_issue_env (
      .clk      (clk),
      .rst_n    (rst_n),
      .ready    (u_trk.ready_m),
      .rel_m    (u_trk.rel_m),
      .new_valid(u_trk.req_alloc),
      .new_tid  (u_trk.gen_lo),
      .rec_valid(u_trk.rec_alloc),
      .rec_tid  (u_trk.rec_tid),
      .take     (u_trk.q_fire),
      .cand_tid (u_trk.cand_tid),
      .cand_load(u_trk.cand_load),
      .valid    (is_valid),
      .obl_ok   (is_ok),
      .wait_late(is_late),
      .pass_late(is_pass_late)
  );

  always_comb begin
    is_below = 1'b1;
    for (int i = 0; i < NUM_TRK; i++) begin
      if (u_ref.hcnt[i] > u_issue_env.wait_cnt[i]) is_below = 1'b0;
    end
  end

  g_issue_wait :
  assume property (@(posedge clk) !rst_n || !is_late);

  a_issue_env :
  assert property (@(posedge clk) !rst_n || (is_ok && is_valid == u_trk.ent_v && is_below));
`endif

endmodule
