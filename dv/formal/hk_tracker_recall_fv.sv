// ============================================================================
// hk_tracker_recall_fv.sv  Formal harness of the recall queue
// ============================================================================

module hk_tracker_recall_fv
  import hk_pkg::*;
#(
    parameter int PASS_MAX = 6
) (
    input logic clk,

    // Trackers
    input logic [   NUM_GEN_TRK-1:0] gen_free,
    input logic                      gen_ok,
    input logic                      pend_v,
    input logic [NUM_RECALL_TRK-1:0] rel_in,
    input logic [   NUM_GEN_TRK-1:0] parked,

    // Passes in P2 and decisions in P5
    input logic q_valid,
    input logic q_req,
    input logic q_walk,
    input tid_t q_tid,
    input logic fit,
    input logic port,
    input logic need,
    input logic park
);

  // ---- Reset ------------------------------------------------------------------
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // ---- Reserved trackers ------------------------------------------------------
  // A busy one is released at any time, but not in a cycle whose releases a
  // pass holding a tracker holds. The proofs need no bound on its life.
  localparam int REL_PORTS = 2;

  logic      [NUM_RECALL_TRK-1:0] rsv_busy;
  tid_mask_t                      free_m;
  logic                           rel_valid[REL_PORTS];
  tid_t                           rel_tid  [REL_PORTS];

  assign free_m = {~rsv_busy, gen_free};

  always_comb begin
    for (int k = 0; k < REL_PORTS; k++) begin
      rel_valid[k] = k < NUM_RECALL_TRK && rel_in[k%NUM_RECALL_TRK];
      rel_tid[k]   = tid_t'(NUM_GEN_TRK + k % NUM_RECALL_TRK);
    end
  end

  // ---- Recall queue -----------------------------------------------------------
  logic      avail;
  tid_t      rec_tid;
  tid_mask_t rec_cand;
  logic      rec_gen;
  logic      req_hold;
  logic      rel_hold;
  logic      rec_alloc;

  assign rec_alloc = fit & avail;

  hk_tracker_recall u_recall (
      .clk      (clk),
      .rst_n    (rst_n),
      .free_m   (free_m),
      .parked_m (parked),
      .gen_ok   (gen_ok),
      .pend_v   (pend_v),
      .rel_valid(rel_valid),
      .rel_tid  (rel_tid),
      .q_valid  (q_valid),
      .q_req    (q_req),
      .q_walk   (q_walk),
      .q_tid    (q_tid),
      .fit      (fit),
      .port     (port),
      .need     (need),
      .park     (park),
      .rec_alloc(rec_alloc),
      .avail    (avail),
      .rec_tid  (rec_tid),
      .rec_cand (rec_cand),
      .rec_gen  (rec_gen),
      .req_hold (req_hold),
      .rel_hold (rel_hold)
  );

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RECALL_TRK; r++) begin
      if (!rst_n) begin
        rsv_busy[r] <= 1'b0;
      end else if (rec_alloc && !rec_gen && int'(rec_tid) == NUM_GEN_TRK + r) begin
        rsv_busy[r] <= 1'b1;
      end else if (rel_in[r]) begin
        rsv_busy[r] <= 1'b0;
      end
    end
  end

  // ---- Passes ------------------------------------------------------------------
  // A ticket's operation has one pass in flight at a time, and none while it
  // is parked. The pass after a gift decides within PASS_MAX cycles of it.
  localparam int GIVEN_W = $clog2(PASS_MAX + 2);

  tkt_t                    q_tkt;
  tkt_mask_t               flight_m;
  logic      [GIVEN_W-1:0] given_age[NUM_TICKET];
  tkt_mask_t               overdue;

  assign q_tkt = q_walk ? tkt_t'(TKT_WALK) : tkt_t'(q_tid);
  assign flight_m = tkt_bit(
      u_recall.s3_v, u_recall.s3_tkt
  ) | tkt_bit(
      u_recall.s4_v, u_recall.s4_tkt
  ) | tkt_bit(
      u_recall.s5_v, u_recall.s5_tkt
  ) | tkt_bit(
      u_recall.ev_v, u_recall.ev_tkt
  );

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_TICKET; t++) begin
      if (!rst_n || !u_recall.tkt_asg[t]) given_age[t] <= '0;
      else if (int'(given_age[t]) <= PASS_MAX) given_age[t] <= given_age[t] + 1'b1;
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TICKET; t++) begin
      overdue[t] = u_recall.tkt_asg[t] && !flight_m[t] && int'(given_age[t]) >= PASS_MAX - 4;
    end
  end

  // Parking follows a decision that parks, in its first or second cycle
  logic [NUM_GEN_TRK-1:0] parked_q;
  logic [NUM_GEN_TRK-1:0] park_ev;
  logic [NUM_GEN_TRK-1:0] park_ev_q;

  always_comb begin
    for (int i = 0; i < NUM_GEN_TRK; i++) begin
      park_ev[i] = u_recall.ev_v && u_recall.ev_park && int'(u_recall.ev_tkt) == i;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parked_q  <= '0;
      park_ev_q <= '0;
    end else begin
      parked_q  <= parked;
      park_ev_q <= park_ev;
    end
  end

  m_parked_rise :
  assume property (@(posedge clk) (parked & ~parked_q & ~park_ev & ~park_ev_q) == '0);
  m_parked_reset :
  assume property (@(posedge clk) rst_n || parked == '0);
  m_pass_kind :
  assume property (@(posedge clk) !(q_req && q_walk) && (!q_req || int'(q_tid) < NUM_GEN_TRK));
  m_pass_one :
  assume property (@(posedge clk) !q_valid || !(q_req || q_walk) || !flight_m[q_tkt]);
  m_pass_parked :
  assume property (@(posedge clk) !q_valid || !q_req || !parked[q_tid[TKT_W-1:0]]);
`ifdef FV_QUEUE_PASS
  m_pass_due :
  assume property (@(posedge clk)
    overdue == '0 || (q_valid && (q_req || q_walk) && overdue[q_tkt]));
`endif

  m_decide :
  assume property (@(posedge clk)
    u_recall.s5_v ? ((!fit || need) && (!port || (need && !fit))
                     && (!park || (!need && !fit && !port)))
                  : !(fit || port || need || park));
  m_held_port :
  assume property (@(posedge clk) !(u_recall.s5_asg && (port || pend_v)));

  logic rel_hold_q;

  always_ff @(posedge clk) begin
    if (!rst_n) rel_hold_q <= 1'b0;
    else rel_hold_q <= rel_hold;
  end

  m_release :
  assume property (@(posedge clk) (rel_in & ~rsv_busy) == '0 && (!rel_hold_q || rel_in == '0));

  // ---- One pass ---------------------------------------------------------------------
  // A tracker held when the pass entered P3 is used or passed on by that pass,
  // and a gift never waits past one pass.
`ifdef FV_QUEUE_PASS
  p_one_pass :
  assert property (@(posedge clk)
    !rst_n || !(u_recall.ev_v && u_recall.ev_asg)
    || u_recall.tkt_end_m[u_recall.ev_tkt] || u_recall.tkt_pass_m[u_recall.ev_tkt]);
  logic given_late;

  always_comb begin
    given_late = 1'b0;
    for (int t = 0; t < NUM_TICKET; t++) begin
      if (u_recall.tkt_asg[t] && int'(given_age[t]) > PASS_MAX) given_late = 1'b1;
    end
  end

  p_given :
  assert property (@(posedge clk) !rst_n || !given_late);
`endif

  // ---- Bound ------------------------------------------------------------------------
  // The bound of ceil(k / 8) rounds rests on two properties, which hold at
  // any lifetimes. Order: while a ticket waits and can proceed, no more
  // trackers are given to other tickets than the places ahead of it, which
  // are the older tickets at the start of the wait and each pass-on of an
  // older ticket during it. Promptness: while a reserved tracker is free
  // beyond those given and a ticket that can proceed holds none, a tracker is
  // given within GIFT_MAX cycles. With each reserved tracker back within a
  // round (A + L for a busy one, one pass and A + L for a given one), the
  // ticket's gift follows within ceil(k / NUM_RECALL_TRK) rounds. One ticket,
  // chosen freely in the reset cycle, is watched.
  localparam int GIFT_MAX = 3;
  localparam int POS_MAX = NUM_TICKET + 2;
  localparam int POS_W = $clog2(POS_MAX + 2);
  localparam int IDLE_W = $clog2(GIFT_MAX + 2);

  tkt_t                   watch;
  tkt_mask_t              held;
  tkt_mask_t              older;
  logic                   waiting;
  logic                   start;
  logic                   stop_q;
  logic      [   POS_W:0] pos_start;
  logic      [ POS_W-1:0] pos;
  logic      [ POS_W-1:0] gifts;
  logic      [IDLE_W-1:0] idle;

  always_ff @(posedge clk) begin
    if (!rst_n) watch <= q_tkt;
  end

  // Holders and the tickets taken before the watched one, from the pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held   <= '0;
      older  <= '0;
      stop_q <= 1'b0;
    end else begin
      held   <= (held | u_recall.tkt_take_m) & ~u_recall.tkt_end_m;
      stop_q <= u_recall.tkt_stop_m[watch];
      if (u_recall.tkt_take_m[watch]) older <= held & ~u_recall.tkt_end_m;
      else older <= older & ~u_recall.tkt_end_m;
    end
  end

  assign start = u_recall.tkt_take_m[watch] || u_recall.tkt_pass_m[watch]
      || (held[watch] && stop_q && !u_recall.tkt_stop_m[watch]);

  always_comb begin
    pos_start = (POS_W + 1)'(1);
    for (int j = 0; j < NUM_TICKET; j++) begin
      if (tkt_t'(j) != watch && held[j] && (u_recall.tkt_take_m[watch] || older[j]))
        pos_start = pos_start + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= 1'b0;
      pos     <= '0;
      gifts   <= '0;
    end else if (u_recall.tkt_give_m[watch] || u_recall.tkt_end_m[watch]
                 || u_recall.tkt_stop_m[watch]) begin
      waiting <= 1'b0;
    end else if (start) begin
      waiting <= 1'b1;
      pos     <= POS_W'(pos_start);
      gifts   <= '0;
    end else if (waiting) begin
      if ((u_recall.tkt_pass_m & older) != '0 && int'(pos) <= POS_MAX) pos <= pos + 1'b1;
      if (u_recall.tkt_give_m != '0 && int'(gifts) <= POS_MAX) gifts <= gifts + 1'b1;
    end
  end

  // Cycles in a row with a spare reserved tracker, a ticket that can proceed
  // without one, and no gift
  always_ff @(posedge clk) begin
    if (!rst_n || !u_recall.spare_any || u_recall.cand_m == '0 || u_recall.give) idle <= '0;
    else if (int'(idle) <= GIFT_MAX) idle <= idle + 1'b1;
  end

`ifdef FV_QUEUE_ORDER
  p_order :
  assert property (@(posedge clk)
    !rst_n || !waiting || int'(pos) > POS_MAX || int'(gifts) < int'(pos));

  // Strengthening invariants: the pulses track the queue, the older tickets
  // are the queue's own, and each older ticket without a tracker still owes
  // a place.
  int        owed;
  tkt_mask_t watch_row;

  always_comb begin
    watch_row = '0;
    for (int t = 0; t < NUM_TICKET; t++) if (tkt_t'(t) == watch) watch_row = u_recall.older[t];
    owed = 0;
    for (int j = 0; j < NUM_TICKET; j++) begin
      if (older[j] && held[j] && !u_recall.tkt_asg[j]) owed++;
    end
  end

  a_held :
  assert property (@(posedge clk) !rst_n || held == u_recall.tkt_v);
  a_older :
  assert property (@(posedge clk)
    !rst_n || !waiting || (older & held) == (watch_row & u_recall.tkt_v));
  a_waiting :
  assert property (@(posedge clk) !rst_n || !waiting || (held[watch] && !u_recall.tkt_asg[watch]));
  a_owed :
  assert property (@(posedge clk)
    !rst_n || !waiting || int'(pos) > POS_MAX || int'(gifts) + owed < int'(pos));
`endif

`ifdef FV_QUEUE_PROMPT
  p_prompt :
  assert property (@(posedge clk) !rst_n || int'(idle) < GIFT_MAX);
`endif

endmodule
