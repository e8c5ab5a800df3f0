// ============================================================================
// hk_tracker_chk.sv  Tracker list and issue assertions
// ============================================================================

module hk_tracker_chk
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Request handshake
    input logic      req_valid,
    input logic      req_ready,
    input flit_hdr_t req_hdr,

    // Entries and wait lists
    input tid_mask_t           ent_v,
    input tid_mask_t           io_keep,
    input tid_mask_t           io_q,
    input line_t               line_q  [NUM_TRK],
    input tid_t                next_q  [NUM_TRK],
    input tid_mask_t           tail_q,
    input tid_mask_t           wait_m,
    input tid_mask_t           ready_m,
    input tid_mask_t           claim_v,
    input tid_mask_t           inst_q,
    input tid_t                aux_q   [NUM_TRK],
    input logic      [TID_W:0] gen_free,

    // Class partition
    input tid_mask_t part_q,
    input cls_t      cls_q      [NUM_TRK],
    input trk_cnt_t  held_agent [NUM_CLS],
    input trk_cnt_t  held_io    [NUM_CLS],
    input trk_cnt_t  promised   [NUM_CLS],

    // Operations
    input tid_mask_t rel_m,
    input logic      rel_valid  [      2],
    input tid_t      rel_tid    [      2],
    input ack_cnt_t  ack_base   [NUM_TRK],
    input ack_cnt_t  ack_dec_n  [NUM_TRK],
    input tid_mask_t ack_zero_q,
    input tid_mask_t new_m,
    input tid_mask_t rec_m,
    input logic      rc_valid,
    input logic      cl_ok,
    input logic      rc_ok,
    input logic      req_alloc,
    input logic      rec_alloc,
    input logic      pend_v,
    input logic      alloc_valid,

    // Recall queue
    input logic                        wk_valid,
    input tid_mask_t                   free_m,
    input tid_t                        rec_tid,
    input logic                        rec_gen,
    input tkt_mask_t                   tkt_v,
    input tkt_mask_t                   tkt_asg,
    input logic signed [RSV_CNT_W+1:0] spare,
    input logic                        s5_held,
    input logic                        s5_asg,
    input logic                        ev_v,
    input logic                        ev_asg,
    input tkt_t                        ev_tkt,
    input tkt_mask_t                   tkt_take_m,
    input tkt_mask_t                   tkt_give_m,
    input tkt_mask_t                   tkt_pass_m,
    input tkt_mask_t                   tkt_end_m,
    input tkt_mask_t                   tkt_stop_m,
    /* verilator lint_off UNUSEDSIGNAL */  // recall trackers never park
    input tid_mask_t                   wake_m,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        rec_avail,

    // Lookup issue
    input logic q_valid,
    input logic q_fire,
    input logic cand_valid,
    input tid_t cand_tid,
    input tid_t q_op_tid,
    input logic n_fire,
    input logic n_kill_q,

    // Port events of the reference lists
    input logic      req_bad,
    input logic      rsp_valid,
    input logic      rsp_ready,
    input flit_hdr_t rsp_hdr,
    input logic      n_valid,
    input lk_op_t    n_op,
    input logic      n_take,
    input logic      n_kill,
    input tid_t      alloc_tid,
    input line_t     rc_line,
    input tid_t      rc_tid,
    input logic      cl_valid,
    input tid_t      cl_tid,
    input line_t     cl_line,
    input line_t     wk_line,
    input logic      wk_ok,
    input logic      wk_queued,
    input logic      io_free_valid,
    input tid_t      io_free_tid,
    input lk_op_t    q_op,
    input logic      q_take,
    input logic      hold_valid,
    input tid_t      hold_tid,
    input logic      replay_valid,
    input tid_t      replay_tid,
    input logic      park_valid,
    input tid_t      park_tid,
    input logic      inst_valid,
    input tid_t      inst_tid,
    input tid_t      inst_aux,
    input logic      rel_pass_valid,
    input tid_t      rel_pass_tid,
    input tid_mask_t  ent_valid,
    input line_t      ent_line     [NUM_TRK],
    input stash_req_t ent_stash    [NUM_TRK]
);

  // Two batches of 64 trackers at most
  localparam int ISSUE_BOUND = 2 * NUM_TRK;
  localparam int PASS_W = $clog2(ISSUE_BOUND + 2);

  // ---- Handshakes -----------------------------------------------------------
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
      req_hdr
  ))
  else $error("request withdrawn or changed while not ready");

  a_n_kill :
  assert property (@(posedge clk) disable iff (!rst_n) n_kill_q |-> $past(n_fire))
  else $error("n_kill without an n_take in the previous cycle");

  a_q_op :
  assert property (@(posedge clk) disable iff (!rst_n)
    q_valid |-> q_op_tid == cand_tid && ent_v[cand_tid])
  else $error("offered lookup does not match its tracker");

  a_cand_ready :
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid |-> ready_m[cand_tid])
  else $error("lookup candidate %0d is not ready", cand_tid);

  a_alloc_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    (req_alloc || rec_alloc || pend_v) |-> alloc_valid)
  else $error("allocation without a pulse");

  a_pend :
  assert property (@(posedge clk) disable iff (!rst_n) pend_v |-> !req_alloc && !rec_alloc)
  else $error("allocation while a request pulse is pending");

  a_rec_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(rc_ok && cl_ok) && !(cl_ok && rc_valid))
  else $error("recall and claim allocated together");

  // ---- Releases -------------------------------------------------------------
  a_rel_head :
  assert property (@(posedge clk) disable iff (!rst_n) (rel_m & ~(ent_v & ~wait_m)) == '0)
  else $error("release of a free or waiting tracker: %h", rel_m);

  a_rel_two :
  assert property (@(posedge clk) disable iff (!rst_n)
    rel_valid[0] && rel_valid[1] |-> rel_tid[0] != rel_tid[1])
  else $error("two releases of tracker %0d", rel_tid[0]);

  // ---- Wait lists -----------------------------------------------------------
  // Every list is a chain from a head through waiting trackers of the same line
  // to its tail. A tracker that becomes a head at allocation must be the only
  // tracker of its line, so no line ever has two chains.
  tid_mask_t           prev_v;
  tid_mask_t           head_m;
  tid_mask_t           born_head;
  logic      [    1:0] pred_cnt     [NUM_TRK];
  logic                bad_link;
  logic                bad_pred;
  logic                bad_claim;
  logic                dup_head;
  logic      [TID_W:0] free_gen_cnt;
  logic      [TID_W:0] head_cnt;
  logic      [TID_W:0] tail_cnt;
  tid_t                born_lo;
  tid_t                born_hi;

  always_ff @(posedge clk) begin
    if (!rst_n) prev_v <= '0;
    else prev_v <= ent_v;
  end

  assign head_m    = ent_v & ~wait_m;
  assign born_head = head_m & ~prev_v;

  always_comb begin
    bad_link     = 1'b0;
    bad_pred     = 1'b0;
    bad_claim    = 1'b0;
    dup_head     = 1'b0;
    free_gen_cnt = '0;
    head_cnt     = '0;
    tail_cnt     = '0;
    born_lo      = '0;
    born_hi      = '0;
    for (int i = 0; i < NUM_TRK; i++) pred_cnt[i] = '0;

    for (int i = 0; i < NUM_TRK; i++) begin
      if (i < NUM_GEN_TRK && !ent_v[i] && !io_keep[i]) free_gen_cnt = free_gen_cnt + 1'b1;
      if (head_m[i]) head_cnt = head_cnt + 1'b1;
      if (ent_v[i] && tail_q[i]) tail_cnt = tail_cnt + 1'b1;
      if (ent_v[i] && !tail_q[i]) begin
        if (!ent_v[next_q[i]] || !wait_m[next_q[i]] || line_q[next_q[i]] != line_q[i])
          bad_link = 1'b1;
        if (pred_cnt[next_q[i]] != 2'd3) pred_cnt[next_q[i]] = pred_cnt[next_q[i]] + 1'b1;
      end
      if (ent_v[i] && inst_q[i] && !claim_v[aux_q[i]]) bad_claim = 1'b1;
    end

    for (int i = NUM_TRK - 1; i >= 0; i--) if (born_head[i]) born_lo = tid_t'(i);
    for (int i = 0; i < NUM_TRK; i++) if (born_head[i]) born_hi = tid_t'(i);

    for (int i = 0; i < NUM_TRK; i++) begin
      if (wait_m[i] && pred_cnt[i] != 2'd1) bad_pred = 1'b1;
      if (head_m[i] && pred_cnt[i] != 2'd0) bad_pred = 1'b1;
      if (ent_v[i] && born_head != '0) begin
        if (tid_t'(i) != born_lo && line_q[i] == line_q[born_lo]) dup_head = 1'b1;
        if (tid_t'(i) != born_hi && line_q[i] == line_q[born_hi]) dup_head = 1'b1;
      end
    end
  end

  a_one_head :
  assert property (@(posedge clk) disable iff (!rst_n) !dup_head)
  else $error("new head tracker on a line that already has one");

  a_one_tail :
  assert property (@(posedge clk) disable iff (!rst_n) head_cnt == tail_cnt)
  else $error("%0d list heads but %0d tails", head_cnt, tail_cnt);

  a_links :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_link && !bad_pred)
  else $error("broken wait-list link");

  a_claims :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_claim)
  else $error("install pass without its claim");

  // ---- Class holds ------------------------------------------------------------
  // The partition's held counts are those of the trackers: agent requests
  // and their promised trackers, and I/O operations until the I/O free.
  logic class_ok;

  always_comb begin
    int n_agent[NUM_CLS];
    int n_io   [NUM_CLS];
    for (int c = 0; c < NUM_CLS; c++) begin
      n_agent[c] = 0;
      n_io[c]    = 0;
    end
    class_ok = (part_q & ~GEN_TRK_MASK) == '0;
    for (int i = 0; i < NUM_GEN_TRK; i++) begin
      if (part_q[i] && ent_v[i] && !io_q[i]) n_agent[cls_q[i]]++;
      if (part_q[i] && (ent_v[i] || io_keep[i]) && io_q[i]) n_io[cls_q[i]]++;
    end
    for (int c = 0; c < NUM_CLS; c++) begin
      if (int'(held_agent[c]) != n_agent[c] + int'(promised[c])) class_ok = 1'b0;
      if (int'(held_io[c]) != n_io[c]) class_ok = 1'b0;
    end
  end

  a_class_held :
  assert property (@(posedge clk) disable iff (!rst_n) class_ok)
  else $error("held counts of the partition differ from the trackers");

  a_gen_free :
  assert property (@(posedge clk) disable iff (!rst_n) gen_free == free_gen_cnt)
  else $error("free general count %0d, trackers free %0d", gen_free, free_gen_cnt);

  // ---- I/O tracker limit ----------------------------------------------------
  logic [TID_W:0] io_held;

  always_comb begin
    io_held = '0;
    for (int i = 0; i < NUM_TRK; i++) begin
      if ((ent_v[i] && io_q[i]) || io_keep[i]) io_held = io_held + 1'b1;
    end
  end

  a_io_limit :
  assert property (@(posedge clk) disable iff (!rst_n) io_held <= (TID_W + 1)'(IO_TRK_MAX))
  else $error("%0d trackers held by I/O operations", io_held);

  // ---- Ack counters ---------------------------------------------------------
  logic ack_under;

  always_comb begin
    ack_under = 1'b0;
    for (int i = 0; i < NUM_TRK; i++) begin
      if (ack_dec_n[i] > ack_base[i]) ack_under = 1'b1;
    end
  end

  a_ack_under :
  assert property (@(posedge clk) disable iff (!rst_n) !ack_under)
  else $error("ack counter decremented at zero");

  a_ack_clear :
  assert property (@(posedge clk) disable iff (!rst_n) ((new_m | rec_m) & ~ack_zero_q) == '0)
  else $error("tracker allocated with a nonzero ack counter: %h", (new_m | rec_m) & ~ack_zero_q);

  // ---- Issue bound ----------------------------------------------------------
  // Counts lookups issued past each ready tracker.
  logic [PASS_W-1:0] passed[NUM_TRK];
  logic late;

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_TRK; i++) begin
      if (!rst_n || !ready_m[i] || (q_fire && cand_tid == tid_t'(i))) passed[i] <= '0;
      else if (q_fire && passed[i] <= PASS_W'(ISSUE_BOUND)) passed[i] <= passed[i] + 1'b1;
    end
  end

  always_comb begin
    late = 1'b0;
    for (int i = 0; i < NUM_TRK; i++) if (passed[i] > PASS_W'(ISSUE_BOUND)) late = 1'b1;
  end

  a_issue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !late)
  else $error("ready tracker passed over by more than %0d lookups", ISSUE_BOUND);

  // ---- Recall queue -----------------------------------------------------------------
  // The queue is checked from its pulses, the trackers' lifetimes and the
  // releases: the holders, the order of gifts by take, the port holds, and
  // the bound of ceil(k / 8) rounds of A + L + 40 cycles. A and L are the
  // longest head times seen so far, ongoing ones included, of the trackers
  // of transactions and of the recall trackers. A counts no cycle in which
  // the tracker's own ticket waits, so a ticket held back past its bound
  // cannot lengthen its own round.
  localparam int ROUND_PASS = 40;
  localparam int LIFE_W = 16;
  localparam int STAMP_W = 32;
  localparam int WAIT_W = 24;

  function automatic int popcount_tid(tid_mask_t x);
    int n;
    n = 0;
    for (int i = 0; i < NUM_TRK; i++) n += int'(x[i]);
    return n;
  endfunction

  function automatic int popcount_tkt(tkt_mask_t x);
    int n;
    n = 0;
    for (int i = 0; i < NUM_TICKET; i++) n += int'(x[i]);
    return n;
  endfunction

  function automatic int rounds_of(int position);
    return (position + NUM_RECALL_TRK - 1) / NUM_RECALL_TRK;
  endfunction

  a_tkt_spare :
  assert property (@(posedge clk) disable iff (!rst_n) int'(spare) == popcount_tid(
      free_m & ~GEN_TRK_MASK
  ) - popcount_tkt(
      tkt_asg
  ))
  else $error("recall queue spare count %0d does not match the free reserved trackers", spare);

  a_tkt_given :
  assert property (@(posedge clk) disable iff (!rst_n) (tkt_asg & ~tkt_v) == '0)
  else $error("recall tracker given to a ticket not in the queue");

  a_tkt_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) (tkt_asg & tkt_stop_m & ~tkt_pass_m) == '0)
  else $error("recall tracker held for a parked miss");

  logic tkt_dead;

  always_comb begin
    tkt_dead = 1'b0;
    for (int i = 0; i < NUM_GEN_TRK; i++) if (tkt_v[i] && !ent_v[i]) tkt_dead = 1'b1;
  end

  a_tkt_live :
  assert property (@(posedge clk) disable iff (!rst_n) !tkt_dead)
  else $error("ticket held for a free general tracker");

  a_tkt_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    s5_asg |-> !rel_valid[0] && !rel_valid[1] && !req_alloc && !pend_v)
  else $error("release or request allocation under a pass holding a recall tracker");

  a_tkt_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_alloc && s5_asg |-> !rec_gen && int'(rec_tid) >= NUM_GEN_TRK && free_m[rec_tid])
  else $error("ticket holder took tracker %0d, not a free reserved one", rec_tid);

  a_tkt_free_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_alloc && !s5_held |-> (tkt_v & ~tkt_asg & ~tkt_stop_m) == '0)
  else $error("recall tracker taken without a ticket while a ticket that can proceed waits");

  // The walk's line is idle or has a head, and a pass that holds a tracker
  // holds off the releases and requests that could refuse it
  a_tkt_walk_keeps :
  assert property (@(posedge clk) disable iff (!rst_n) !tkt_pass_m[TKT_WALK])
  else $error("the walk's ticket passed its recall tracker on");

  // A free reserved tracker beyond those given waits at most two cycles for a
  // ticket that can proceed, while the oldest such ticket's pass is in P3 and P4
  localparam int GIFT_WAIT_MAX = 2;

  logic [1:0] gift_wait;
  logic       gift_due;

  assign gift_due = spare > 0 && (tkt_v & ~tkt_asg & ~tkt_stop_m & ~tkt_end_m) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n || !gift_due || tkt_give_m != '0) gift_wait <= '0;
    else if (gift_wait != '1) gift_wait <= gift_wait + 1'b1;
  end

  a_tkt_prompt :
  assert property (@(posedge clk) disable iff (!rst_n) int'(gift_wait) <= GIFT_WAIT_MAX)
  else $error("free recall tracker not given for %0d cycles", gift_wait);

  // A tracker held when the pass entered P3 is used or passed on by that pass
  a_tkt_one_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_v && ev_asg |-> tkt_end_m[ev_tkt] || tkt_pass_m[ev_tkt])
  else $error("ticket %0d kept its recall tracker past a pass", ev_tkt);

  a_tkt_pulses :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      tkt_give_m
  ) && $onehot0(
      tkt_take_m | tkt_pass_m | tkt_end_m
  ) && (tkt_give_m & ~tkt_v) == '0 && (tkt_give_m & (tkt_asg | tkt_stop_m)) == '0 &&
      (tkt_take_m & tkt_v) == '0 && ((tkt_pass_m | tkt_end_m) & ~tkt_v) == '0 &&
      (tkt_pass_m & ~tkt_asg) == '0)
  else $error("inconsistent recall queue pulses");

  // ---- Waits ---------------------------------------------------------------------------
  // Take order, each ticket's wait and position, from the pulses alone
  logic      [STAMP_W-1:0] take_count;
  logic      [STAMP_W-1:0] stamp      [NUM_TICKET];
  tkt_mask_t               held_c;
  tkt_mask_t               given_c;
  tkt_mask_t               stop_q;
  tkt_mask_t               waiting;
  logic      [ WAIT_W-1:0] wait_cnt   [NUM_TICKET];
  logic      [STAMP_W-1:0] pos        [NUM_TICKET];
  logic      [STAMP_W-1:0] pos_start  [NUM_TICKET];
  tkt_mask_t               start_m;

  always_comb begin
    start_m = '0;
    for (int t = 0; t < NUM_TICKET; t++) begin
      if (tkt_take_m[t] || tkt_pass_m[t] || (stop_q[t] && !tkt_stop_m[t] && held_c[t]))
        start_m[t] = 1'b1;
      pos_start[t] = 1;
      for (int j = 0; j < NUM_TICKET; j++) begin
        if (j != t && held_c[j] && stamp[j] < (tkt_take_m[t] ? take_count : stamp[t]))
          pos_start[t] = pos_start[t] + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_count <= '0;
      held_c     <= '0;
      given_c    <= '0;
      stop_q     <= '0;
      waiting    <= '0;
      for (int t = 0; t < NUM_TICKET; t++) begin
        stamp[t]    <= '0;
        wait_cnt[t] <= '0;
        pos[t]      <= '0;
      end
    end else begin
      if (tkt_take_m != '0) take_count <= take_count + 1'b1;
      held_c  <= (held_c | tkt_take_m) & ~tkt_end_m;
      given_c <= (given_c | tkt_give_m) & ~tkt_pass_m & ~tkt_end_m;
      stop_q  <= tkt_stop_m;
      for (int t = 0; t < NUM_TICKET; t++) begin
        if (tkt_take_m[t]) stamp[t] <= take_count;

        // A wait runs from its start to the gift while the operation can
        // proceed. An older ticket's pass-on moves it back one place.
        if (tkt_give_m[t] || tkt_end_m[t] || tkt_stop_m[t]) begin
          waiting[t] <= 1'b0;
        end else if (start_m[t]) begin
          waiting[t]  <= 1'b1;
          wait_cnt[t] <= WAIT_W'(1);
          pos[t]      <= pos_start[t];
        end else if (waiting[t]) begin
          if (wait_cnt[t] != '1) wait_cnt[t] <= wait_cnt[t] + 1'b1;
          for (int j = 0; j < NUM_TICKET; j++) begin
            if (tkt_pass_m[j] && j != t && stamp[j] < stamp[t]) pos[t] <= pos[t] + 1;
          end
        end
      end
    end
  end

  // The cycles of a wait, from its start up to its gift or its end
  tid_mask_t own_wait;

  always_comb begin
    own_wait = '0;
    for (int i = 0; i < NUM_GEN_TRK; i++) begin
      own_wait[i] = (start_m[i] || waiting[i]) && !tkt_give_m[i] && !tkt_end_m[i]
          && !tkt_stop_m[i];
    end
  end

  // The walk's ticket as the walk checker sees it
  logic               walk_held;
  logic [STAMP_W-1:0] walk_k;

  assign walk_held = (held_c[TKT_WALK] && !tkt_end_m[TKT_WALK]) || tkt_take_m[TKT_WALK];
  assign walk_k    = start_m[TKT_WALK] ? pos_start[TKT_WALK] : pos[TKT_WALK];

  // ---- Observed lifetimes ---------------------------------------------------------------
  logic      [LIFE_W-1:0] head_life  [NUM_TRK];
  tid_mask_t              recall_kind;
  logic      [LIFE_W-1:0] a_seen;
  logic      [LIFE_W-1:0] l_seen;
  logic      [LIFE_W-1:0] a_now;
  logic      [LIFE_W-1:0] l_now;
  int                     round_now;

  always_comb begin
    a_now = a_seen;
    l_now = l_seen;
    for (int i = 0; i < NUM_TRK; i++) begin
      if (head_m[i] && !recall_kind[i] && head_life[i] > a_now) a_now = head_life[i];
      if (head_m[i] && recall_kind[i] && head_life[i] > l_now) l_now = head_life[i];
    end
  end

  assign round_now = int'(a_now) + int'(l_now) + ROUND_PASS;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_seen      <= '0;
      l_seen      <= '0;
      recall_kind <= '0;
      for (int i = 0; i < NUM_TRK; i++) head_life[i] <= '0;
    end else begin
      a_seen      <= a_now;
      l_seen      <= l_now;
      recall_kind <= (recall_kind & ~new_m) | rec_m;
      for (int i = 0; i < NUM_TRK; i++) begin
        if (!head_m[i]) head_life[i] <= '0;
        else if (!own_wait[i] && head_life[i] != '1) head_life[i] <= head_life[i] + 1'b1;
      end
    end
  end

  // ---- Bound and order --------------------------------------------------------------------
  // Every open wait is held to the bound in each cycle, so a ticket that is
  // never given a tracker fails as soon as its wait outlasts its rounds
  logic bound_bad;
  tkt_t bound_tkt;
  logic order_bad;

  always_comb begin
    bound_bad = 1'b0;
    bound_tkt = '0;
    order_bad = 1'b0;
    for (int t = 0; t < NUM_TICKET; t++) begin
      if (waiting[t] && int'(wait_cnt[t]) > rounds_of(int'(pos[t])) * round_now) begin
        bound_bad = 1'b1;
        bound_tkt = tkt_t'(t);
      end
      if (tkt_give_m[t]) begin
        if (!waiting[t] && !start_m[t]) begin
          bound_bad = 1'b1;
          bound_tkt = tkt_t'(t);
        end
        for (int j = 0; j < NUM_TICKET; j++) begin
          if (j != t && held_c[j] && !given_c[j] && !tkt_stop_m[j] && !tkt_end_m[j]
              && stamp[j] < stamp[t])
            order_bad = 1'b1;
        end
      end
    end
  end

  a_tkt_state :
  assert property (@(posedge clk) disable iff (!rst_n) held_c == tkt_v && given_c == tkt_asg)
  else $error("recall queue state differs from its pulses");

  a_tkt_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_bad)
  else $error("recall tracker given ahead of an older ticket that can proceed");

  a_tkt_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !bound_bad)
  else
    $error(
        "ticket %0d waited %0d cycles in position %0d, A %0d, L %0d",
        bound_tkt,
        wait_cnt[bound_tkt],
        pos[bound_tkt],
        a_now,
        l_now
    );

  // ---- Places ahead and rounds -------------------------------------------------------------
  // The order and round properties of the queue proofs at full size. ahead
  // is the position less the trackers given to older tickets since the start
  // of the wait, a gift in the start cycle included, and it never reaches
  // zero while the ticket waits. gap counts the cycles since the start or the
  // last gift to an older ticket, and a round of A + L + 40 cycles holds it.
  localparam int AHEAD_W = 16;

  logic      [AHEAD_W-1:0] ahead      [NUM_TICKET];
  logic      [ WAIT_W-1:0] gap        [NUM_TICKET];
  tkt_mask_t               older_gift;
  tkt_mask_t               older_pass;

  always_comb begin
    for (int t = 0; t < NUM_TICKET; t++) begin
      older_gift[t] = 1'b0;
      older_pass[t] = 1'b0;
      for (int j = 0; j < NUM_TICKET; j++) begin
        if (j != t && held_c[j] && (tkt_take_m[t] || stamp[j] < stamp[t])) begin
          if (tkt_give_m[j]) older_gift[t] = 1'b1;
          if (tkt_pass_m[j]) older_pass[t] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_TICKET; t++) begin
      if (!rst_n) begin
        ahead[t] <= '0;
        gap[t]   <= '0;
      end else if (tkt_give_m[t] || tkt_end_m[t] || tkt_stop_m[t]) begin
        gap[t] <= '0;
      end else if (start_m[t]) begin
        ahead[t] <= AHEAD_W'(pos_start[t]) - AHEAD_W'(older_gift[t]);
        gap[t]   <= '0;
      end else if (waiting[t]) begin
        if (ahead[t] != '1)
          ahead[t] <= ahead[t] + AHEAD_W'(older_pass[t]) - AHEAD_W'(older_gift[t]);
        if (older_gift[t]) gap[t] <= '0;
        else if (gap[t] != '1) gap[t] <= gap[t] + 1'b1;
      end
    end
  end

  logic ahead_bad;
  logic round_bad;
  tkt_t place_tkt;

  always_comb begin
    ahead_bad = 1'b0;
    round_bad = 1'b0;
    place_tkt = '0;
    for (int t = 0; t < NUM_TICKET; t++) begin
      if (waiting[t] && ahead[t] == '0) begin
        ahead_bad = 1'b1;
        place_tkt = tkt_t'(t);
      end
      if (waiting[t] && int'(gap[t]) >= round_now) begin
        round_bad = 1'b1;
        place_tkt = tkt_t'(t);
      end
    end
  end

  a_tkt_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) !ahead_bad)
  else $error("ticket %0d passed by more gifts to older tickets than its places ahead", place_tkt);

  a_tkt_round :
  assert property (@(posedge clk) disable iff (!rst_n) !round_bad)
  else
    $error(
        "ticket %0d waited %0d cycles without a gift to it or an older ticket, A %0d, L %0d",
        place_tkt,
        gap[place_tkt],
        a_now,
        l_now
    );

  // ---- Wake-ups ------------------------------------------------------------------------------
  // A miss woken from a park counts as waiting from the next cycle, so in
  // that cycle only a pass holding a tracker may be given one.
  logic woke_q;

  always_ff @(posedge clk) begin
    if (!rst_n) woke_q <= 1'b0;
    else woke_q <= (tkt_mask_t'(wake_m[NUM_GEN_TRK-1:0]) & tkt_v & ~tkt_end_m) != '0;
  end

  a_tkt_woken :
  assert property (@(posedge clk) disable iff (!rst_n) woke_q && !s5_held |-> !rec_avail)
  else $error("recall tracker available without a ticket in the cycle after a ticket's wake-up");

  // ---- Heads of queued recalls --------------------------------------------------------------
  // A claim or walk recall queues behind a head whose line the filter holds,
  // which hits and takes no ticket, so no ticket's wait lengthens A.
  logic queued_head_tkt;

  always_comb begin
    queued_head_tkt = 1'b0;
    for (int i = 0; i < NUM_GEN_TRK; i++) begin
      if (head_m[i] && !tail_q[i] && recall_kind[next_q[i]] && wait_m[next_q[i]] && tkt_v[i])
        queued_head_tkt = 1'b1;
    end
  end

  a_tkt_queued_head :
  assert property (@(posedge clk) disable iff (!rst_n) !queued_head_tkt)
  else $error("recall queued behind a head that holds a ticket");

  // ---- Queue coverage -----------------------------------------------------------------------
  logic rec_alloc_q;
  logic s5_asg_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_alloc_q <= 1'b0;
      s5_asg_q    <= 1'b0;
    end else begin
      rec_alloc_q <= rec_alloc;
      s5_asg_q    <= s5_asg;
    end
  end

  localparam int EV_TAKE = 0;
  localparam int EV_GIVE = 1;
  localparam int EV_PASS = 2;
  localparam int EV_HAND_BACK = 3;
  localparam int EV_OVERTAKEN = 4;
  localparam int EV_ALL_BUSY = 5;
  localparam int QUEUE_EVENTS = 6;

  logic [QUEUE_EVENTS-1:0] queue_event;

  assign queue_event[EV_TAKE] = tkt_take_m != '0;
  assign queue_event[EV_GIVE] = tkt_give_m != '0;
  assign queue_event[EV_PASS] = tkt_pass_m != '0;

  // A ticket ends with a tracker it did not use, which is free again
  assign queue_event[EV_HAND_BACK] = (tkt_end_m & tkt_asg) != '0 && !(rec_alloc_q && s5_asg_q);

  // A pass without a ticket takes a reserved tracker in the cycle in which a
  // refused pass takes its ticket, ahead of it
  assign queue_event[EV_OVERTAKEN] = tkt_take_m != '0 && rec_alloc && !s5_held && !rec_gen;

  assign queue_event[EV_ALL_BUSY] = (free_m & ~GEN_TRK_MASK) == '0
      && (tkt_v & ~tkt_asg & ~tkt_stop_m) != '0;

  c_tkt_take :
  cover property (@(posedge clk) disable iff (!rst_n) queue_event[EV_TAKE]);

  c_tkt_give :
  cover property (@(posedge clk) disable iff (!rst_n) queue_event[EV_GIVE]);

  c_tkt_pass :
  cover property (@(posedge clk) disable iff (!rst_n) queue_event[EV_PASS]);

  c_tkt_hand_back :
  cover property (@(posedge clk) disable iff (!rst_n) queue_event[EV_HAND_BACK]);

  c_tkt_overtaken :
  cover property (@(posedge clk) disable iff (!rst_n) queue_event[EV_OVERTAKEN]);

  c_tkt_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) queue_event[EV_ALL_BUSY]);

  // ---- Figures ------------------------------------------------------------------------------
  int fig_gifts;
  int fig_worst;
  int fig_worst_pos;
  int fig_slack;
  int fig_slack_wait;
  int fig_slack_pos;
  int fig_slack_bound;
  int fig_events      [QUEUE_EVENTS];

  always_ff @(posedge clk) begin
    for (int e = 0; e < QUEUE_EVENTS; e++) begin
      if (!rst_n) fig_events[e] <= 0;
      else if (queue_event[e]) fig_events[e] <= fig_events[e] + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fig_gifts     <= 0;
      fig_worst     <= -1;
      fig_worst_pos <= 0;
      fig_slack     <= 1 << 30;
    end else begin
      for (int t = 0; t < NUM_TICKET; t++) begin
        if (tkt_give_m[t] && waiting[t]) begin
          int bound;
          bound     = rounds_of(int'(pos[t])) * round_now;
          fig_gifts <= fig_gifts + 1;
          if (int'(wait_cnt[t]) > fig_worst) begin
            fig_worst     <= int'(wait_cnt[t]);
            fig_worst_pos <= int'(pos[t]);
          end
          if (bound - int'(wait_cnt[t]) < fig_slack) begin
            fig_slack       <= bound - int'(wait_cnt[t]);
            fig_slack_wait  <= int'(wait_cnt[t]);
            fig_slack_pos   <= int'(pos[t]);
            fig_slack_bound <= bound;
          end
        end
      end
    end
  end

  final begin
    if (fig_gifts != 0) begin
      $display("hk_tracker_chk: recall queue: %0d gifts after a wait, worst %0d cycles at k %0d",
               fig_gifts, fig_worst, fig_worst_pos);
      $display("hk_tracker_chk: recall queue: A %0d, L %0d, least slack %0d (%0d of %0d at k %0d)",
               a_seen, l_seen, fig_slack, fig_slack_wait, fig_slack_bound, fig_slack_pos);
      $display("hk_tracker_chk: recall queue events: take %0d, give %0d, pass %0d, %s %0d, %s %0d, %s %0d",
               fig_events[EV_TAKE], fig_events[EV_GIVE], fig_events[EV_PASS], "hand back",
               fig_events[EV_HAND_BACK], "overtaken", fig_events[EV_OVERTAKEN], "all busy",
               fig_events[EV_ALL_BUSY]);
    end
  end

  // ---- Reference lists --------------------------------------------------------------
  // The properties of the formal proofs, at full size. The head bound is
  // 2 * NUM_TRK + 4 cycles in which the pipeline takes the offered lookup.
  logic ok_alloc;
  logic ok_order;
  logic ok_head;
  logic ok_grant_order;
  logic env_req;
  logic env_decide;
  logic env_release;
  logic env_recall;
  logic env_io_free;

  hk_tracker_ref u_ref (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid     (req_valid),
      .req_ready     (req_ready),
      .req_bad       (req_bad),
      .req_credit    (req_hdr.credit),
      .req_cls       (req_hdr.cls),
      .req_src       (req_hdr.src),
      .rsp_valid     (rsp_valid),
      .rsp_ready     (rsp_ready),
      .rsp_hdr       (rsp_hdr),
      .n_valid       (n_valid),
      .n_op          (n_op),
      .n_take        (n_take),
      .n_kill        (n_kill),
      .alloc_valid   (alloc_valid),
      .alloc_tid     (alloc_tid),
      .rc_valid      (rc_valid),
      .rc_line       (rc_line),
      .rc_ok         (rc_ok),
      .rc_tid        (rc_tid),
      .cl_valid      (cl_valid),
      .cl_tid        (cl_tid),
      .cl_line       (cl_line),
      .cl_ok         (cl_ok),
      .wk_valid      (wk_valid),
      .wk_line       (wk_line),
      .wk_ok         (wk_ok),
      .wk_queued     (wk_queued),
      .io_free_valid (io_free_valid),
      .io_free_tid   (io_free_tid),
      .q_valid       (q_valid),
      .q_op          (q_op),
      .q_take        (q_take),
      .hold_valid    (hold_valid),
      .hold_tid      (hold_tid),
      .replay_valid  (replay_valid),
      .replay_tid    (replay_tid),
      .park_valid    (park_valid),
      .park_tid      (park_tid),
      .inst_valid    (inst_valid),
      .inst_tid      (inst_tid),
      .inst_aux      (inst_aux),
      .rel_pass_valid(rel_pass_valid),
      .rel_pass_tid  (rel_pass_tid),
      .rel_valid     (rel_valid),
      .rel_tid       (rel_tid),
      .ent_valid     (ent_valid),
      .ent_line      (ent_line),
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

  a_ref_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) ok_alloc)
  else $error("allocation of a held tracker, or entries differ from the reference");

  a_ref_order :
  assert property (@(posedge clk) disable iff (!rst_n) ok_order)
  else $error("lookup out of wait-list order");

  a_ref_head :
  assert property (@(posedge clk) disable iff (!rst_n) ok_head)
  else $error("head tracker waited past its lookup bound");

  a_ref_grant_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid && rsp_ready && rsp_hdr.opcode == OP_CREDIT_GRANT |-> ok_grant_order)
  else $error("CreditGrant out of Retry order");

  // The obligations the formal proofs assume of the pipeline, hk_race and
  // the agents, checked where the real units drive them
  // A credited request without a grant is a protocol error that the trackers
  // answer, so only the proofs assume that agents never send one.
  a_env_req :
  assert property (@(posedge clk) disable iff (!rst_n) env_req || req_hdr.credit)
  else $error("too many retried requests from one agent");

  a_env_decide :
  assert property (@(posedge clk) disable iff (!rst_n) env_decide)
  else $error("decision for a tracker that is not in the pipeline");

  a_env_release :
  assert property (@(posedge clk) disable iff (!rst_n) env_release)
  else $error("release of a tracker that is not an active head");

  a_env_rel_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    !rel_pass_valid || ent_stash[rel_pass_tid].valid)
  else $error("release pass for a tracker without a stash");

  a_env_recall :
  assert property (@(posedge clk) disable iff (!rst_n) env_recall)
  else $error("two recall requests in one cycle");

  a_env_io_free :
  assert property (@(posedge clk) disable iff (!rst_n) env_io_free)
  else $error("I/O free of a tracker that is not kept");

endmodule
