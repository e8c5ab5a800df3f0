// ============================================================================
// hk_tracker_issue_env.sv  Tracker obligations and ready wait of the issue logic
// ============================================================================

module hk_tracker_issue_env
  import hk_pkg::*;
#(
    parameter int HEAD_WAIT_MAX = 2 * NUM_TRK + 4
) (
    input  logic      clk,
    input  logic      rst_n,
    input  tid_mask_t ready,
    input  tid_mask_t rel_m,
    input  logic      new_valid,
    input  tid_t      new_tid,
    input  logic      rec_valid,
    input  tid_t      rec_tid,
    input  logic      take,
    input  tid_t      cand_tid,
    input  logic      cand_load,
    output tid_mask_t valid,
    output logic      obl_ok,
    output logic      wait_late,
    output logic      pass_late
);

  localparam int ISSUE_BOUND = 2 * NUM_TRK;
  localparam int WAIT_W = $clog2(HEAD_WAIT_MAX + 2);
  localparam int PASS_W = $clog2(ISSUE_BOUND + 2);

  // ---- Obligations --------------------------------------------------------------
  // A tracker is valid from the cycle after its allocation until its release,
  // is ready only while valid, is not released while ready, and stays ready
  // until it is taken from the offer, after which it is not ready. Only free
  // trackers are allocated, and the two allocations of a cycle differ.
  tid_mask_t alloc_m;
  tid_mask_t taken_m;
  tid_mask_t ready_q;
  tid_mask_t taken_q;

  assign alloc_m = tid_bit(new_valid, new_tid) | tid_bit(rec_valid, rec_tid);
  assign taken_m = tid_bit(take, cand_tid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid   <= '0;
      ready_q <= '0;
      taken_q <= '0;
    end else begin
      valid   <= (valid & ~rel_m) | alloc_m;
      ready_q <= ready;
      taken_q <= taken_m;
    end
  end

  assign obl_ok = (ready & ~valid) == '0
               && (rel_m & (ready | ~valid)) == '0
               && (alloc_m & (valid | rel_m)) == '0
               && !(new_valid && rec_valid && new_tid == rec_tid)
               && (ready_q & ~taken_q & ~ready) == '0
               && (taken_q & ready) == '0;

  // ---- Ready wait ---------------------------------------------------------------
  // The wait counts the cycles in which a ready tracker waits and the offer
  // moves, as the head count of the tracker reference does. The pass count
  // is the issue bound of the tracker checker, the lookups issued past a
  // ready tracker, at most two batches.
  logic [WAIT_W-1:0] wait_cnt[NUM_TRK];
  logic [PASS_W-1:0] pass_cnt[NUM_TRK];

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_TRK; i++) begin
      if (!rst_n || !ready[i] || taken_m[i]) begin
        wait_cnt[i] <= '0;
        pass_cnt[i] <= '0;
      end else begin
        if (cand_load && int'(wait_cnt[i]) <= HEAD_WAIT_MAX) wait_cnt[i] <= wait_cnt[i] + 1'b1;
        if (take && int'(pass_cnt[i]) <= ISSUE_BOUND) pass_cnt[i] <= pass_cnt[i] + 1'b1;
      end
    end
  end

  always_comb begin
    wait_late = 1'b0;
    pass_late = 1'b0;
    for (int i = 0; i < NUM_TRK; i++) begin
      if (int'(wait_cnt[i]) > HEAD_WAIT_MAX) wait_late = 1'b1;
      if (int'(pass_cnt[i]) > ISSUE_BOUND) pass_late = 1'b1;
    end
  end

endmodule
