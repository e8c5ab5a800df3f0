// ============================================================================
// hk_retry.sv  Class partition, Retry and credit grants
// ============================================================================

module hk_retry
  import hk_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          hk_retry_if.rty ctl,
          hk_qos_if.trk   qos,
          hk_msg_if.src   rsp_out,
          hk_err_if.src   err
);

  // ---- Sizes ----------------------------------------------------------------
  localparam int GRANT_DEPTH = NUM_AGENTS * MAX_AGENT_REQ;
  localparam int QCNT_W = $clog2(GRANT_DEPTH + 1);
  localparam int RSPQ_DEPTH = 4;
  localparam int RPTR_W = $clog2(RSPQ_DEPTH);
  localparam int NUM_REL = 3;

  // Sums of per-class counts, one bit wider than a tracker count, and their
  // signed differences
  typedef logic [TID_W+1:0] sum_t;
  typedef logic signed [TID_W+2:0] diff_t;
  typedef logic [QCNT_W-1:0] qcnt_t;

  function automatic cls_t low_cls(logic [NUM_CLS-1:0] m);
    cls_t r;
    r = '0;
    for (int d = NUM_CLS - 1; d >= 0; d--) if (m[d]) r = cls_t'(d);
    return r;
  endfunction

  // ---- Partition state ------------------------------------------------------
  // promised: CreditGrants queued or sent and not yet spent. held_agent:
  // general trackers held by agent requests of the class, promised ones
  // included. held_io: those held by I/O operations. unspent: grants of one
  // agent in one class not yet spent. queued: grant queue entries.
  trk_cnt_t                 promised   [   NUM_CLS];
  trk_cnt_t                 held_agent [   NUM_CLS];
  trk_cnt_t                 held_io    [   NUM_CLS];
  qcnt_t                    queued     [   NUM_CLS];
  grant_cnt_t               unspent    [NUM_AGENTS] [NUM_CLS];

  // Permissions, registered from the next state of the counts above and the
  // reserves and limits, so that every decision starts at a flop.
  logic                     shared_ok  [   NUM_CLS];
  logic                     elig       [   NUM_CLS];
  logic                     alloc_ok   [   NUM_CLS];
  logic                     elig_any;
  logic                     shared_gt0;
  logic                     shared_gt1;

  // ---- Response queue state -------------------------------------------------
  logic       [   RPTR_W:0] rspq_count;
  logic       [ RPTR_W-1:0] rspq_wr;
  logic       [ RPTR_W-1:0] rspq_rd;
  flit_hdr_t                rspq_mem   [RSPQ_DEPTH];

  // ---- Credited requests ----------------------------------------------------
  // A credited request spends a grant of its own class. Without one it is a
  // protocol error, and the lowest class in which its agent holds a grant
  // gives that grant up, so the promised tracker is freed.
  logic       [NUM_CLS-1:0] have_m;
  logic                     have;
  logic                     spend_any;
  cls_t                     spend_cls;

  always_comb begin
    for (int d = 0; d < NUM_CLS; d++) have_m[d] = unspent[ctl.req_src][d] != '0;
  end

  assign have      = have_m[ctl.req_cls];
  assign spend_any = |have_m;
  assign spend_cls = low_cls(have_m);

  // ---- Admission ------------------------------------------------------------
  logic cred;
  logic take;
  logic give_back;
  logic cred_err;
  logic err_spend;
  logic unc_admit;
  logic admit;
  logic retry;
  logic err_rsp;

  assign cred      = ctl.req_valid & ctl.req_credit;
  assign take      = cred & have & ~ctl.req_bad;
  assign give_back = cred & have & ctl.req_bad;
  assign cred_err  = cred & ~have;
  assign err_spend = cred_err & spend_any;
  assign unc_admit = ctl.req_valid & ~ctl.req_credit & ~ctl.req_bad & alloc_ok[ctl.req_cls];
  assign admit     = take | unc_admit;
  assign retry     = ctl.req_valid & ~ctl.req_credit & ~ctl.req_bad & ~alloc_ok[ctl.req_cls];
  assign err_rsp   = ctl.req_valid & (ctl.req_bad | cred_err);

  assign ctl.admit = admit;

  // ---- I/O allocation -------------------------------------------------------
  // While grants are owed and an I/O operation that may proceed waits, freed
  // trackers go to the grant queues and the I/O unit in turn. The request
  // port mux keeps an I/O admission out of any cycle with a request. The turn
  // and the hold read the I/O unit's per-class wait flags, not its offer,
  // which is withdrawn while the class may not take a tracker and returns a
  // cycle after shared_ok rises.
  logic io_ready;
  logic io_hold;
  logic io_turn;
  logic io_ok;
  logic io_admit;
  logic grant;

  always_comb begin
    io_ready = 1'b0;
    for (int c = 0; c < NUM_CLS; c++) io_ready = io_ready | (ctl.io_want[c] & shared_ok[c]);
  end

  assign io_hold  = io_turn & io_ready;
  assign io_ok    = shared_ok[ctl.io_cls] & (~elig_any | io_turn);
  assign io_admit = ctl.io_valid & io_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) io_turn <= 1'b0;
    else if (io_admit) io_turn <= 1'b0;
    else if (grant && io_ready) io_turn <= 1'b1;
  end

  assign ctl.io_ok      = io_ok;
  assign ctl.io_admit   = io_admit;
  assign ctl.io_want_ok = io_ready & (~elig_any | io_turn);

  always_comb begin
    for (int c = 0; c < NUM_CLS; c++) ctl.cls_ok[c] = shared_ok[c];
  end

  // A recall takes only a shared tracker, and none while a grant is owed
  assign ctl.gen_ok = ~elig_any & ((unc_admit | io_admit) ? shared_gt1 : shared_gt0);

  // ---- Grant queue ----------------------------------------------------------
  logic   pick_valid;
  agent_t pick_src;
  cls_t   pick_cls;

  assign grant = elig_any & ~io_hold & (rspq_count < (RPTR_W + 1)'(RSPQ_DEPTH));

  hk_retry_queue u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (retry),
      .push_src  (ctl.req_src),
      .push_cls  (ctl.req_cls),
      .elig      (elig),
      .pop       (grant),
      .pick_valid(pick_valid),
      .pick_src  (pick_src),
      .pick_cls  (pick_cls)
  );

  // ---- Next counts ----------------------------------------------------------
  trk_cnt_t promised_d  [NUM_CLS];
  trk_cnt_t held_agent_d[NUM_CLS];
  trk_cnt_t held_io_d   [NUM_CLS];
  qcnt_t    queued_d    [NUM_CLS];
  trk_cnt_t gen_free_d;

  // Each count adds its ups and downs of the cycle, gathered first so that
  // one adder follows. The recall's take is left out here and applied last,
  // below.
  typedef logic [2:0] step_t;

  step_t agent_up  [NUM_CLS];
  step_t agent_down[NUM_CLS];
  step_t io_up     [NUM_CLS];
  step_t io_down   [NUM_CLS];
  step_t prom_up   [NUM_CLS];
  step_t prom_down [NUM_CLS];

  always_comb begin
    gen_free_d = ctl.gen_free + ctl.gen_rel - trk_cnt_t'(admit || io_admit);
    for (int c = 0; c < NUM_CLS; c++) begin
      logic own;
      logic picked;
      logic spent;
      own           = ctl.req_cls == cls_t'(c);
      picked        = grant && pick_cls == cls_t'(c);
      spent         = err_spend && spend_cls == cls_t'(c);
      prom_up[c]    = step_t'(picked);
      prom_down[c]  = step_t'(own && (take || give_back)) + step_t'(spent);
      agent_up[c]   = step_t'(picked) + step_t'(own && unc_admit);
      agent_down[c] = step_t'(own && give_back) + step_t'(spent);
      io_up[c]      = step_t'(io_admit && ctl.io_cls == cls_t'(c));
      io_down[c]    = '0;
      for (int k = 0; k < NUM_REL; k++) begin
        if (ctl.rel_valid[k] && ctl.rel_cls[k] == cls_t'(c)) begin
          if (ctl.rel_io[k]) io_down[c] = io_down[c] + 1'b1;
          else agent_down[c] = agent_down[c] + 1'b1;
        end
      end
      promised_d[c]   = promised[c] + trk_cnt_t'(prom_up[c]) - trk_cnt_t'(prom_down[c]);
      held_agent_d[c] = held_agent[c] + trk_cnt_t'(agent_up[c]) - trk_cnt_t'(agent_down[c]);
      held_io_d[c]    = held_io[c] + trk_cnt_t'(io_up[c]) - trk_cnt_t'(io_down[c]);
      queued_d[c]     = queued[c] + qcnt_t'(own && retry) - qcnt_t'(picked);
    end
  end

  // ---- Next permissions -----------------------------------------------------
  // The reserves and limits are read as the registers stand, so a write
  // reaches the decisions in the second cycle after its edge. A recall that
  // takes a general tracker is decided late in the cycle, so its take only
  // selects between two thresholds at the end.
  sum_t  promised_sum_d;
  sum_t  kept_d         [NUM_CLS];
  sum_t  kept_sum_d;
  diff_t unpromised_d;
  diff_t shared_d;
  logic  unpromised_nz;
  logic  shared_gt0_d;
  logic  shared_gt1_d;
  logic  kept_ok_d      [NUM_CLS];
  logic  shared_ok_d    [NUM_CLS];
  logic  elig_d         [NUM_CLS];
  logic  alloc_ok_d     [NUM_CLS];
  logic  elig_any_d;

  always_comb begin
    promised_sum_d = '0;
    kept_sum_d     = '0;
    for (int c = 0; c < NUM_CLS; c++) begin
      promised_sum_d = promised_sum_d + sum_t'(promised_d[c]);
      kept_d[c] = qos.reserve[c] > held_agent_d[c] ? sum_t'(qos.reserve[c] - held_agent_d[c]) : '0;
      kept_sum_d = kept_sum_d + kept_d[c];
    end
    unpromised_d  = diff_t'(gen_free_d) - diff_t'(promised_sum_d);
    shared_d      = unpromised_d - diff_t'(kept_sum_d);
    unpromised_nz = ctl.rec_gen ? unpromised_d > diff_t'(1) : unpromised_d > diff_t'(0);
    shared_gt0_d  = ctl.rec_gen ? shared_d > diff_t'(1) : shared_d > diff_t'(0);
    shared_gt1_d  = ctl.rec_gen ? shared_d > diff_t'(2) : shared_d > diff_t'(1);
    elig_any_d    = 1'b0;
    for (int c = 0; c < NUM_CLS; c++) begin
      kept_ok_d[c] = kept_d[c] != '0 && unpromised_nz;
      shared_ok_d[c] = shared_gt0_d
          && sum_t'(held_agent_d[c]) + sum_t'(held_io_d[c]) + kept_d[c] < sum_t'(qos.limit[c]);
      elig_d[c] = queued_d[c] != '0 && (kept_ok_d[c] || shared_ok_d[c]);
      elig_any_d = elig_any_d | elig_d[c];
    end
    for (int c = 0; c < NUM_CLS; c++) begin
      alloc_ok_d[c] = queued_d[c] == '0 && (kept_ok_d[c] || shared_ok_d[c]) && !elig_any_d;
    end
  end

  // ---- Registers ------------------------------------------------------------
  // After reset every free tracker is shared and no queue holds anyone.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      elig_any   <= 1'b0;
      shared_gt0 <= 1'b1;
      shared_gt1 <= 1'b1;
      for (int c = 0; c < NUM_CLS; c++) begin
        promised[c]   <= '0;
        held_agent[c] <= '0;
        held_io[c]    <= '0;
        queued[c]     <= '0;
        shared_ok[c]  <= 1'b1;
        elig[c]       <= 1'b0;
        alloc_ok[c]   <= 1'b1;
      end
    end else begin
      elig_any   <= elig_any_d;
      shared_gt0 <= shared_gt0_d;
      shared_gt1 <= shared_gt1_d;
      for (int c = 0; c < NUM_CLS; c++) begin
        promised[c]   <= promised_d[c];
        held_agent[c] <= held_agent_d[c];
        held_io[c]    <= held_io_d[c];
        queued[c]     <= queued_d[c];
        shared_ok[c]  <= shared_ok_d[c];
        elig[c]       <= elig_d[c];
        alloc_ok[c]   <= alloc_ok_d[c];
      end
    end
  end

  // ---- Unspent grants -------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int a = 0; a < NUM_AGENTS; a++) begin
      for (int c = 0; c < NUM_CLS; c++) begin
        if (!rst_n) begin
          unspent[a][c] <= '0;
        end else begin
          unspent[a][c] <= unspent[a][c]
              + grant_cnt_t'(grant && pick_src == agent_t'(a) && pick_cls == cls_t'(c))
              - grant_cnt_t'((take || give_back) && ctl.req_src == agent_t'(a)
                             && ctl.req_cls == cls_t'(c))
              - grant_cnt_t'(err_spend && ctl.req_src == agent_t'(a) && spend_cls == cls_t'(c));
        end
      end
    end
  end

  // ---- Held counts and Retry pulse ------------------------------------------
  logic     retry_q;
  cls_t     retry_cls_q;
  trk_cnt_t held_q      [NUM_CLS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retry_q     <= 1'b0;
      retry_cls_q <= '0;
      for (int c = 0; c < NUM_CLS; c++) held_q[c] <= '0;
    end else begin
      retry_q     <= retry;
      retry_cls_q <= ctl.req_cls;
      for (int c = 0; c < NUM_CLS; c++) held_q[c] <= held_agent_d[c] + held_io_d[c];
    end
  end

  assign qos.retry_valid = retry_q;
  assign qos.retry_cls   = retry_cls_q;

  always_comb begin
    for (int c = 0; c < NUM_CLS; c++) qos.held[c] = held_q[c];
  end

  // ---- Credit error report --------------------------------------------------
  logic     err_q;
  err_rec_t err_rec_q;

  always_ff @(posedge clk) begin
    if (!rst_n) err_q <= 1'b0;
    else err_q <= cred_err;
  end

  always_ff @(posedge clk) begin
    if (cred_err) begin
      err_rec_q           <= '0;
      err_rec_q.cls       <= ERR_PROTO;
      err_rec_q.detail    <= PE_CREDIT;
      err_rec_q.line      <= addr_line(ctl.req_addr);
      err_rec_q.src_valid <= 1'b1;
      err_rec_q.src       <= ERR_SRC_W'(ctl.req_src);
    end
  end

  assign err.valid = err_q;
  assign err.rec   = err_rec_q;

  // ---- Response queue -------------------------------------------------------
  // The answer to a request always finds room, because req_ready asks for two
  // free slots, and a grant is queued behind it in the same cycle.
  flit_hdr_t              answer_hdr;
  flit_hdr_t              grant_hdr;
  logic                   answer_push;
  logic                   rsp_valid;
  logic                   rsp_ready;
  flit_hdr_t              rsp_hdr;
  logic                   rspq_pop;
  logic      [RPTR_W-1:0] grant_slot;

  always_comb begin
    answer_hdr        = '0;
    answer_hdr.opcode = err_rsp ? OP_COMP : OP_RETRY;
    answer_hdr.dst    = ctl.req_src;
    answer_hdr.txn    = ctl.req_txn;
    answer_hdr.addr   = ctl.req_addr;
    answer_hdr.cls    = err_rsp ? '0 : ctl.req_cls;
    answer_hdr.err    = err_rsp;

    grant_hdr         = '0;
    grant_hdr.opcode  = OP_CREDIT_GRANT;
    grant_hdr.dst     = pick_src;
    grant_hdr.cls     = pick_cls;
  end

  assign answer_push   = retry | err_rsp;
  assign grant_slot    = rspq_wr + RPTR_W'(answer_push);
  assign rsp_valid     = rspq_count != '0;
  assign rsp_ready     = rsp_out.ready;
  assign rsp_hdr       = rspq_mem[rspq_rd];
  assign rspq_pop      = rsp_valid & rsp_ready;
  assign ctl.req_ready = rspq_count <= (RPTR_W + 1)'(RSPQ_DEPTH - 2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rspq_count <= '0;
      rspq_wr    <= '0;
      rspq_rd    <= '0;
      for (int i = 0; i < RSPQ_DEPTH; i++) rspq_mem[i] <= '0;
    end else begin
      rspq_count <= rspq_count + (RPTR_W + 1)'(answer_push) + (RPTR_W + 1)'(grant)
                    - (RPTR_W + 1)'(rspq_pop);
      rspq_wr <= rspq_wr + RPTR_W'(answer_push) + RPTR_W'(grant);
      if (rspq_pop) rspq_rd <= rspq_rd + 1'b1;
      if (answer_push) rspq_mem[rspq_wr] <= answer_hdr;
      if (grant) rspq_mem[grant_slot] <= grant_hdr;
    end
  end

  assign rsp_out.valid = rsp_valid;
  assign rsp_out.hdr   = rsp_hdr;
  assign rsp_out.data  = '0;

  // Completion pulses are for data messages, which this queue never sends. The
  // map is applied by the ingress and the I/O unit, and the memory QoS value
  // is stored by the trackers. pick_valid is read by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_in;
  assign unused_in = ^{rsp_out.done, rsp_out.done_tid, qos.map, qos.mem_qos, pick_valid};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
