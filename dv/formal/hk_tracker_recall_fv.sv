// ============================================================================
// hk_tracker_recall_fv.sv  Formal harness of the recall queue
// ============================================================================

module hk_tracker_recall_fv
  import hk_pkg::*;
#(
    parameter int PASS_MAX = 6,
    parameter int BUSY_MAX = 8,
    parameter int ROUND    = PASS_MAX + BUSY_MAX + 3
) (
    input logic clk,

    // Trackers
    input logic [   NUM_GEN_TRK-1:0] gen_free,
    input logic                      gen_ok,
    input logic                      pend_v,
    input logic [NUM_RECALL_TRK-1:0] rel_in,
    input logic [   NUM_GEN_TRK-1:0] wake,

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

  function automatic int count_rsv(logic [NUM_RECALL_TRK-1:0] x);
    int n;
    n = 0;
    for (int i = 0; i < NUM_RECALL_TRK; i++) n += int'(x[i]);
    return n;
  endfunction

  function automatic int count_tkt(tkt_mask_t x);
    int n;
    n = 0;
    for (int i = 0; i < NUM_TICKET; i++) n += int'(x[i]);
    return n;
  endfunction

  // ---- Reset ------------------------------------------------------------------
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // ---- Pass stages ------------------------------------------------------------
  // The harness keeps its own copy of each pass's ticket from P2 to the cycle
  // after its decision.
  tkt_t q_tkt;
  logic pass_v;
  logic h3_v;
  tkt_t h3_tkt;
  logic h4_v;
  tkt_t h4_tkt;
  logic h5_v;
  tkt_t h5_tkt;
  logic ev_v;
  tkt_t ev_tkt;
  logic ev_park;
  logic ev_asg;

  assign q_tkt  = q_walk ? tkt_t'(TKT_WALK) : tkt_t'(q_tid);
  assign pass_v = q_valid & (q_req | q_walk);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      h3_v <= 1'b0;
      h4_v <= 1'b0;
      h5_v <= 1'b0;
      ev_v <= 1'b0;
    end else begin
      h3_v <= pass_v;
      h4_v <= h3_v;
      h5_v <= h4_v;
      ev_v <= h5_v;
    end
  end

  always_ff @(posedge clk) begin
    h3_tkt  <= q_tkt;
    h4_tkt  <= h3_tkt;
    h5_tkt  <= h4_tkt;
    ev_tkt  <= h5_tkt;
    ev_park <= park;
  end

  // ---- Parked misses ----------------------------------------------------------
  // A miss is parked from the second cycle after the decision that parks it
  // until the cycle after its wake-up. A wake-up of its set in the cycle after
  // that decision leaves it ready, as in the trackers.
  logic [NUM_GEN_TRK-1:0] parked;
  logic [NUM_GEN_TRK-1:0] park_ev;
  logic [NUM_GEN_TRK-1:0] wake_m;

  always_comb begin
    for (int i = 0; i < NUM_GEN_TRK; i++) begin
      park_ev[i] = ev_v && ev_park && int'(ev_tkt) == i;
    end
  end

  assign wake_m = wake & parked;

  always_ff @(posedge clk) begin
    if (!rst_n) parked <= '0;
    else parked <= (parked | park_ev) & ~wake;
  end

  // ---- Reserved trackers ------------------------------------------------------
  // A busy one is released at any time, but not in a cycle whose releases a
  // pass holding a tracker holds.
  localparam int REL_PORTS = 2;
  localparam int BUSY_W = $clog2(BUSY_MAX + 2);

  logic      [NUM_RECALL_TRK-1:0] rsv_busy;
  logic      [        BUSY_W-1:0] busy_age [NUM_RECALL_TRK];
  tid_mask_t                      free_m;
  logic                           rel_valid[     REL_PORTS];
  tid_t                           rel_tid  [     REL_PORTS];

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
      .wake_m   (wake_m),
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

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RECALL_TRK; r++) begin
      if (!rst_n || !rsv_busy[r] || rel_in[r]) busy_age[r] <= '0;
      else if (int'(busy_age[r]) <= BUSY_MAX) busy_age[r] <= busy_age[r] + 1'b1;
    end
  end

  // ---- Tickets and gifts --------------------------------------------------------
  // Tickets and gifts follow the queue's monitor pulses. A ticket holds its
  // gift until it ends or passes it on, and used marks a gift whose tracker
  // its pass has allocated, in the cycle before the ticket ends.
  tkt_mask_t held;
  tkt_mask_t given;
  tkt_mask_t used;
  tkt_mask_t stop;
  tkt_mask_t wait_m;
  logic      h4_held;
  logic      h4_asg;
  logic      h5_held;
  logic      h5_asg;

  assign stop   = tkt_mask_t'(parked | park_ev);
  assign wait_m = held & ~given & ~stop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held    <= '0;
      given   <= '0;
      used    <= '0;
      h4_held <= 1'b0;
      h4_asg  <= 1'b0;
      h5_held <= 1'b0;
      h5_asg  <= 1'b0;
      ev_asg  <= 1'b0;
    end else begin
      held <= (held | u_recall.tkt_take_m) & ~u_recall.tkt_end_m;
      given <= (given | u_recall.tkt_give_m) & ~u_recall.tkt_end_m & ~u_recall.tkt_pass_m;
      used <= (used | tkt_bit(
          rec_alloc && h5_v && h5_asg, h5_tkt
      )) & ~u_recall.tkt_end_m & ~u_recall.tkt_pass_m;
      h4_held <= h3_v && held[h3_tkt];
      h4_asg <= h3_v && held[h3_tkt] && given[h3_tkt];
      h5_held <= h4_held;
      h5_asg <= h4_asg;
      ev_asg <= h5_asg;
    end
  end

  // ---- Passes ------------------------------------------------------------------
  // A ticket's operation has one pass in flight at a time, and none while it
  // is parked.
  localparam int GIVEN_W = $clog2(PASS_MAX + 2);

  tkt_mask_t               flight_m;
  logic      [GIVEN_W-1:0] given_age[NUM_TICKET];
  tkt_mask_t               overdue;

  assign flight_m = tkt_bit(
      h3_v, h3_tkt
  ) | tkt_bit(
      h4_v, h4_tkt
  ) | tkt_bit(
      h5_v, h5_tkt
  ) | tkt_bit(
      ev_v, ev_tkt
  );

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_TICKET; t++) begin
      if (!rst_n || !given[t]) given_age[t] <= '0;
      else if (int'(given_age[t]) <= PASS_MAX) given_age[t] <= given_age[t] + 1'b1;
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TICKET; t++) begin
      overdue[t] = given[t] && !flight_m[t] && int'(given_age[t]) >= PASS_MAX - 4;
    end
  end

  m_pass_kind :
  assume property (@(posedge clk) !(q_req && q_walk) && (!q_req || int'(q_tid) < NUM_GEN_TRK));
  m_pass_one :
  assume property (@(posedge clk) !pass_v || !flight_m[q_tkt]);
  m_pass_parked :
  assume property (@(posedge clk) !q_valid || !q_req || !parked[q_tid[TKT_W-1:0]]);

  m_decide :
  assume property (@(posedge clk)
    h5_v ? ((!fit || need) && (!port || (need && !fit)) && (!park || (!need && !fit && !port)))
         : !(fit || port || need || park));
  m_park_miss :
  assume property (@(posedge clk) !park || int'(h5_tkt) < NUM_GEN_TRK);
  m_held_port :
  assume property (@(posedge clk) !(h5_asg && (port || pend_v)));

  logic rel_hold_q;

  always_ff @(posedge clk) begin
    if (!rst_n) rel_hold_q <= 1'b0;
    else rel_hold_q <= rel_hold;
  end

  m_release :
  assume property (@(posedge clk) (rel_in & ~rsv_busy) == '0 && (!rel_hold_q || rel_in == '0));

  // The pass after a gift decides within PASS_MAX cycles of it, and a busy
  // reserved tracker is released after at most BUSY_MAX cycles, one more
  // when that cycle's releases are held.
`ifdef FV_PASS_DUE
  m_pass_due :
  assume property (@(posedge clk) overdue == '0 || (pass_v && overdue[q_tkt]));
`endif
`ifdef FV_BUSY_DUE
  logic [NUM_RECALL_TRK-1:0] busy_due;

  always_comb begin
    for (int r = 0; r < NUM_RECALL_TRK; r++) begin
      busy_due[r] = rsv_busy[r] && int'(busy_age[r]) >= BUSY_MAX - 1 && !rel_hold_q;
    end
  end

  m_busy_due :
  assume property (@(posedge clk) (busy_due & ~rel_in) == '0);
`endif

  // ---- Reserved tracker count -----------------------------------------------------
  // The free reserved trackers less the tickets holding a gift is what the
  // queue may still give or allocate without a ticket. Every gift not yet
  // allocated is a free tracker. A reserved tracker goes only to the pass of
  // the ticket it was given to, or to a pass without a ticket while no ticket
  // that can proceed waits, and never to a busy one. The count, pass, order
  // and prompt properties are proved by their own tasks and taken as given
  // by the round and wait tasks.
`ifdef FV_QUEUE_COUNT
`define FV_COUNT_CHECK assert
`elsif FV_COUNT_GIVEN
`define FV_COUNT_CHECK assume
`endif

`ifdef FV_COUNT_CHECK
  int                          free_n;
  int                          given_n;
  int                          unused_n;
  logic                        owner_ok;
  logic                        rsv_ok;
  logic      [NUM_GEN_TRK-1:0] parked_q;
  tkt_mask_t                   counted_m;
  logic                        free_rule;
  logic                        avail_ok;

  assign free_n   = count_rsv(~rsv_busy);
  assign given_n  = count_tkt(given);
  assign unused_n = count_tkt(given & ~used);

  assign owner_ok = !rec_alloc || (h5_held ? h5_asg && !rec_gen : wait_m == '0);

  // The exact rule for a pass without a ticket counts every held ticket
  // without a tracker but those of misses parked in this cycle and the last.
  always_ff @(posedge clk) begin
    if (!rst_n) parked_q <= '0;
    else parked_q <= parked;
  end

  assign counted_m = held & ~given & ~tkt_mask_t'(parked & parked_q);
  assign free_rule = counted_m == '0 && !pend_v && (free_n - given_n > 0 || gen_ok);
  assign avail_ok = !h5_v || (h5_held ? avail == h5_asg
      : avail == free_rule && (!avail || rec_gen == (free_n - given_n <= 0)));

  always_comb begin
    rsv_ok = !rec_alloc || rec_gen;
    for (int r = 0; r < NUM_RECALL_TRK; r++) begin
      if (int'(rec_tid) == NUM_GEN_TRK + r && !rsv_busy[r]) rsv_ok = 1'b1;
    end
  end

  p_spare :
  `FV_COUNT_CHECK property (@(posedge clk)
    !rst_n || int'(u_recall.spare) == free_n - given_n);
  p_given_free :
  `FV_COUNT_CHECK property (@(posedge clk) !rst_n || unused_n <= free_n);
  p_owner :
  `FV_COUNT_CHECK property (@(posedge clk) !rst_n || owner_ok);
  p_avail :
  `FV_COUNT_CHECK property (@(posedge clk) !rst_n || avail_ok);
  p_rsv_free :
  `FV_COUNT_CHECK property (@(posedge clk) !rst_n || rsv_ok);

  a_held :
  `FV_COUNT_CHECK property (@(posedge clk)
    !rst_n || (held == u_recall.tkt_v && given == u_recall.tkt_asg));
`undef FV_COUNT_CHECK
`endif

  // ---- One pass ---------------------------------------------------------------------
  // A tracker held when the pass entered P3 is used or passed on by that pass,
  // and a gift never waits past one pass.
`ifdef FV_QUEUE_PASS
`define FV_PASS_CHECK assert
`elsif FV_PASS_GIVEN
`define FV_PASS_CHECK assume
`endif

`ifdef FV_PASS_CHECK
  p_one_pass :
  `FV_PASS_CHECK property (@(posedge clk)
    !rst_n || !(ev_v && ev_asg) || u_recall.tkt_end_m[ev_tkt] || u_recall.tkt_pass_m[ev_tkt]);
  logic given_late;

  always_comb begin
    given_late = 1'b0;
    for (int t = 0; t < NUM_TICKET; t++) begin
      if (given[t] && int'(given_age[t]) > PASS_MAX) given_late = 1'b1;
    end
  end

  p_given :
  `FV_PASS_CHECK property (@(posedge clk) !rst_n || !given_late);
`undef FV_PASS_CHECK
`endif

  // ---- Wake-ups ------------------------------------------------------------------------
  // A held ticket whose miss is woken can proceed in the next cycle, and a
  // pass without a ticket is given no tracker in that cycle, so none takes a
  // recall tracker ahead of the woken ticket.
`ifdef FV_QUEUE_WAKE
  tkt_mask_t woke_q;

  always_ff @(posedge clk) begin
    if (!rst_n) woke_q <= '0;
    else woke_q <= tkt_mask_t'(wake_m) & held & ~u_recall.tkt_end_m;
  end

  p_wake_proceed :
  assert property (@(posedge clk) !rst_n || (woke_q & held & ~given & stop) == '0);
  p_wake_first :
  assert property (@(posedge clk) !rst_n || woke_q == '0 || !avail || h5_asg);
`endif

  // ---- Watched ticket ----------------------------------------------------------------
  // One ticket, chosen freely in the reset cycle, is watched. Its wait starts
  // when it is taken, when it passes a tracker on, and when it can proceed
  // again after a park. Its position is 1 plus the tickets taken before it
  // and still held at the start, plus 1 for each tracker one of them passes
  // on during the wait. ahead is the position less the trackers given to
  // older tickets since the start, counting a gift in the start cycle.
  localparam int AHEAD_MAX = NUM_TICKET + NUM_RECALL_TRK;
  localparam int AHEAD_W = $clog2(AHEAD_MAX + 2);

  tkt_t                    watch;
  tkt_mask_t               watch_m;
  tkt_mask_t               older;
  tkt_mask_t               start_older;
  logic                    waiting;
  logic                    start;
  logic                    begin_wait;
  logic                    stop_q;
  logic                    older_pass;
  logic                    older_gift;
  logic      [AHEAD_W-1:0] pos_start;
  logic      [AHEAD_W-1:0] ahead;
  int                      owed;

  always_ff @(posedge clk) begin
    if (!rst_n) watch <= q_tkt;
  end

  assign watch_m = tkt_bit(1'b1, watch);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older  <= '0;
      stop_q <= 1'b0;
    end else begin
      stop_q <= held[watch] && stop[watch];
      if (u_recall.tkt_take_m[watch]) older <= held & ~u_recall.tkt_end_m;
      else older <= older & ~u_recall.tkt_end_m;
    end
  end

  assign start = u_recall.tkt_take_m[watch] || u_recall.tkt_pass_m[watch]
      || (held[watch] && stop_q && !stop[watch]);
  assign begin_wait = start && !u_recall.tkt_give_m[watch] && !u_recall.tkt_end_m[watch]
      && !stop[watch];
  assign start_older = (u_recall.tkt_take_m[watch] ? held : older) & ~watch_m;
  assign older_pass = (u_recall.tkt_pass_m & older) != '0;
  assign older_gift = (u_recall.tkt_give_m & (waiting ? older : start_older)) != '0;

  always_comb begin
    pos_start = AHEAD_W'(1);
    for (int j = 0; j < NUM_TICKET; j++) begin
      if (start_older[j] && held[j]) pos_start = pos_start + 1'b1;
    end
    owed = count_tkt(older & held & ~given);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= 1'b0;
      ahead   <= '0;
    end else if (u_recall.tkt_give_m[watch] || u_recall.tkt_end_m[watch] || stop[watch]) begin
      waiting <= 1'b0;
    end else if (start) begin
      waiting <= 1'b1;
      ahead   <= pos_start - AHEAD_W'(older_gift);
    end else if (waiting && ahead != '1) begin
      ahead <= ahead + AHEAD_W'(older_pass) - AHEAD_W'(older_gift);
    end
  end

  // ---- Order ---------------------------------------------------------------------------
  // While the watched ticket waits, no more trackers go to older tickets than
  // the places ahead of it, and none goes to a younger one while it can take
  // a gift. The invariants tie the pulses to the queue, the older tickets to
  // the queue's own, and each older ticket without a tracker to a place.
`ifdef FV_QUEUE_ORDER
`define FV_ORDER_CHECK assert
`elsif FV_ORDER_GIVEN
`define FV_ORDER_CHECK assume
`endif

`ifdef FV_ORDER_CHECK
  tkt_mask_t watch_row;
  logic      young_gift;

  always_comb begin
    watch_row = '0;
    for (int t = 0; t < NUM_TICKET; t++) if (tkt_t'(t) == watch) watch_row = u_recall.older[t];
  end

  assign young_gift = (u_recall.tkt_give_m & ~older & ~watch_m) != '0;

  p_order :
  `FV_ORDER_CHECK property (@(posedge clk) !rst_n || !waiting || ahead != '0);
  p_no_young :
  `FV_ORDER_CHECK property (@(posedge clk)
    !rst_n || !waiting || u_recall.tkt_end_m[watch] || stop[watch] || !young_gift);

  a_tickets :
  `FV_ORDER_CHECK property (@(posedge clk)
    !rst_n || (held == u_recall.tkt_v && given == u_recall.tkt_asg));
  a_older :
  `FV_ORDER_CHECK property (@(posedge clk)
    !rst_n || !waiting || (older & held) == (watch_row & u_recall.tkt_v));
  a_waiting :
  `FV_ORDER_CHECK property (@(posedge clk)
    !rst_n || !waiting || (held[watch] && !given[watch]));
  a_owed :
  `FV_ORDER_CHECK property (@(posedge clk) !rst_n || !waiting || int'(ahead) > owed);
  a_ahead :
  `FV_ORDER_CHECK property (@(posedge clk) !rst_n || !waiting || int'(ahead) <= AHEAD_MAX);
`undef FV_ORDER_CHECK
`endif

  // ---- Promptness ---------------------------------------------------------------------
  // While a reserved tracker is free beyond those given and a ticket that can
  // proceed holds none, a tracker is given within GIFT_MAX cycles.
  localparam int GIFT_MAX = 3;
  localparam int IDLE_W = $clog2(GIFT_MAX + 2);

  logic [IDLE_W-1:0] idle;

  always_ff @(posedge clk) begin
    if (!rst_n || !u_recall.spare_any || u_recall.cand_m == '0 || u_recall.give) idle <= '0;
    else if (int'(idle) <= GIFT_MAX) idle <= idle + 1'b1;
  end

`ifdef FV_QUEUE_PROMPT
`define FV_PROMPT_CHECK assert
`elsif FV_PROMPT_GIVEN
`define FV_PROMPT_CHECK assume
`endif

`ifdef FV_PROMPT_CHECK
  p_prompt :
  `FV_PROMPT_CHECK property (@(posedge clk) !rst_n || int'(idle) < GIFT_MAX);
`undef FV_PROMPT_CHECK
`endif

  // ---- Rounds -------------------------------------------------------------------------
  // While the watched ticket waits, a tracker is given to an older ticket or
  // to it within ROUND cycles of the start or of the last gift. A round is
  // the pass that takes a gift, the busy life of the tracker, one cycle to
  // count it free and two cycles in which the head's pass is in P3 or P4.
  // gap counts the cycles since the start or the last gift. The invariants
  // bound it by the age of a held gift, by the age of a busy tracker plus one
  // pass, and by both lifetimes plus the cycles a spare tracker has waited.
  localparam int GAP_W = $clog2(ROUND + 2);

  logic [GAP_W-1:0] gap;
  logic             gap_given_ok;
  logic             gap_busy_ok;
  logic             gap_spare_ok;

  always_ff @(posedge clk) begin
    if (!rst_n || begin_wait || (waiting && older_gift)) gap <= '0;
    else if (waiting && int'(gap) <= ROUND) gap <= gap + 1'b1;
  end

  always_comb begin
    gap_given_ok = 1'b1;
    for (int t = 0; t < NUM_TICKET; t++) begin
      if (given[t] && int'(gap) > int'(given_age[t])) gap_given_ok = 1'b0;
    end
    gap_busy_ok = 1'b1;
    for (int r = 0; r < NUM_RECALL_TRK; r++) begin
      if (rsv_busy[r] && int'(gap) > int'(busy_age[r]) + PASS_MAX) gap_busy_ok = 1'b0;
    end
    gap_spare_ok = !u_recall.spare_any || int'(gap) <= PASS_MAX + BUSY_MAX + int'(idle);
  end

`ifdef FV_QUEUE_ROUND
`define FV_ROUND_CHECK assert
`elsif FV_ROUND_GIVEN
`define FV_ROUND_CHECK assume
`endif

`ifdef FV_ROUND_CHECK
  p_round :
  `FV_ROUND_CHECK property (@(posedge clk) !rst_n || !waiting || int'(gap) < ROUND);
`undef FV_ROUND_CHECK
`endif

`ifdef FV_QUEUE_ROUND
  a_gap_given :
  assert property (@(posedge clk) !rst_n || !waiting || gap_given_ok);
  a_gap_busy :
  assert property (@(posedge clk) !rst_n || !waiting || gap_busy_ok);
  a_gap_spare :
  assert property (@(posedge clk) !rst_n || !waiting || gap_spare_ok);
`endif

  // ---- Bounded wait --------------------------------------------------------------------
  // The watched ticket is given a tracker within ceil(k / NUM_RECALL_TRK)
  // rounds of ROUND cycles of the start of its wait, k being its position.
  // The budget counts the cycles left. It saturates at BUDGET_MAX, which only
  // makes the check stricter.
`ifdef FV_QUEUE_WAIT
  if (NUM_RECALL_TRK != 1) begin : g_one_reserved
    $error("the wait invariant counts one gift per round, which needs one reserved tracker");
  end

  localparam int BUDGET_MAX = AHEAD_MAX * ROUND;
  localparam int BUDGET_W = $clog2(BUDGET_MAX + ROUND + 2);

  function automatic int rounds(int k);
    return (k + NUM_RECALL_TRK - 1) / NUM_RECALL_TRK;
  endfunction

  logic [BUDGET_W-1:0] budget;
  logic [BUDGET_W-1:0] budget_next;

  always_comb begin
    budget_next = budget;
    if (budget != '0) budget_next = budget_next - 1'b1;
    if (older_pass && int'(budget_next) + ROUND <= BUDGET_MAX) begin
      budget_next = budget_next + BUDGET_W'(ROUND);
    end else if (older_pass) begin
      budget_next = BUDGET_W'(BUDGET_MAX);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      budget <= '0;
    end else if (begin_wait) begin
      budget <= BUDGET_W'(rounds(int'(pos_start)) * ROUND);
    end else if (waiting) begin
      budget <= budget_next;
    end
  end

  p_wait :
  assert property (@(posedge clk) !rst_n || !waiting || budget != '0);
  a_budget :
  assert property (@(posedge clk)
    !rst_n || !waiting || int'(budget) + int'(gap) >= int'(ahead) * ROUND);
`endif

endmodule
