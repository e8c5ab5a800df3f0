// ============================================================================
// hk_tracker_recall.sv  Recall tracker choice and the walk's claim
// ============================================================================

module hk_tracker_recall
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---- Free trackers --------------------------------------------------------
    input tid_mask_t free_m,
    input logic      gen_ok,
    input logic      pend_v,

    // ---- Recall requests in P5 ------------------------------------------------
    input logic vic_want,
    input logic vic_alloc,
    input logic walk_pass,
    input logic walk_valid,
    input logic walk_fit,
    input logic walk_alloc,

    // ---- Releases ---------------------------------------------------------------
    input logic rel_valid[2],
    input tid_t rel_tid  [2],

    // ---- Choice -----------------------------------------------------------------
    output logic      rsv_any,
    output tid_t      rec_tid,
    output tid_mask_t rec_cand,
    output logic      vic_avail,
    output logic      walk_avail
);

  // ---- Tracker choice -----------------------------------------------------------
  // A recall takes the lowest free reserved tracker, else the highest free
  // general one, which keeps it apart from the request's lowest.
  tid_t      gen_hi;
  tid_t      rsv_lo;
  tid_mask_t gen_free_m;
  tid_mask_t rsv_free_m;
  tid_mask_t gen_hi_m;
  tid_mask_t rsv_lo_m;
  logic      rsv_two;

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
  assign rsv_any    = |rsv_free_m;
  assign rsv_two    = |(rsv_free_m & ~rsv_lo_m);
  assign rec_cand   = rsv_any ? rsv_lo_m : gen_hi_m;
  assign rec_tid    = rsv_any ? rsv_lo : gen_hi;

  // A pending request pulse owns the allocation port, so recalls wait a cycle.
  // The second tracker is counted among the reserved ones only, because a
  // request can take a free general tracker at any time.
  logic one_free;
  logic two_free;

  assign one_free = ~pend_v & (rsv_any | gen_ok);
  assign two_free = ~pend_v & rsv_two;

  // ---- Walk claim and victims' turn ---------------------------------------------
  // While the claim keeps a tracker, victims need a second free reserved one.
  // After the walk is given a tracker with victims waiting, the walk needs a
  // second free reserved one until a victim is served or two reserved trackers
  // are released.
  localparam int REL_CNT_W = 2;

  logic                 claim_q;
  logic                 turn_q;
  logic                 vic_wait_q;
  logic [REL_CNT_W-1:0] turn_rel_q;
  logic [REL_CNT_W-1:0] rsv_rel_n;
  logic [  REL_CNT_W:0] turn_rel_sum;
  logic                 keep;
  logic                 walk_short;
  logic                 walk_drop;
  logic                 vic_short;
  logic                 turn_end;

  always_comb begin
    rsv_rel_n = '0;
    for (int k = 0; k < 2; k++) begin
      if (rel_valid[k] && int'(rel_tid[k]) >= NUM_GEN_TRK) rsv_rel_n = rsv_rel_n + 1'b1;
    end
  end

  assign keep         = claim_q & ~turn_q;
  assign vic_avail    = keep ? two_free : one_free;
  assign walk_avail   = turn_q ? two_free : one_free;

  assign walk_short   = walk_valid & walk_fit & ~walk_avail;
  assign walk_drop    = walk_alloc | (walk_pass & ~walk_valid);
  assign vic_short    = vic_want & ~vic_avail;
  assign turn_rel_sum = turn_rel_q + rsv_rel_n;
  assign turn_end     = vic_alloc | (turn_rel_sum >= (REL_CNT_W + 1)'(2));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claim_q    <= 1'b0;
      turn_q     <= 1'b0;
      vic_wait_q <= 1'b0;
      turn_rel_q <= '0;
    end else begin
      if (walk_drop) claim_q <= 1'b0;
      else if (walk_short) claim_q <= 1'b1;

      if (vic_alloc) vic_wait_q <= 1'b0;
      else if (vic_short) vic_wait_q <= 1'b1;

      if (walk_alloc && vic_wait_q) begin
        turn_q     <= 1'b1;
        turn_rel_q <= '0;
      end else if (turn_q) begin
        if (turn_end) turn_q <= 1'b0;
        turn_rel_q <= turn_rel_sum[REL_CNT_W-1:0];
      end
    end
  end

endmodule
