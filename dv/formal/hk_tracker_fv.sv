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
    input cls_t     req_cls,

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
    input logic               io_req_valid,
    input logic               io_line_sel,
    input logic [        1:0] io_kind_sel,
    input logic               io_stash_sel,
    input cls_t               io_cls,
    input logic [NUM_CLS-1:0] io_want,
    input logic               io_free_valid,
    input tid_t               io_free_tid,

    // Outbound responses
    input logic rsp_ready,

    // QoS registers
    input logic     qos_wr,
    input cls_t     qos_wr_cls,
    input trk_cnt_t qos_wr_reserve,
    input trk_cnt_t qos_wr_limit,
    input qos_map_t qos_map,
    input qos_t     qos_mem,

    // Watched Retry
    input logic watch_sel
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
  hk_qos_if    qos_bus ();
  hk_err_if    err_bus ();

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
      .qos        (qos_bus.trk),
      .rsp_out    (rsp_out.src),
      .err        (err_bus.src),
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
    req_hdr.cls     = req_cls;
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
  assign io.req_qos    = '0;
  assign io.req_cls    = io_cls;
  assign io.free_valid = io_free_valid;
  assign io.free_tid   = io_free_tid;

  always_comb begin
    for (int c = 0; c < NUM_CLS; c++) io.cls_wait[c] = io_want[c];
  end

  assign rsp_out.ready    = rsp_ready;
  assign rsp_out.done     = 1'b0;
  assign rsp_out.done_tid = '0;

  // ---- QoS registers ----------------------------------------------------------
  // Reset values, then any write the register block accepts, one class at a
  // time and in any cycle. The map and the memory QoS value are free.
  trk_cnt_t reserve_q[NUM_CLS];
  trk_cnt_t limit_q  [NUM_CLS];
  logic     qos_wr_ok;

  always_comb begin
    int sum;
    sum = int'(qos_wr_reserve);
    for (int c = 0; c < NUM_CLS; c++) if (cls_t'(c) != qos_wr_cls) sum += int'(reserve_q[c]);
`ifdef FV_QOS_RESET
    qos_wr_ok = 1'b0;
`else
    qos_wr_ok = qos_wr && int'(qos_wr_cls) < NUM_CLS && qos_wr_limit != '0
                && qos_wr_reserve <= qos_wr_limit && int'(qos_wr_limit) <= NUM_GEN_TRK
                && sum <= RESERVE_SUM_MAX;
`endif
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLS; c++) begin
      if (!rst_n) begin
        reserve_q[c] <= '0;
        limit_q[c]   <= trk_cnt_t'(NUM_GEN_TRK);
      end else if (qos_wr_ok && qos_wr_cls == cls_t'(c)) begin
        reserve_q[c] <= qos_wr_reserve;
        limit_q[c]   <= qos_wr_limit;
      end
    end
  end

  assign qos_bus.map     = qos_map;
  assign qos_bus.mem_qos = qos_mem;
  always_comb begin
    for (int c = 0; c < NUM_CLS; c++) begin
      qos_bus.reserve[c] = reserve_q[c];
      qos_bus.limit[c]   = limit_q[c];
    end
  end

  // The error report and the Retry pulse are observed only
  logic unused_obs;
  assign unused_obs = ^{err_bus.valid, err_bus.rec, qos_bus.retry_valid, qos_bus.retry_cls};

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
      .req_cls       (req.hdr.cls),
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
  // operation until admitted or until its class loses shared_ok, and the
  // pipeline takes only what is offered.
  // The header and the I/O operation are built from the select inputs alone,
  // so holding those holds them.
  logic    req_wait_q;
  opcode_e req_opcode_q;
  agent_t  req_src_q;
  logic    req_line_q;
  logic    req_credit_q;
  cls_t    req_cls_q;
  logic    io_wait_q;
  cls_t    io_cls_q;
  logic    io_line_q;
  opcode_e io_opcode_q;
  logic    io_stash_q;

  always_ff @(posedge clk) begin
    req_wait_q   <= rst_n && req.valid && !req.ready;
    req_opcode_q <= req_opcode;
    req_src_q    <= req_src;
    req_line_q   <= req_line_sel;
    req_credit_q <= req_credit;
    req_cls_q    <= req_cls;
    io_cls_q     <= io_cls;
    io_wait_q    <= rst_n && io.req_valid && !io.admit;
    io_line_q    <= io_line_sel;
    io_opcode_q  <= io.req_opcode;
    io_stash_q   <= io.req_stash.valid;
  end

  m_req_hold :
  assume property (@(posedge clk)
    !req_wait_q || (req.valid && req_opcode == req_opcode_q && req_src == req_src_q
                    && req_line_sel == req_line_q && req_credit == req_credit_q
                    && req_cls == req_cls_q));
  m_io_hold :
  assume property (@(posedge clk)
    !io_wait_q || !io.cls_ok[io_cls_q]
    || (io.req_valid && io_line_sel == io_line_q && io.req_opcode == io_opcode_q
        && io.req_stash.valid == io_stash_q && io_cls == io_cls_q));
  m_cls :
  assume property (@(posedge clk) int'(req_cls) < NUM_CLS && int'(io_cls) < NUM_CLS);

  // The I/O unit's wait flags are free, but an offered operation's class
  // always shows a wait.
  m_io_want :
  assume property (@(posedge clk) !rst_n || !io.req_valid || io_want[io_cls]);

  m_q_take :
  assume property (@(posedge clk) !lookup.q_take || lookup.q_valid);
  m_n_take :
  assume property (@(posedge clk) !lookup.n_take || (lookup.n_valid && !lookup.q_take));
`ifndef FV_PART
  m_req :
  assume property (@(posedge clk) !rst_n || env_req);
`endif
`ifndef FV_PART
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

  // The I/O unit offers only an operation whose class may take a tracker. A
  // wait flag of a class that may take one is followed by an offer in the
  // next cycle, unless an operation is admitted in this cycle or some class
  // loses shared_ok.
  logic io_flag_q;
  logic cls_ok_q[NUM_CLS];
  logic cls_kept;

  always_ff @(posedge clk) begin
    io_flag_q <= 1'b0;
    for (int c = 0; c < NUM_CLS; c++) begin
      if (rst_n && io_want[c] && io.cls_ok[c] && !io.admit) io_flag_q <= 1'b1;
      cls_ok_q[c] <= io.cls_ok[c];
    end
  end

  always_comb begin
    cls_kept = 1'b1;
    for (int c = 0; c < NUM_CLS; c++) if (cls_ok_q[c] && !io.cls_ok[c]) cls_kept = 1'b0;
  end

  m_io_offer :
  assume property (@(posedge clk) !rst_n || !io_flag_q || !cls_kept || io.req_valid);
  m_io_cls_ok :
  assume property (@(posedge clk) !rst_n || !io.req_valid || io.cls_ok[io_cls]);
`else
  // The partition depends on when trackers are taken and freed, not on the
  // wait lists or the pipeline's decisions. So the pipeline decides nothing,
  // and any valid tracker may be released in any cycle, which covers every
  // order the wait lists allow.
  logic part_rel_ok;
  logic part_free_ok;

  always_comb begin
    part_rel_ok  = !(trk.rel_valid[0] && trk.rel_valid[1] && trk.rel_tid[0] == trk.rel_tid[1]);
    part_free_ok = 1'b1;
    for (int i = 0; i < NUM_TRK; i++) begin
      for (int k = 0; k < 2; k++) begin
        if (trk.rel_valid[k] && trk.rel_tid[k] == tid_t'(i) && !trk.ent_valid[i])
          part_rel_ok = 1'b0;
      end
      if (io.free_valid && io.free_tid == tid_t'(i) && (!u_trk.io_keep[i] || trk.ent_valid[i]))
        part_free_ok = 1'b0;
    end
  end

  m_part_decide :
  assume property (@(posedge clk)
    !trk.hold_valid && !trk.replay_valid && !trk.park_valid && !trk.inst_valid
    && !trk.rel_pass_valid);
  m_part_release :
  assume property (@(posedge clk) !rst_n || part_rel_ok);
  m_part_recall :
  assume property (@(posedge clk) 2'(rc_valid) + 2'(cl_valid) + 2'(wk_valid) <= 2'd1);
  m_part_io_free :
  assume property (@(posedge clk) !rst_n || part_free_ok);
`endif

  // ---- Properties ---------------------------------------------------------------
  // Each task proves one group; the others stay assertions of the simulation.
  logic [TID_W:0] free_gen;
  int             free_rsv;
  logic [TID_W:0] promised_sum;

  always_comb begin
    free_gen = '0;
    free_rsv = 0;
    for (int i = 0; i < NUM_GEN_TRK; i++) begin
      if (!trk.ent_valid[i] && !u_trk.io_keep[i]) free_gen = free_gen + 1'b1;
    end
    for (int i = NUM_GEN_TRK; i < NUM_TRK; i++) if (!trk.ent_valid[i]) free_rsv++;
    promised_sum = '0;
    for (int c = 0; c < NUM_CLS; c++) promised_sum = promised_sum + u_trk.u_retry.promised[c];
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
  p_promised :
  `FV_ALLOC_CHECK property (@(posedge clk) !rst_n || promised_sum <= free_gen);
  // No pass reaches the recall queue here, so it stays empty and its spare
  // count is the free reserved trackers.
  p_queue_idle :
  `FV_ALLOC_CHECK property (@(posedge clk)
    !rst_n || (u_trk.u_recall.tkt_v == '0 && !u_trk.u_recall.s5_held && !u_trk.u_recall.s5_asg
               && !u_trk.u_recall.s4_asg && !u_trk.u_recall.ev_v && !u_trk.u_recall.elig_any
               && u_trk.u_recall.tkt_asg == '0 && int'(u_trk.u_recall.spare) == free_rsv));

  // ---- Allocation invariants ------------------------------------------------
  // The trackers, I/O keeps and pending request pulse equal the reference's.
  // Every registered permission leaves what it allows free and unpromised:
  // a class that is eligible or may allocate sees a free unpromised tracker,
  // the shared flags see one or two, and no class allocates while one is
  // eligible. The unspent grants of a class add up to its promised count.
  logic inv_alloc_view;
  logic inv_alloc_perm;

  always_comb begin
    int   unpromised;
    int   unspent_sum;
    logic elig_or;

    inv_alloc_view = u_trk.ent_v == u_ref.sv && u_trk.io_keep == u_ref.keep
                     && (u_trk.io_keep & ~GEN_TRK_MASK) == '0
                     && u_trk.pend_v == u_ref.pend_v
                     && (!u_trk.pend_v || u_trk.pend_tid == u_ref.pend_tid);
    for (int i = 0; i < NUM_TRK; i++) begin
      if (u_ref.sv[i] && u_trk.line_q[i] != u_ref.line_s[i]) inv_alloc_view = 1'b0;
    end

    unpromised = int'(u_trk.gen_free);
    for (int c = 0; c < NUM_CLS; c++) unpromised -= int'(u_trk.u_retry.promised[c]);
    inv_alloc_perm = unpromised >= 0;
    elig_or        = 1'b0;
    if (u_trk.u_retry.shared_gt0 && unpromised < 1) inv_alloc_perm = 1'b0;
    if (u_trk.u_retry.shared_gt1 && unpromised < 2) inv_alloc_perm = 1'b0;
    for (int c = 0; c < NUM_CLS; c++) begin
      if ((u_trk.u_retry.elig[c] || u_trk.u_retry.alloc_ok[c]) && unpromised < 1)
        inv_alloc_perm = 1'b0;
      if (u_trk.u_retry.shared_ok[c] && !u_trk.u_retry.shared_gt0) inv_alloc_perm = 1'b0;
      if (u_trk.u_retry.alloc_ok[c] && u_trk.u_retry.elig_any) inv_alloc_perm = 1'b0;
      elig_or = elig_or | u_trk.u_retry.elig[c];
      unspent_sum = 0;
      for (int a = 0; a < NUM_AGENTS; a++) unspent_sum += int'(u_trk.u_retry.unspent[a][c]);
      if (unspent_sum != int'(u_trk.u_retry.promised[c])) inv_alloc_perm = 1'b0;
    end
    if (u_trk.u_retry.elig_any != elig_or) inv_alloc_perm = 1'b0;
  end

  a_alloc_stages :
  `FV_ALLOC_CHECK property (@(posedge clk)
    !rst_n || (!u_trk.u_recall.s3_v && !u_trk.u_recall.s4_v && !u_trk.u_recall.s4_held
               && !u_trk.u_recall.s5_v));
  a_alloc_view :
  `FV_ALLOC_CHECK property (@(posedge clk) !rst_n || inv_alloc_view);
  a_alloc_perm :
  `FV_ALLOC_CHECK property (@(posedge clk) !rst_n || inv_alloc_perm);
`undef FV_ALLOC_CHECK
`endif

`ifdef FV_GRANT_WAIT
  // Cycles in which a queue head may take a free unpromised tracker and the
  // response channel is ready, since the last grant or the last cycle with
  // every grant queue empty.
  localparam int GW_W = $clog2(GRANT_WAIT_MAX + 2);

  logic [GW_W-1:0] grant_wait;
  logic            gw_queued;

  always_comb begin
    gw_queued = 1'b0;
    for (int c = 0; c < NUM_CLS; c++) if (u_trk.u_retry.queued[c] != '0) gw_queued = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || u_trk.u_retry.grant || !gw_queued) grant_wait <= '0;
    else if (u_trk.u_retry.elig_any && rsp_out.ready && int'(grant_wait) <= GRANT_WAIT_MAX)
      grant_wait <= grant_wait + 1'b1;
  end

  p_grant_wait :
  assert property (@(posedge clk) !rst_n || int'(grant_wait) <= GRANT_WAIT_MAX);
`endif

`ifdef FV_GRANT_ORDER
  p_grant_order :
  assert property (@(posedge clk) !rst_n || ok_grant_order);
`endif

`ifdef FV_GRANT_QUEUE
  // ---- Grant queue invariants -----------------------------------------------
  // For each class, the reference queue of unanswered Retries is the grants
  // of that class waiting in the response queue, oldest first, followed by
  // the grant queue's entries of that class in index order. The grant queue
  // fills from entry 0, holds only the two classes, and its count and
  // eligibility per class match its entries. Each agent's retried requests
  // are its queued Retries plus its unspent grants.
  localparam int GQ_DEPTH = NUM_AGENTS * MAX_AGENT_REQ;
  localparam int GQ_W = $clog2(GQ_DEPTH);
  localparam int RQ_DEPTH = 4;
  localparam int RQ_W = $clog2(RQ_DEPTH);

  logic [GQ_W:0] rq_grants[NUM_CLS];
  logic [GQ_W:0] hq_count [NUM_CLS];
  logic          gq_match;
  logic          gq_shape;
  logic          gq_agents;

  always_comb begin
    logic [RQ_W-1:0] slot;
    logic [GQ_W-1:0] pos;
    logic [GQ_W:0]   queued;
    logic            elig_or;

    gq_match = 1'b1;
    gq_shape = 1'b1;
    elig_or  = 1'b0;
    for (int c = 0; c < NUM_CLS; c++) elig_or = elig_or | u_trk.u_retry.elig[c];
    if (u_trk.u_retry.elig_any != elig_or) gq_shape = 1'b0;
    for (int c = 0; c < NUM_CLS; c++) begin
      rq_grants[c] = '0;
      hq_count[c]  = '0;
    end

    for (int k = 0; k < RQ_DEPTH; k++) begin
      slot = u_trk.u_retry.rspq_rd + RQ_W'(k);
      if (k < int'(u_trk.u_retry.rspq_count)
          && u_trk.u_retry.rspq_mem[slot].opcode == OP_CREDIT_GRANT) begin
        if (int'(u_trk.u_retry.rspq_mem[slot].cls) >= NUM_CLS) gq_match = 1'b0;
        for (int c = 0; c < NUM_CLS; c++) begin
          if (u_trk.u_retry.rspq_mem[slot].cls == cls_t'(c)) begin
            pos = u_ref.gq_rd[c] + GQ_W'(rq_grants[c]);
            if (u_trk.u_retry.rspq_mem[slot].dst != u_ref.gq[c][pos]) gq_match = 1'b0;
            rq_grants[c] = rq_grants[c] + 1'b1;
          end
        end
      end
    end

    if ((u_trk.u_retry.u_queue.ent_v & (u_trk.u_retry.u_queue.ent_v + 1'b1)) != '0)
      gq_shape = 1'b0;
    for (int j = 0; j < GQ_DEPTH; j++) begin
      if (u_trk.u_retry.u_queue.ent_v[j]) begin
        if (int'(u_trk.u_retry.u_queue.ent_cls[j]) >= NUM_CLS) gq_shape = 1'b0;
        for (int c = 0; c < NUM_CLS; c++) begin
          if (u_trk.u_retry.u_queue.ent_cls[j] == cls_t'(c)) begin
            pos = u_ref.gq_rd[c] + GQ_W'(rq_grants[c]) + GQ_W'(hq_count[c]);
            if (u_trk.u_retry.u_queue.ent_src[j] != u_ref.gq[c][pos]) gq_match = 1'b0;
            hq_count[c] = hq_count[c] + 1'b1;
          end
        end
      end
    end

    for (int c = 0; c < NUM_CLS; c++) begin
      if (int'(u_ref.gq_count[c]) != int'(rq_grants[c]) + int'(hq_count[c])) gq_match = 1'b0;
      if (int'(u_trk.u_retry.queued[c]) != int'(hq_count[c])) gq_shape = 1'b0;
      if (u_trk.u_retry.elig[c] && hq_count[c] == '0) gq_shape = 1'b0;
      if (u_trk.u_retry.alloc_ok[c] && u_trk.u_retry.elig_any) gq_shape = 1'b0;
      if (u_ref.gq_wr[c] != u_ref.gq_rd[c] + GQ_W'(u_ref.gq_count[c])) gq_shape = 1'b0;
      if (int'(u_ref.gq_count[c]) > GQ_DEPTH) gq_shape = 1'b0;
    end
    if (u_trk.u_retry.rspq_wr != u_trk.u_retry.rspq_rd + RQ_W'(u_trk.u_retry.rspq_count)
        || int'(u_trk.u_retry.rspq_count) > RQ_DEPTH)
      gq_shape = 1'b0;

    gq_agents = 1'b1;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      queued = '0;
      for (int c = 0; c < NUM_CLS; c++) begin
        for (int j = 0; j < GQ_DEPTH; j++) begin
          pos = u_ref.gq_rd[c] + GQ_W'(j);
          if (j < int'(u_ref.gq_count[c]) && u_ref.gq[c][pos] == agent_t'(a))
            queued = queued + 1'b1;
        end
      end
      if (int'(u_ref.retried[a]) != int'(queued) + int'(u_ref.unspent[a])) gq_agents = 1'b0;
      if (int'(u_ref.retried[a]) > MAX_AGENT_REQ) gq_agents = 1'b0;
    end
  end

  a_gq_shape :
  assert property (@(posedge clk) !rst_n || gq_shape);
  a_gq_match :
  assert property (@(posedge clk) !rst_n || gq_match);
  a_gq_agents :
  assert property (@(posedge clk) !rst_n || gq_agents);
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

`ifdef FV_PART
  // ---- Partition reference ------------------------------------------------------
  // The counts of the partition rebuilt from the tracker entries and the port
  // events: the kind and class of each general tracker as taken at its
  // allocation, the unspent grants of each agent and class, and the grant
  // queues of each class in Retry order. Each entry keeps, for every other
  // class, how many of that class's entries are older than it.
  localparam int PQ_DEPTH = NUM_AGENTS * MAX_AGENT_REQ;
  localparam int PQ_W = $clog2(PQ_DEPTH);
  localparam int RSP_DEPTH = 4;

  typedef logic [PQ_W:0] pq_cnt_t;
  typedef logic [TID_W+2:0] psum_t;

  logic        rec_ev;
  logic        rec_gen_ev;
  logic        admit_ev;
  logic        req_fire_ev;
  logic        retry_ev;
  logic        answer_ev;
  logic        spend_ev;
  logic        grant_ev;
  agent_t      grant_src;
  cls_t        grant_cls;

  assign rec_ev      = trk.rc_ok | trk.cl_ok | trk.wk_ok;
  assign rec_gen_ev  = rec_ev && int'(trk.rc_tid) < NUM_GEN_TRK;
  assign req_fire_ev = req.valid & req.ready;
  assign admit_ev    = req_fire_ev & lookup.n_valid;
  assign retry_ev    = req_fire_ev & ~req.bad & ~req.hdr.credit & ~lookup.n_valid;
  assign answer_ev   = req_fire_ev & ~lookup.n_valid;
  assign spend_ev    = req_fire_ev & req.hdr.credit;
  assign grant_ev    = u_trk.u_retry.grant;
  assign grant_src   = u_trk.u_retry.pick_src;
  assign grant_cls   = u_trk.u_retry.pick_cls;

  // Kind and class of each tracker, from the tags the trackers keep. The
  // counts read them, and p_part_tag checks each tag as it is written.
  logic tag_new_q;
  tid_t tag_new_tid_q;
  logic tag_new_io_q;
  cls_t tag_new_cls_q;
  logic tag_rec_q;
  tid_t tag_rec_tid_q;
  logic tag_ok;

  always_ff @(posedge clk) begin
    tag_new_q     <= rst_n && lookup.n_valid;
    tag_new_tid_q <= lookup.n_op.tid;
    tag_new_io_q  <= lookup.n_op.kind == LK_IO;
    tag_new_cls_q <= (lookup.n_op.kind == LK_IO) ? io.req_cls : req.hdr.cls;
    tag_rec_q     <= rst_n && rec_ev;
    tag_rec_tid_q <= trk.rc_tid;
  end

  always_comb begin
    tag_ok = 1'b1;
    for (int i = 0; i < NUM_TRK; i++) begin
      if (tag_new_q && tag_new_tid_q == tid_t'(i)
          && (!u_trk.part_q[i] || u_trk.io_q[i] != tag_new_io_q || u_trk.cls_q[i] != tag_new_cls_q))
        tag_ok = 1'b0;
      if (tag_rec_q && tag_rec_tid_q == tid_t'(i) && u_trk.part_q[i]) tag_ok = 1'b0;
    end
  end

`ifdef FV_PART_COUNTS
  p_part_tag :
  assert property (@(posedge clk) !rst_n || tag_ok);
`endif

  // Unspent grants: a credited request spends one of its class, or else the
  // lowest class in which its agent holds one
  grant_cnt_t grants_ref[NUM_AGENTS][NUM_CLS];
  logic       spend_own;
  logic       spend_other;
  cls_t       spend_low;

  always_comb begin
    spend_own   = grants_ref[req.hdr.src][req.hdr.cls] != '0;
    spend_other = 1'b0;
    spend_low   = '0;
    for (int d = NUM_CLS - 1; d >= 0; d--) begin
      if (grants_ref[req.hdr.src][d] != '0) begin
        spend_other = 1'b1;
        spend_low   = cls_t'(d);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < NUM_AGENTS; a++) begin
      for (int c = 0; c < NUM_CLS; c++) begin
        if (!rst_n) grants_ref[a][c] <= '0;
        else
          grants_ref[a][c] <= grants_ref[a][c]
              + grant_cnt_t'(grant_ev && grant_src == agent_t'(a) && grant_cls == cls_t'(c))
              - grant_cnt_t'(spend_ev && req.hdr.src == agent_t'(a)
                             && (spend_own ? req.hdr.cls == cls_t'(c)
                                           : spend_other && spend_low == cls_t'(c)));
      end
    end
  end

  // Grant queues
  agent_t  pq_src  [NUM_CLS][PQ_DEPTH];
  pq_cnt_t pq_older[NUM_CLS][PQ_DEPTH][NUM_CLS];
  logic    [PQ_W-1:0] pq_rd[NUM_CLS];
  pq_cnt_t pq_cnt  [NUM_CLS];
  logic    pq_push [NUM_CLS];
  logic    pq_pop  [NUM_CLS];

  always_comb begin
    for (int c = 0; c < NUM_CLS; c++) begin
      pq_push[c] = retry_ev && req.hdr.cls == cls_t'(c);
      pq_pop[c]  = grant_ev && grant_cls == cls_t'(c) && pq_cnt[c] != '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLS; c++) begin
      if (!rst_n) begin
        pq_rd[c]  <= '0;
        pq_cnt[c] <= '0;
      end else begin
        pq_cnt[c] <= pq_cnt[c] + pq_cnt_t'(pq_push[c]) - pq_cnt_t'(pq_pop[c]);
        if (pq_pop[c]) pq_rd[c] <= pq_rd[c] + 1'b1;
      end
      for (int k = 0; k < PQ_DEPTH; k++) begin
        for (int d = 0; d < NUM_CLS; d++) begin
          if (pq_pop[d] && pq_older[c][k][d] != '0)
            pq_older[c][k][d] <= pq_older[c][k][d] - 1'b1;
        end
      end
      if (pq_push[c]) begin
        pq_src[c][pq_rd[c] + PQ_W'(pq_cnt[c])] <= req.hdr.src;
        for (int d = 0; d < NUM_CLS; d++) begin
          pq_older[c][pq_rd[c] + PQ_W'(pq_cnt[c])][d] <=
              (d == c) ? '0 : pq_cnt[d] - pq_cnt_t'(pq_pop[d]);
        end
      end
    end
  end

  // Response queue fill and the I/O unit's turn
  logic [$clog2(RSP_DEPTH):0] rq_cnt;
  logic                       rq_room;
  logic                       turn_ref;
  logic                       io_waits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rq_cnt   <= '0;
      turn_ref <= 1'b0;
    end else begin
      rq_cnt <= rq_cnt + ($bits(rq_cnt))'(answer_ev) + ($bits(rq_cnt))'(grant_ev)
                - ($bits(rq_cnt))'(rsp_out.valid && rsp_out.ready);
      if (io.admit) turn_ref <= 1'b0;
      else if (grant_ev && io_waits) turn_ref <= 1'b1;
    end
  end

  assign rq_room = int'(rq_cnt) < RSP_DEPTH;

  // Reserves and limits as the permissions of this cycle use them
  trk_cnt_t res_used [NUM_CLS];
  trk_cnt_t lim_used [NUM_CLS];
  trk_cnt_t res_prev [NUM_CLS];
  trk_cnt_t lim_prev [NUM_CLS];

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLS; c++) begin
      if (!rst_n) begin
        res_used[c] <= '0;
        lim_used[c] <= trk_cnt_t'(NUM_GEN_TRK);
        res_prev[c] <= '0;
        lim_prev[c] <= trk_cnt_t'(NUM_GEN_TRK);
      end else begin
        res_used[c] <= reserve_q[c];
        lim_used[c] <= limit_q[c];
        res_prev[c] <= res_used[c];
        lim_prev[c] <= lim_used[c];
      end
    end
  end

  // Counts
  psum_t ha_trk  [NUM_CLS];
  psum_t p_ref   [NUM_CLS];
  psum_t ha_ref  [NUM_CLS];
  psum_t hio_ref [NUM_CLS];
  psum_t kept_ref[NUM_CLS];
  psum_t hk_ref  [NUM_CLS];
  psum_t hk_prv  [NUM_CLS];
  psum_t p_total;
  psum_t f_ref;
  psum_t k_ref;
  psum_t shared_ref;
  logic  kept_ok_ref  [NUM_CLS];
  logic  shared_ok_ref[NUM_CLS];
  logic  elig_ref     [NUM_CLS];
  logic  alloc_ok_ref [NUM_CLS];
  logic  elig_any_ref;

  always_comb begin
    p_total = '0;
    k_ref   = '0;
    for (int c = 0; c < NUM_CLS; c++) begin
      ha_trk[c]  = '0;
      hio_ref[c] = '0;
      p_ref[c]   = '0;
      for (int i = 0; i < NUM_GEN_TRK; i++) begin
        if (trk.ent_valid[i] && u_trk.part_q[i] && !u_trk.io_q[i] && u_trk.cls_q[i] == cls_t'(c))
          ha_trk[c] = ha_trk[c] + 1'b1;
        if ((trk.ent_valid[i] || u_trk.io_keep[i]) && u_trk.part_q[i] && u_trk.io_q[i]
            && u_trk.cls_q[i] == cls_t'(c))
          hio_ref[c] = hio_ref[c] + 1'b1;
      end
      for (int a = 0; a < NUM_AGENTS; a++) p_ref[c] = p_ref[c] + psum_t'(grants_ref[a][c]);
      ha_ref[c]   = ha_trk[c] + p_ref[c];
      kept_ref[c] = psum_t'(res_used[c]) > ha_ref[c] ? psum_t'(res_used[c]) - ha_ref[c] : '0;
      hk_ref[c]   = ha_ref[c] + hio_ref[c] + kept_ref[c];
      hk_prv[c]   = ha_ref[c] + hio_ref[c]
                    + (psum_t'(res_prev[c]) > ha_ref[c] ? psum_t'(res_prev[c]) - ha_ref[c] : '0);
      p_total     = p_total + p_ref[c];
      k_ref       = k_ref + kept_ref[c];
    end
    f_ref        = psum_t'(free_gen) > p_total ? psum_t'(free_gen) - p_total : '0;
    shared_ref   = f_ref > k_ref ? f_ref - k_ref : '0;
    elig_any_ref = 1'b0;
    for (int c = 0; c < NUM_CLS; c++) begin
      kept_ok_ref[c]   = kept_ref[c] != '0 && f_ref != '0;
      shared_ok_ref[c] = shared_ref != '0 && hk_ref[c] < psum_t'(lim_used[c]);
      elig_ref[c]      = pq_cnt[c] != '0 && (kept_ok_ref[c] || shared_ok_ref[c]);
      elig_any_ref     = elig_any_ref | elig_ref[c];
    end
    for (int c = 0; c < NUM_CLS; c++) begin
      alloc_ok_ref[c] = pq_cnt[c] == '0 && (kept_ok_ref[c] || shared_ok_ref[c]) && !elig_any_ref;
    end
  end

  // An I/O operation waits in a cycle in which a class with shared_ok shows
  // a wait, whether or not it is offered.
  always_comb begin
    io_waits = 1'b0;
    for (int c = 0; c < NUM_CLS; c++) if (io_want[c] && shared_ok_ref[c]) io_waits = 1'b1;
  end

  // ---- Partition environment --------------------------------------------------------
  // An agent keeps at most MAX_AGENT_REQ requests retried and not yet resent
  // with a grant. A credited request may name any class and need not hold a
  // grant at all, so faulty agents are covered.
  logic [$clog2(MAX_AGENT_REQ + 1):0] open_ref[NUM_AGENTS];

  always_ff @(posedge clk) begin
    for (int a = 0; a < NUM_AGENTS; a++) begin
      if (!rst_n) open_ref[a] <= '0;
      else
        open_ref[a] <= open_ref[a] + ($bits(open_ref[a]))'(retry_ev && req.hdr.src == agent_t'(a))
            - ($bits(open_ref[a]))'(spend_ev && req.hdr.src == agent_t'(a)
                                    && (spend_own || spend_other));
    end
  end

  logic open_ok;

  always_comb begin
    open_ok = 1'b1;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      if (req.hdr.src == agent_t'(a) && int'(open_ref[a]) >= MAX_AGENT_REQ) open_ok = 1'b0;
    end
  end

  m_part_req :
  assume property (@(posedge clk) !rst_n || !req.valid || req.hdr.credit || open_ok);

  // ---- Partition recounts -----------------------------------------------------------
  // Counts, permissions and grants of the trackers against the recount
  logic counts_ok;
  logic perm_ok;

  always_comb begin
    counts_ok = u_trk.gen_free == free_gen;
    perm_ok   = u_trk.u_retry.elig_any == elig_any_ref
                && u_trk.u_retry.shared_gt0 == (shared_ref > psum_t'(0))
                && u_trk.u_retry.shared_gt1 == (shared_ref > psum_t'(1));
    for (int c = 0; c < NUM_CLS; c++) begin
      if (psum_t'(u_trk.u_retry.held_agent[c]) != ha_ref[c]
          || psum_t'(u_trk.u_retry.held_io[c]) != hio_ref[c]
          || psum_t'(qos_bus.held[c]) != ha_ref[c] + hio_ref[c]
          || int'(u_trk.u_retry.queued[c]) != int'(pq_cnt[c]))
        counts_ok = 1'b0;
      if (u_trk.u_retry.shared_ok[c] != shared_ok_ref[c] || u_trk.u_retry.elig[c] != elig_ref[c]
          || u_trk.u_retry.alloc_ok[c] != alloc_ok_ref[c] || io.cls_ok[c] != shared_ok_ref[c])
        perm_ok = 1'b0;
    end
  end

  logic credit_ok;

  always_comb begin
    credit_ok = p_total <= psum_t'(free_gen) && u_trk.gen_free == free_gen;
    for (int c = 0; c < NUM_CLS; c++) begin
      if (psum_t'(u_trk.u_retry.promised[c]) != p_ref[c]) credit_ok = 1'b0;
      for (int a = 0; a < NUM_AGENTS; a++) begin
        if (u_trk.u_retry.unspent[a][c] != grants_ref[a][c]) credit_ok = 1'b0;
      end
    end
  end

  // part_counts proves the partition invariants below, and the other part
  // tasks take them as given
`ifdef FV_PART_INV
`define FV_PART_INV_CHECK assert
`elsif FV_PART_INV_GIVEN
`define FV_PART_INV_CHECK assume
`endif

`ifdef FV_PART_INV_CHECK
  // ---- Partition invariants -----------------------------------------------------------
  // The grant queue holds, in index order, the reference queues of both
  // classes merged by age: the k-th entry of a class is the k-th of that
  // class's reference queue, and the older-entry counts of the reference are
  // the entries of the other class below it. The queue fills from entry 0
  // and holds only the two classes. Each agent's open requests are its queue
  // entries and unspent grants, the response queue fill and the I/O turn
  // equal their references, only general trackers are tagged or kept, and no
  // pass reaches the recall queue.
  logic part_queue_ok;
  logic part_misc_ok;

  always_comb begin
    pq_cnt_t         seen [NUM_CLS];
    logic [PQ_W-1:0] pos;
    int              open_cnt;

    part_queue_ok = (u_trk.u_retry.u_queue.ent_v & (u_trk.u_retry.u_queue.ent_v + 1'b1)) == '0;
    for (int c = 0; c < NUM_CLS; c++) seen[c] = '0;
    for (int j = 0; j < PQ_DEPTH; j++) begin
      if (u_trk.u_retry.u_queue.ent_v[j]) begin
        if (int'(u_trk.u_retry.u_queue.ent_cls[j]) >= NUM_CLS) part_queue_ok = 1'b0;
        for (int c = 0; c < NUM_CLS; c++) begin
          if (u_trk.u_retry.u_queue.ent_cls[j] == cls_t'(c)) begin
            pos = pq_rd[c] + PQ_W'(seen[c]);
            if (u_trk.u_retry.u_queue.ent_src[j] != pq_src[c][pos]) part_queue_ok = 1'b0;
            for (int d = 0; d < NUM_CLS; d++) begin
              if (d != c && pq_older[c][pos][d] != seen[d]) part_queue_ok = 1'b0;
            end
            seen[c] = seen[c] + 1'b1;
          end
        end
      end
    end
    for (int c = 0; c < NUM_CLS; c++) begin
      if (seen[c] != pq_cnt[c] || int'(pq_cnt[c]) > PQ_DEPTH) part_queue_ok = 1'b0;
    end

    part_misc_ok = rq_cnt == u_trk.u_retry.rspq_count && int'(rq_cnt) <= RSP_DEPTH
                   && u_trk.u_retry.rspq_wr == u_trk.u_retry.rspq_rd + 2'(rq_cnt)
                   && turn_ref == u_trk.u_retry.io_turn
                   && (u_trk.part_q & ~GEN_TRK_MASK) == '0
                   && (u_trk.io_keep & ~GEN_TRK_MASK) == '0
                   && (u_trk.io_keep & ~u_trk.io_q) == '0 && (u_trk.io_q & ~u_trk.part_q) == '0
                   && u_trk.u_recall.tkt_v == '0 && u_trk.u_recall.tkt_asg == '0
                   && !u_trk.u_recall.s3_v && !u_trk.u_recall.s4_v && !u_trk.u_recall.s4_held
                   && !u_trk.u_recall.s4_asg && !u_trk.u_recall.s5_v
                   && !u_trk.u_recall.s5_held && !u_trk.u_recall.s5_asg
                   && !u_trk.u_recall.ev_v && !u_trk.u_recall.elig_any
                   && int'(u_trk.u_recall.spare) == free_rsv;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      open_cnt = 0;
      for (int c = 0; c < NUM_CLS; c++) begin
        open_cnt += int'(grants_ref[a][c]);
        for (int k = 0; k < PQ_DEPTH; k++) begin
          pos = pq_rd[c] + PQ_W'(k);
          if (k < int'(pq_cnt[c]) && pq_src[c][pos] == agent_t'(a)) open_cnt++;
        end
      end
      if (open_cnt != int'(open_ref[a]) || int'(open_ref[a]) > MAX_AGENT_REQ) part_misc_ok = 1'b0;
    end
  end

  a_part_inv :
  `FV_PART_INV_CHECK property (@(posedge clk)
    !rst_n || (counts_ok && perm_ok && credit_ok && part_queue_ok && part_misc_ok));
`undef FV_PART_INV_CHECK
`endif

  // ---- Partition properties -------------------------------------------------------
`ifdef FV_PART_LIMIT
  // Held plus kept, with the reserve of the previous decision, grows only to
  // at most the limit that decision used
  logic limit_ok;
  psum_t hk_last[NUM_CLS];

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLS; c++) hk_last[c] <= hk_ref[c];
  end

  always_comb begin
    limit_ok = 1'b1;
    for (int c = 0; c < NUM_CLS; c++) begin
      if (hk_prv[c] > hk_last[c] && hk_prv[c] > psum_t'(lim_prev[c])) limit_ok = 1'b0;
    end
  end

  logic rst_q;
  always_ff @(posedge clk) rst_q <= rst_n;

  p_part_limit :
  assert property (@(posedge clk) !rst_n || !rst_q || limit_ok);
`endif

`ifdef FV_PART_COUNTS
  p_part_counts :
  assert property (@(posedge clk) !rst_n || (counts_ok && perm_ok));
`endif

`ifdef FV_PART_GRANT
  p_part_grant :
  assert property (@(posedge clk)
    !rst_n || grant_ev == (elig_any_ref && rq_room && !(turn_ref && io_waits)));

  // An uncredited request is allocated exactly when its queue is empty, its
  // class may take a tracker and no class is eligible, and retried otherwise
  p_part_admit :
  assert property (@(posedge clk)
    !rst_n || !req_fire_ev || req.hdr.credit || req.bad
    || (admit_ev == alloc_ok_ref[req.hdr.cls] && retry_ev == !admit_ev));
`endif

`ifdef FV_PART_ORDER
  logic order_ok;

  always_comb begin
    logic [PQ_W-1:0] h;
    order_ok = 1'b1;
    if (grant_ev) begin
      h = pq_rd[grant_cls];
      if (pq_cnt[grant_cls] == '0 || !elig_ref[grant_cls] || grant_src != pq_src[grant_cls][h])
        order_ok = 1'b0;
      for (int d = 0; d < NUM_CLS; d++) begin
        if (cls_t'(d) != grant_cls && elig_ref[d] && pq_older[grant_cls][h][d] != '0)
          order_ok = 1'b0;
      end
    end
  end

  p_part_order :
  assert property (@(posedge clk) !rst_n || order_ok);

  // Grants leave the response queue in the order given, so each class's
  // grants go out in the order of its Retries. The tracker reference's grant
  // order is not used here, because agents that spend a grant still in the
  // response queue can retry again and hold more unanswered Retries of one
  // class than that reference keeps.
  localparam int SQ_W = $clog2(RSP_DEPTH);

  agent_t          sq_src[RSP_DEPTH];
  cls_t            sq_cls[RSP_DEPTH];
  logic [SQ_W-1:0] sq_rd;
  logic [SQ_W:0]   sq_cnt;
  logic            sent_ev;
  logic            sent_ok;
  logic            sq_ok;

  assign sent_ev = rsp_out.valid && rsp_out.ready && rsp_out.hdr.opcode == OP_CREDIT_GRANT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sq_rd  <= '0;
      sq_cnt <= '0;
    end else begin
      sq_cnt <= sq_cnt + (SQ_W + 1)'(grant_ev) - (SQ_W + 1)'(sent_ev && sq_cnt != '0);
      if (sent_ev && sq_cnt != '0) sq_rd <= sq_rd + 1'b1;
    end
    if (grant_ev) begin
      sq_src[sq_rd+SQ_W'(sq_cnt)] <= grant_src;
      sq_cls[sq_rd+SQ_W'(sq_cnt)] <= grant_cls;
    end
  end

  assign sent_ok = sq_cnt != '0 && rsp_out.hdr.dst == sq_src[sq_rd]
                   && rsp_out.hdr.cls == sq_cls[sq_rd];

  p_part_sent :
  assert property (@(posedge clk) !rst_n || !sent_ev || sent_ok);

  // The grants in the response queue, oldest first, are the given ones not
  // yet sent
  always_comb begin
    logic [SQ_W-1:0] slot;
    logic [SQ_W:0]   n;

    sq_ok = int'(sq_cnt) <= RSP_DEPTH;
    n     = '0;
    for (int k = 0; k < RSP_DEPTH; k++) begin
      slot = u_trk.u_retry.rspq_rd + SQ_W'(k);
      if (k < int'(u_trk.u_retry.rspq_count)
          && u_trk.u_retry.rspq_mem[slot].opcode == OP_CREDIT_GRANT) begin
        if (u_trk.u_retry.rspq_mem[slot].dst != sq_src[sq_rd+SQ_W'(n)]
            || u_trk.u_retry.rspq_mem[slot].cls != sq_cls[sq_rd+SQ_W'(n)])
          sq_ok = 1'b0;
        n = n + 1'b1;
      end
    end
    if (n != sq_cnt) sq_ok = 1'b0;
  end

  a_part_sent_inv :
  assert property (@(posedge clk) !rst_n || sq_ok);
`endif

`ifdef FV_PART_CREDIT
  p_part_credit :
  assert property (@(posedge clk) !rst_n || credit_ok);

  // A credited request takes a tracker exactly when its agent holds a grant
  // of its class and it is well formed, and a protocol error is reported
  // exactly when it holds none
  logic cred_err_q;

  always_ff @(posedge clk) cred_err_q <= rst_n && spend_ev && !spend_own;

  p_part_spend :
  assert property (@(posedge clk)
    !rst_n || ((!spend_ev || admit_ev == (spend_own && !req.bad)) && err_bus.valid == cred_err_q));
`endif

`ifdef FV_PART_IO
  // An I/O operation takes a shared tracker on its turn or with no class
  // eligible, and nothing else takes one in that cycle. A recall on a general
  // tracker takes one of the shared trackers left after the request port.
  p_part_io :
  assert property (@(posedge clk)
    !rst_n || !io.admit
    || (shared_ok_ref[io.req_cls] && (!elig_any_ref || turn_ref) && !grant_ev));
  p_part_recall :
  assert property (@(posedge clk)
    !rst_n || !rec_gen_ev
    || (!elig_any_ref && !grant_ev
        && shared_ref > psum_t'((admit_ev && !req.hdr.credit) || io.admit)));
`endif

`ifdef FV_PART_WAIT
  // One Retry, picked at random, is watched. It is answered within n + m - 1
  // cycles, not counting its own grant's, in which its class is eligible, the
  // response queue has room and the I/O unit does not hold the turn, where n
  // is its place in its class's queue and m the older entries of the other
  // classes.
  localparam int WCNT_W = PQ_W + 2;

  logic              w_act;
  cls_t              w_cls;
  pq_cnt_t           w_ahead;
  logic [WCNT_W-1:0] w_bound;
  logic [WCNT_W-1:0] w_cnt;
  logic              w_start;
  logic              w_done;
  logic              w_count;

  assign w_start = retry_ev && !w_act && watch_sel;
  assign w_done  = w_act && pq_pop[w_cls] && w_ahead == '0;
  assign w_count = w_act && !w_done && elig_ref[w_cls] && rq_room && !(turn_ref && io_waits);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_act <= 1'b0;
      w_cnt <= '0;
    end else if (w_start) begin
      logic [WCNT_W-1:0] m;
      m = '0;
      for (int d = 0; d < NUM_CLS; d++) begin
        if (cls_t'(d) != req.hdr.cls) m = m + WCNT_W'(pq_cnt[d] - pq_cnt_t'(pq_pop[d]));
      end
      w_act   <= 1'b1;
      w_cls   <= req.hdr.cls;
      w_ahead <= pq_cnt[req.hdr.cls] - pq_cnt_t'(pq_pop[req.hdr.cls]);
      w_bound <= WCNT_W'(pq_cnt[req.hdr.cls] - pq_cnt_t'(pq_pop[req.hdr.cls])) + m;
      w_cnt   <= '0;
    end else if (w_act) begin
      if (w_done) w_act <= 1'b0;
      if (pq_pop[w_cls] && w_ahead != '0) w_ahead <= w_ahead - 1'b1;
      if (w_count && w_cnt <= w_bound) w_cnt <= w_cnt + 1'b1;
    end
  end

  p_part_wait :
  assert property (@(posedge clk) !rst_n || !w_act || w_cnt <= w_bound);

  // The watched entry stays in its class's queue at place w_ahead, and every
  // counted cycle has granted an entry ahead of it or an older one of the
  // other class, so the counted cycles, the entries ahead and the older
  // entries of the other class never add up past the bound.
  logic w_inv_ok;

  always_comb begin
    int              older_sum;
    logic [PQ_W-1:0] w_pos;

    older_sum = 0;
    w_inv_ok  = int'(w_cls) < NUM_CLS;
    for (int c = 0; c < NUM_CLS; c++) begin
      if (w_cls == cls_t'(c)) begin
        w_pos = pq_rd[c] + PQ_W'(w_ahead);
        if (w_ahead >= pq_cnt[c]) w_inv_ok = 1'b0;
        for (int d = 0; d < NUM_CLS; d++) if (d != c) older_sum += int'(pq_older[c][w_pos][d]);
      end
    end
    if (int'(w_cnt) + int'(w_ahead) + older_sum > int'(w_bound)) w_inv_ok = 1'b0;
  end

  a_part_wait_inv :
  assert property (@(posedge clk) !rst_n || !w_act || w_inv_ok);

  // With a reserve, every cycle in which the class holds fewer agent trackers
  // than its reserve and some tracker is free and unpromised is counted
  logic w_kept_ok;

  always_comb begin
    w_kept_ok = 1'b1;
    for (int c = 0; c < NUM_CLS; c++) begin
      if (w_cls == cls_t'(c) && psum_t'(res_used[c]) > ha_ref[c] && f_ref != '0
          && !u_trk.u_retry.elig[c])
        w_kept_ok = 1'b0;
    end
  end

  p_part_wait_kept :
  assert property (@(posedge clk) !rst_n || !w_act || w_kept_ok);
`endif
`ifdef FV_PART_COVER
  // ---- Reach ------------------------------------------------------------------------
  // The partition tasks are not vacuous: each of these is reached. The last
  // holds a grant back for an I/O operation whose offer is not up.
  logic cov_reserve;

  assign cov_reserve = reserve_q[0] != '0 || reserve_q[1] != '0;

  c_grant_cls1 :
  cover property (@(posedge clk) rst_n && grant_ev && grant_cls == cls_t'(1));
  c_give_up :
  cover property (@(posedge clk) rst_n && spend_ev && !spend_own && spend_other);
  c_io_reserve :
  cover property (@(posedge clk) rst_n && io.admit && cov_reserve);
  c_kept_grant :
  cover property (@(posedge clk) rst_n && grant_ev && cov_reserve && shared_ref == '0);
  c_io_hold :
  cover property (@(posedge clk) rst_n && elig_any_ref && turn_ref && io_waits && !io.req_valid);
`endif
`endif

endmodule
