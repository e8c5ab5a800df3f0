// ============================================================================
// hk_tracker_recall.sv  Recall tracker choice and recall queue
// ============================================================================

module hk_tracker_recall
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---- Trackers -------------------------------------------------------------
    input tid_mask_t                   free_m,
    input logic      [NUM_GEN_TRK-1:0] parked_m,
    input logic      [NUM_GEN_TRK-1:0] wake_m,
    input logic                        gen_ok,
    input logic                        pend_v,
    input logic                        rel_valid[2],
    input tid_t                        rel_tid  [2],

    // ---- Pass in P2 -----------------------------------------------------------
    input logic q_valid,
    input logic q_req,
    input logic q_walk,
    input tid_t q_tid,

    // ---- Decision in P5 -------------------------------------------------------
    input logic fit,
    input logic port,
    input logic need,
    input logic park,
    input logic rec_alloc,

    // ---- Choice -----------------------------------------------------------------
    output logic      avail,
    output tid_t      rec_tid,
    output tid_mask_t rec_cand,
    output logic      rec_gen,

    // ---- Port holds -------------------------------------------------------------
    output logic req_hold,
    output logic rel_hold
);

  typedef logic signed [RSV_CNT_W+1:0] spare_t;

  function automatic tkt_t pass_tkt(logic walk, tid_t tid);
    return walk ? tkt_t'(TKT_WALK) : tkt_t'(tid);
  endfunction

  // ---- Tracker choice -----------------------------------------------------------
  // A recall takes the lowest free reserved tracker, else the highest free
  // general one, which keeps it apart from the request's lowest.
  tid_t      gen_hi;
  tid_t      rsv_lo;
  tid_mask_t gen_free_m;
  tid_mask_t rsv_free_m;
  tid_mask_t gen_hi_m;
  tid_mask_t rsv_lo_m;
  logic      use_rsv;

  always_comb begin
    gen_hi = '0;
    rsv_lo = '0;
    for (int i = 0; i < NUM_GEN_TRK; i++) if (free_m[i]) gen_hi = tid_t'(i);
    for (int i = NUM_TRK - 1; i >= NUM_GEN_TRK; i--) if (free_m[i]) rsv_lo = tid_t'(i);
  end

  assign gen_free_m = free_m & GEN_TRK_MASK;
  assign rsv_free_m = free_m & ~GEN_TRK_MASK;
  assign gen_hi_m   = gen_free_m & ~(tid_spread_down(gen_free_m) >> 1);
  assign rsv_lo_m   = rsv_free_m & ~(tid_spread_up(rsv_free_m) << 1);

  // ---- Queue state ----------------------------------------------------------------
  // older[r][j] is set when ticket j was taken before ticket r. Only rows and
  // columns of held tickets are meaningful. spare counts the free reserved
  // trackers not given to tickets. It dips to -1 for the cycle after a ticket
  // uses its tracker, before the ticket's end is counted.
  tkt_mask_t tkt_v;
  tkt_mask_t tkt_asg;
  tkt_mask_t older     [NUM_TICKET];
  spare_t    spare;
  logic      spare_any;

  assign spare_any = spare > spare_t'(0);

  // ---- Pass stages ------------------------------------------------------------------
  // A pass's ticket is looked up in P3. Gifts skip a ticket in P3 or P4, so
  // what P3 saw holds through the decision, and a pass that holds a tracker
  // holds the request port in P4 and P5 and the releases of P5.
  logic s3_v;
  tkt_t s3_tkt;
  logic s4_v;
  tkt_t s4_tkt;
  logic s4_held;
  logic s4_asg;
  logic s5_v;
  tkt_t s5_tkt;
  logic s5_held;
  logic s5_asg;

  tkt_mask_t s3_m;

  assign s3_m = tkt_bit(s3_v, s3_tkt);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_v    <= 1'b0;
      s4_v    <= 1'b0;
      s4_held <= 1'b0;
      s4_asg  <= 1'b0;
      s5_v    <= 1'b0;
      s5_held <= 1'b0;
      s5_asg  <= 1'b0;
    end else begin
      s3_v    <= q_valid & (q_req | q_walk);
      s4_v    <= s3_v;
      s4_held <= |(tkt_v & s3_m);
      s4_asg  <= |(tkt_v & tkt_asg & s3_m);
      s5_v    <= s4_v;
      s5_held <= s4_held;
      s5_asg  <= s4_asg;
    end
  end

  always_ff @(posedge clk) begin
    s3_tkt <= pass_tkt(q_walk, q_tid);
    s4_tkt <= s3_tkt;
    s5_tkt <= s4_tkt;
  end

  assign req_hold = s4_asg | s5_asg;
  assign rel_hold = s4_asg;

  // ---- Decision results ---------------------------------------------------------------
  // The queue acts on a decision a cycle later, which keeps the P5 paths off it.
  logic ev_v;
  tkt_t ev_tkt;
  logic ev_held;
  logic ev_asg;
  logic ev_use;
  logic ev_need;
  logic ev_park;
  logic ev_want;
  logic ev_port;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_v <= 1'b0;
    end else begin
      ev_v <= s5_v;
    end
  end

  always_ff @(posedge clk) begin
    ev_tkt  <= s5_tkt;
    ev_held <= s5_held;
    ev_asg  <= s5_asg;
    ev_use  <= rec_alloc;
    ev_need <= need;
    ev_park <= park;
    ev_want <= fit & ~rec_alloc;
    ev_port <= port;
  end

  tkt_mask_t ev_m;
  logic      ev_given;
  logic      take;
  logic      leave;
  logic      pass_on;
  tkt_mask_t leave_m;

  assign ev_m     = tkt_bit(ev_v, ev_tkt);
  assign ev_given = |(tkt_asg & ev_m);
  assign take     = ev_v & ~ev_held & ~ev_use & (ev_want | ev_port);
  assign leave    = ev_v & ev_held & (ev_use | (~ev_need & ~ev_park));
  assign pass_on  = ev_v & ev_held & ~leave & ev_given & (ev_asg | ev_park);
  assign leave_m  = leave ? ev_m : '0;

  // ---- Availability in P5 -------------------------------------------------------------
  // A ticket holder takes the tracker it was given. A pass without a ticket
  // takes one only when every ticket that can proceed holds one. A miss
  // cannot proceed from the cycle after its pass parks, before its tracker
  // shows it parked. Whether a ticket waits without a tracker is registered
  // for P5 from the next state, counting a miss that parks in this cycle as
  // waiting, so a pass without a ticket is at worst refused a cycle early.
  tkt_mask_t stop_m;
  tkt_mask_t elig;
  logic      elig_any;
  logic      free_ok;

  assign stop_m   = tkt_mask_t'(parked_m) | (ev_park ? ev_m : '0);

  assign elig     = tkt_v & ~tkt_asg & ~stop_m;
  assign free_ok  = ~s5_held & ~elig_any & ~pend_v & (spare_any | gen_ok);
  assign avail    = s5_asg | free_ok;
  assign use_rsv  = s5_asg | spare_any;
  assign rec_gen  = ~use_rsv;
  assign rec_cand = use_rsv ? rsv_lo_m : gen_hi_m;
  assign rec_tid  = use_rsv ? rsv_lo : gen_hi;

  // ---- Gifts --------------------------------------------------------------------------
  // The oldest ticket that holds no tracker and can proceed is given a free
  // reserved one, leaving out a ticket that ends in this cycle. When that
  // ticket is in P3 or P4 the gift waits a cycle rather than go to a younger
  // ticket.
  tkt_mask_t cand_m;
  tkt_mask_t head_m;
  tkt_mask_t skip_m;
  logic      give;
  tkt_mask_t give_m;

  assign cand_m = elig & ~leave_m;

  always_comb begin
    for (int i = 0; i < NUM_TICKET; i++) head_m[i] = cand_m[i] & ~|(cand_m & older[i]);
  end

  assign skip_m = s3_m | tkt_bit(s4_v, s4_tkt);
  assign give   = spare_any & |cand_m & ~|(head_m & skip_m);
  assign give_m = give ? head_m : '0;

  // ---- Monitor pulses -----------------------------------------------------------------
  // tkt_stop_m is read only by the bound checker and the testbench monitors.
  tkt_mask_t tkt_take_m;
  tkt_mask_t tkt_give_m;
  tkt_mask_t tkt_pass_m;
  tkt_mask_t tkt_end_m;
  /* verilator lint_off UNUSEDSIGNAL */
  tkt_mask_t tkt_stop_m;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tkt_take_m = take ? ev_m : '0;
  assign tkt_give_m = give_m;
  assign tkt_pass_m = pass_on ? ev_m : '0;
  assign tkt_end_m  = leave ? ev_m : '0;
  assign tkt_stop_m = tkt_v & stop_m;

  // ---- Queue update -------------------------------------------------------------------
  logic [1:0] rsv_rel_n;
  logic       rsv_take;
  logic       back;

  always_comb begin
    rsv_rel_n = '0;
    for (int k = 0; k < 2; k++) begin
      if (rel_valid[k] && int'(rel_tid[k]) >= NUM_GEN_TRK) rsv_rel_n = rsv_rel_n + 1'b1;
    end
  end

  assign back     = (leave & ev_given) | pass_on;
  assign rsv_take = rec_alloc & use_rsv;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tkt_v   <= '0;
      tkt_asg <= '0;
      spare   <= spare_t'(NUM_RECALL_TRK);
    end else begin
      tkt_v   <= (tkt_v | tkt_take_m) & ~tkt_end_m;
      tkt_asg <= (tkt_asg | tkt_give_m) & ~tkt_end_m & ~tkt_pass_m;
      spare   <= spare + spare_t'(rsv_rel_n) + spare_t'(back) - spare_t'(give) - spare_t'(rsv_take);
    end
  end

  logic      [NUM_GEN_TRK-1:0] still_parked;
  tkt_mask_t                   elig_next;

  assign still_parked = parked_m & ~wake_m;
  assign elig_next = (tkt_v | tkt_take_m) & ~tkt_end_m & ~((tkt_asg | tkt_give_m) & ~tkt_pass_m)
      & ~tkt_mask_t'(still_parked);

  always_ff @(posedge clk) begin
    if (!rst_n) elig_any <= 1'b0;
    else elig_any <= |elig_next;
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_TICKET; r++) begin
      if (tkt_take_m[r]) older[r] <= tkt_v;
      else older[r] <= older[r] & ~tkt_take_m;
    end
  end

endmodule
