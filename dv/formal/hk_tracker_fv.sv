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
    input logic rel0_valid,
    input tid_t rel0_tid,
    input logic rel1_valid,
    input tid_t rel1_tid,

    // I/O unit
    input logic       io_req_valid,
    input logic       io_line_sel,
    input logic [1:0] io_kind_sel,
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
  line_t     vic_line_q;
  flit_hdr_t req_hdr;

  always_ff @(posedge clk) vic_line_q <= line_t'(vic_line_sel);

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
  assign trk.park_valid   = park_valid;
  assign trk.park_tid     = park_tid;
  assign trk.replay_valid = replay_valid;
  assign trk.replay_tid   = replay_tid;
  assign trk.inst_valid   = inst_valid;
  assign trk.inst_tid     = inst_tid;
  assign trk.inst_aux     = inst_aux;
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
  logic      req_wait_q;
  flit_hdr_t req_hdr_q;
  logic      io_wait_q;
  line_t     io_line_q;
  opcode_e   io_opcode_q;
  io_slot_t  io_slot_q;

  always_ff @(posedge clk) begin
    req_wait_q  <= rst_n && req.valid && !req.ready;
    req_hdr_q   <= req.hdr;
    io_wait_q   <= rst_n && io.req_valid && !io.admit;
    io_line_q   <= io.req_line;
    io_opcode_q <= io.req_opcode;
    io_slot_q   <= io.req_slot;
  end

  m_req_hold :
  assume property (@(posedge clk) !req_wait_q || (req.valid && req.hdr == req_hdr_q));
  m_io_hold :
  assume property (@(posedge clk)
    !io_wait_q || (io.req_valid && io.req_line == io_line_q && io.req_opcode == io_opcode_q
                   && io.req_slot == io_slot_q));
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
  m_recall :
  assume property (@(posedge clk) !rst_n || env_recall);
  m_io_free :
  assume property (@(posedge clk) !rst_n || env_io_free);

  // ---- Properties ---------------------------------------------------------------
  // Each task proves one group; the others stay assertions of the simulation.
`ifdef FV_ALLOC
  logic [TID_W:0] free_gen;

  always_comb begin
    free_gen = '0;
    for (int i = 0; i < NUM_GEN_TRK; i++) begin
      if (!trk.ent_valid[i] && !u_trk.io_keep[i]) free_gen = free_gen + 1'b1;
    end
  end

  p_alloc :
  assert property (@(posedge clk) !rst_n || ok_alloc);
  p_gen_free :
  assert property (@(posedge clk) !rst_n || u_trk.gen_free == free_gen);
  p_resv :
  assert property (@(posedge clk) !rst_n || u_trk.u_retry.resv_cnt <= u_trk.u_retry.gen_free);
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
`endif

`ifdef FV_GRANT_ORDER
  p_grant_order :
  assert property (@(posedge clk) !rst_n || ok_grant_order);
`endif

`ifdef FV_ORDER
  p_order :
  assert property (@(posedge clk) !rst_n || ok_order);
`endif

`ifdef FV_HEAD
  p_head :
  assert property (@(posedge clk) !rst_n || ok_head);
`endif

endmodule
