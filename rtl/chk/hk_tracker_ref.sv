// ============================================================================
// hk_tracker_ref.sv  Tracker and grant reference from port events
// ============================================================================

module hk_tracker_ref
  import hk_pkg::*;
#(
    parameter int HEAD_WAIT_MAX = 2 * NUM_TRK + 4
) (
    input logic clk,
    input logic rst_n,

    // Requests and their answers
    input logic      req_valid,
    input logic      req_ready,
    input logic      req_bad,
    input logic      req_credit,
    input cls_t      req_cls,
    input agent_t    req_src,
    input logic      rsp_valid,
    input logic      rsp_ready,
    // Only the fields the reference compares are read from headers and operations
    /* verilator lint_off UNUSEDSIGNAL */
    input flit_hdr_t rsp_hdr,
    /* verilator lint_on UNUSEDSIGNAL */

    // Allocation
    input logic     n_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input lk_op_t   n_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     n_take,
    input logic     n_kill,
    input logic     alloc_valid,
    input tid_t     alloc_tid,
    input logic     rc_valid,
    input line_t    rc_line,
    input logic     rc_ok,
    input tid_t     rc_tid,
    input logic     cl_valid,
    input tid_t     cl_tid,
    input line_t    cl_line,
    input logic     cl_ok,
    input logic     wk_valid,
    input line_t    wk_line,
    input logic     wk_ok,
    input logic     wk_queued,
    input logic     io_free_valid,
    input tid_t     io_free_tid,

    // Lookups and decisions
    input logic   q_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input lk_op_t q_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   q_take,
    input logic   hold_valid,
    input tid_t   hold_tid,
    input logic   replay_valid,
    input tid_t   replay_tid,
    input logic   park_valid,
    input tid_t   park_tid,
    input logic   inst_valid,
    input tid_t   inst_tid,
    input tid_t   inst_aux,
    input logic   rel_pass_valid,
    input tid_t   rel_pass_tid,
    input logic   rel_valid [2],
    input tid_t   rel_tid   [2],

    // Entry view
    input tid_mask_t ent_valid,
    input line_t     ent_line  [NUM_TRK],

    // Properties
    output logic ok_alloc,
    output logic ok_order,
    output logic ok_head,
    output logic ok_grant_order,

    // Environment obligations
    output logic env_req,
    output logic env_decide,
    output logic env_release,
    output logic env_recall,
    output logic env_io_free
);

  localparam int GRANT_DEPTH = NUM_AGENTS * MAX_AGENT_REQ;
  localparam int GPTR_W = $clog2(GRANT_DEPTH);
  localparam int HCNT_W = $clog2(HEAD_WAIT_MAX + 2);
  localparam int AREQ_W = $clog2(MAX_AGENT_REQ + 1) + 1;

  // ---- Tracker states ---------------------------------------------------------
  // WAIT needs a lookup once no tracker is ahead of it, PIPE has been taken
  // by the pipeline and waits for its decision, CLAIM waits for the install
  // pass of its recall.
  typedef enum logic [2:0] {
    ST_FREE   = 3'd0,
    ST_WAIT   = 3'd1,
    ST_PIPE   = 3'd2,
    ST_ACTIVE = 3'd3,
    ST_PARKED = 3'd4,
    ST_CLAIM  = 3'd5
  } ref_state_e;

  function automatic tid_mask_t tid_bit(tid_t t);
    return tid_mask_t'(1) << t;
  endfunction

  ref_state_e              st          [NUM_TRK];
  tid_mask_t               sv;
  tid_mask_t               ahead       [NUM_TRK];
  line_t                   line_s      [NUM_TRK];
  tid_mask_t               fresh;
  tid_mask_t               keep;
  tid_mask_t               install;
  tid_mask_t               pass_s;
  tid_t                    aux_s       [NUM_TRK];
  logic                    pend_v;
  tid_t                    pend_tid;
  logic                    n_fire_q;
  logic                    n_head_q;
  logic      [HCNT_W-1:0]  hcnt        [NUM_TRK];

  // ---- Events -------------------------------------------------------------------
  logic      req_fire;
  logic      retry;
  logic      grant_out;
  logic      rec_alloc;
  logic      rec_active;
  line_t     rec_line;
  tid_mask_t rel_m;
  tid_mask_t live;
  tid_mask_t new_ahead;
  tid_mask_t rec_ahead;
  tid_mask_t q_m;

  assign req_fire   = req_valid & req_ready;
  assign retry      = req_fire & ~req_bad & ~req_credit & ~n_valid;
  assign grant_out  = rsp_valid & rsp_ready & (rsp_hdr.opcode == OP_CREDIT_GRANT);
  assign rec_alloc  = rc_ok | cl_ok | wk_ok;
  assign rec_active = rc_ok | (wk_ok & ~wk_queued);
  assign rec_line   = rc_valid ? rc_line : wk_valid ? wk_line : cl_line;
  assign q_m        = (q_valid & q_take) ? tid_bit(q_op.tid) : '0;

  always_comb begin
    rel_m = '0;
    for (int k = 0; k < 2; k++) if (rel_valid[k]) rel_m = rel_m | tid_bit(rel_tid[k]);
  end

  // Trackers that stay valid past this cycle, and the list order a new entry
  // takes: a request goes behind every tracker of its line, a queued recall
  // directly behind the line's head.
  assign live = sv & ~rel_m;

  always_comb begin
    new_ahead = '0;
    rec_ahead = '0;
    for (int i = 0; i < NUM_TRK; i++) begin
      if (live[i] && line_s[i] == n_op.line) new_ahead[i] = 1'b1;
      if (live[i] && line_s[i] == rec_line && ahead[i] == '0) rec_ahead[i] = 1'b1;
    end
    if (rec_alloc && !rec_active && rec_line == n_op.line) new_ahead = new_ahead | tid_bit(rc_tid);
  end

  // ---- Shadow lists -----------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sv       <= '0;
      fresh    <= '0;
      keep     <= '0;
      install  <= '0;
      pass_s   <= '0;
      pend_v   <= 1'b0;
      pend_tid <= '0;
      n_fire_q <= 1'b0;
      n_head_q <= 1'b0;
      for (int i = 0; i < NUM_TRK; i++) begin
        st[i]    <= ST_FREE;
        ahead[i] <= '0;
      end
    end else begin
      fresh    <= q_m | ((n_valid && n_take) ? tid_bit(n_op.tid) : '0);
      pend_v   <= rec_alloc & n_valid;
      pend_tid <= n_op.tid;
      n_fire_q <= n_valid & n_take;
      n_head_q <= new_ahead == '0;

      for (int i = 0; i < NUM_TRK; i++) begin
        ahead[i] <= ahead[i] & ~rel_m;

        // Releases
        if (rel_m[i]) begin
          sv[i]      <= 1'b0;
          st[i]      <= ST_FREE;
          install[i] <= 1'b0;
          pass_s[i]  <= 1'b0;
        end

        // Requests and I/O operations
        if (n_valid && n_op.tid == tid_t'(i)) begin
          sv[i]      <= 1'b1;
          ahead[i]   <= new_ahead;
          line_s[i]  <= n_op.line;
          install[i] <= 1'b0;
          st[i]      <= (n_take && new_ahead == '0) ? ST_PIPE : ST_WAIT;
          if (n_op.kind == LK_IO && n_op.opcode == OP_IO_READ) keep[i] <= 1'b1;
        end

        // Recalls
        if (rec_alloc && rc_tid == tid_t'(i)) begin
          sv[i]      <= 1'b1;
          ahead[i]   <= rec_active ? '0 : rec_ahead;
          line_s[i]  <= rec_line;
          install[i] <= cl_ok;
          aux_s[i]   <= cl_tid;
          st[i]      <= rec_active ? ST_ACTIVE : ST_WAIT;
        end else if (rec_alloc && !rec_active && live[i] && line_s[i] == rec_line
                     && ahead[i] != '0) begin
          ahead[i] <= (ahead[i] & ~rel_m) | tid_bit(rc_tid);
        end

        // Lookups and decisions
        if (!rel_m[i]) begin
          if (q_m[i]) st[i] <= ST_PIPE;
          if (hold_valid && hold_tid == tid_t'(i)) st[i] <= ST_ACTIVE;
          if (replay_valid && replay_tid == tid_t'(i)) st[i] <= ST_WAIT;
          if (park_valid && park_tid == tid_t'(i)) st[i] <= ST_PARKED;
          if (cl_ok && cl_tid == tid_t'(i)) st[i] <= ST_CLAIM;
          if (inst_valid && (inst_tid == tid_t'(i) || inst_aux == tid_t'(i))) st[i] <= ST_ACTIVE;
          if (hold_valid && hold_tid == tid_t'(i)) pass_s[i] <= 1'b0;
          if (rel_pass_valid && rel_pass_tid == tid_t'(i)) begin
            st[i]     <= ST_WAIT;
            pass_s[i] <= 1'b1;
          end
        end

        if (io_free_valid && io_free_tid == tid_t'(i)) keep[i] <= 1'b0;
      end
    end
  end

  // ---- Allocation ---------------------------------------------------------------
  // Every allocation takes a free tracker of its class, the two allocations of
  // one cycle differ, the entry view equals the shadow, and each allocation
  // is announced once, a recall before a request of the same cycle.
  logic      alloc_free;
  logic      view_same;
  logic      pulse_ok;
  tid_mask_t free_m;

  assign free_m = ~sv & ~keep;

  always_comb begin
    alloc_free = 1'b1;
    if (n_valid && (!free_m[n_op.tid] || int'(n_op.tid) >= NUM_GEN_TRK)) alloc_free = 1'b0;
    if (rec_alloc && !free_m[rc_tid]) alloc_free = 1'b0;
    if (rec_alloc && n_valid && rc_tid == n_op.tid) alloc_free = 1'b0;

    view_same = ent_valid == sv;
    for (int i = 0; i < NUM_TRK; i++) begin
      if (sv[i] && ent_line[i] != line_s[i]) view_same = 1'b0;
    end

    if (rec_alloc) pulse_ok = alloc_valid && alloc_tid == rc_tid;
    else if (pend_v) pulse_ok = alloc_valid && alloc_tid == pend_tid;
    else if (n_valid) pulse_ok = alloc_valid && alloc_tid == n_op.tid;
    else pulse_ok = !alloc_valid;
  end

  assign ok_alloc = alloc_free & view_same & pulse_ok;

  // ---- List order -------------------------------------------------------------------
  // Only a tracker with nothing ahead of it looks up, and only when it waits
  // for a lookup or a wake-up. An early lookup of a new request is killed
  // exactly when the request is not the head of its line.
  logic order_q;
  logic order_n;

  always_comb begin
    order_q = 1'b1;
    if (q_valid && q_take) begin
      if (!sv[q_op.tid] || ahead[q_op.tid] != '0) order_q = 1'b0;
      if (st[q_op.tid] != ST_WAIT && st[q_op.tid] != ST_PARKED) order_q = 1'b0;
      if (q_op.line != line_s[q_op.tid]) order_q = 1'b0;
      if ((q_op.kind == LK_INSTALL) != install[q_op.tid]) order_q = 1'b0;
      if (q_op.kind == LK_INSTALL && q_op.aux_tid != aux_s[q_op.tid]) order_q = 1'b0;
      if ((q_op.kind == LK_RELEASE) != pass_s[q_op.tid]) order_q = 1'b0;
    end
  end

  assign order_n  = n_kill == (n_fire_q & ~n_head_q);
  assign ok_order = order_q & order_n;

  // ---- Head wait ------------------------------------------------------------------
  // Counts the cycles in which a head waits for its lookup and the pipeline
  // does not hold back the offered lookup.
  tid_mask_t need;
  logic      q_stall;
  logic      head_late;

  assign q_stall = q_valid & ~q_take;

  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) need[i] = sv[i] && st[i] == ST_WAIT && ahead[i] == '0;
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_TRK; i++) begin
      if (!rst_n || !need[i] || q_m[i] || rel_m[i]) hcnt[i] <= '0;
      else if (!q_stall && int'(hcnt[i]) <= HEAD_WAIT_MAX) hcnt[i] <= hcnt[i] + 1'b1;
    end
  end

  always_comb begin
    head_late = 1'b0;
    for (int i = 0; i < NUM_TRK; i++) if (int'(hcnt[i]) > HEAD_WAIT_MAX) head_late = 1'b1;
  end

  assign ok_head = ~head_late;

  // ---- Grant order ------------------------------------------------------------------
  // Requesters of each class in the order of their Retries. Every CreditGrant
  // that leaves goes to the requester of the oldest Retry of its class not
  // yet answered.
  agent_t              gq        [NUM_CLS] [GRANT_DEPTH];
  logic   [GPTR_W:0]   gq_count  [NUM_CLS];
  logic   [GPTR_W-1:0] gq_wr     [NUM_CLS];
  logic   [GPTR_W-1:0] gq_rd     [NUM_CLS];
  cls_t                grant_cls;

  assign grant_cls = rsp_hdr.cls;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLS; c++) begin
      if (!rst_n) begin
        gq_count[c] <= '0;
        gq_wr[c]    <= '0;
        gq_rd[c]    <= '0;
      end else begin
        gq_count[c] <= gq_count[c] + (GPTR_W + 1)'(retry && req_cls == cls_t'(c))
            - (GPTR_W + 1)'(grant_out && grant_cls == cls_t'(c) && gq_count[c] != '0);
        if (retry && req_cls == cls_t'(c)) gq_wr[c] <= gq_wr[c] + 1'b1;
        if (grant_out && grant_cls == cls_t'(c) && gq_count[c] != '0) gq_rd[c] <= gq_rd[c] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLS; c++) if (retry && req_cls == cls_t'(c)) gq[c][gq_wr[c]] <= req_src;
  end

  assign ok_grant_order = ~grant_out
      | (gq_count[grant_cls] != '0 && rsp_hdr.dst == gq[grant_cls][gq_rd[grant_cls]]);

  // ---- Agent obligations --------------------------------------------------------------
  // Retried requests and unspent grants per agent (agent rules 1 and 7). A
  // request with credit set is sent only with a grant in hand and a request
  // retried, and an agent has at most MAX_AGENT_REQ retried requests.
  logic [AREQ_W-1:0] retried[NUM_AGENTS];
  logic [AREQ_W-1:0] unspent[NUM_AGENTS];
  logic              spend;

  assign spend = req_fire & req_credit;

  always_ff @(posedge clk) begin
    for (int a = 0; a < NUM_AGENTS; a++) begin
      if (!rst_n) begin
        retried[a] <= '0;
        unspent[a] <= '0;
      end else begin
        retried[a] <= retried[a] + AREQ_W'(retry && req_src == agent_t'(a))
            - AREQ_W'(spend && req_src == agent_t'(a));
        unspent[a] <= unspent[a] + AREQ_W'(grant_out && rsp_hdr.dst == agent_t'(a))
            - AREQ_W'(spend && req_src == agent_t'(a));
      end
    end
  end

  assign env_req = ~req_valid | (req_credit ? (retried[req_src] != '0 && unspent[req_src] != '0)
                                            : (int'(retried[req_src]) < MAX_AGENT_REQ));

  // ---- Pipeline obligations -----------------------------------------------------------
  // A decision names a tracker the pipeline has held for at least a cycle,
  // an install pass names its recall and the claiming miss, and a release
  // names a head that is not waiting for a lookup or an install. A release
  // pass returns an active head to the lookup queue.
  function automatic logic decided(tid_t t);
    return sv[t] && st[t] == ST_PIPE && !fresh[t];
  endfunction

  // An install pass also holds the way for its claiming miss, in the same
  // cycle.
  logic dec_ok;
  logic rel_ok;
  logic hold_inst;

  assign hold_inst = hold_valid & inst_valid & (hold_tid == inst_aux);

  always_comb begin
    dec_ok = 3'(hold_valid && !hold_inst) + 3'(replay_valid) + 3'(park_valid) + 3'(inst_valid)
        <= 3'd1;
    if (hold_valid && !hold_inst && !decided(hold_tid)) dec_ok = 1'b0;
    if (replay_valid && !decided(replay_tid)) dec_ok = 1'b0;
    if (park_valid && (!decided(park_tid) || install[park_tid])) dec_ok = 1'b0;
    if (cl_valid && (!decided(cl_tid) || install[cl_tid])) dec_ok = 1'b0;
    if (cl_valid && ((hold_valid && hold_tid == cl_tid)
                     || (inst_valid && (inst_tid == cl_tid || inst_aux == cl_tid))))
      dec_ok = 1'b0;
    if (cl_ok && ((replay_valid && replay_tid == cl_tid) || (park_valid && park_tid == cl_tid)))
      dec_ok = 1'b0;
    if (inst_valid && (!decided(inst_tid) || !install[inst_tid] || aux_s[inst_tid] != inst_aux
                       || st[inst_aux] != ST_CLAIM))
      dec_ok = 1'b0;

    // A release pass is asked for by an active head with no other operation
    if (rel_pass_valid && (!sv[rel_pass_tid] || ahead[rel_pass_tid] != '0
                           || st[rel_pass_tid] != ST_ACTIVE || install[rel_pass_tid]
                           || (hold_valid && hold_tid == rel_pass_tid)))
      dec_ok = 1'b0;

    rel_ok = !(rel_valid[0] && rel_valid[1] && rel_tid[0] == rel_tid[1]);
    for (int k = 0; k < 2; k++) begin
      if (rel_valid[k]) begin
        if (!sv[rel_tid[k]] || ahead[rel_tid[k]] != '0) rel_ok = 1'b0;
        if (st[rel_tid[k]] != ST_ACTIVE && !decided(rel_tid[k])) rel_ok = 1'b0;
        if (install[rel_tid[k]] && st[rel_tid[k]] != ST_ACTIVE) rel_ok = 1'b0;
        if (rel_pass_valid && rel_pass_tid == rel_tid[k]) rel_ok = 1'b0;
        if ((hold_valid && hold_tid == rel_tid[k]) || (replay_valid && replay_tid == rel_tid[k])
            || (park_valid && park_tid == rel_tid[k]) || (cl_valid && cl_tid == rel_tid[k])
            || (inst_valid && (inst_tid == rel_tid[k] || inst_aux == rel_tid[k])))
          rel_ok = 1'b0;
      end
    end
  end

  assign env_decide  = dec_ok;
  assign env_release = rel_ok;
  assign env_recall  = 2'(rc_valid) + 2'(cl_valid) + 2'(wk_valid) <= 2'd1;
  assign env_io_free = ~io_free_valid | (keep[io_free_tid] & ~sv[io_free_tid]);

endmodule
