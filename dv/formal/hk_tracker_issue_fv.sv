// ============================================================================
// hk_tracker_issue_fv.sv  Formal harness of the lookup issue order
// ============================================================================

module hk_tracker_issue_fv
  import hk_pkg::*;
#(
    parameter int HEAD_WAIT_MAX = 2 * NUM_TRK + 4
) (
    input logic      clk,
    input logic      new_valid,
    input tid_t      new_tid,
    input logic      rec_valid,
    input tid_t      rec_tid,
    input tid_mask_t ready,
    input tid_mask_t rel_m,
    input logic      q_take
);

  // ---- Reset ------------------------------------------------------------------
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // ---- Issue logic ------------------------------------------------------------
  logic      cand_valid;
  tid_t      cand_tid;
  logic      cand_load;
  tid_t      next_tid;
  tid_mask_t next_m;
  logic      take;

  assign take = cand_valid & q_take;

  hk_tracker_issue u_issue (
      .clk       (clk),
      .rst_n     (rst_n),
      .new_valid (new_valid),
      .new_tid   (new_tid),
      .rec_valid (rec_valid),
      .rec_tid   (rec_tid),
      .ready     (ready),
      .take      (take),
      .cand_valid(cand_valid),
      .cand_tid  (cand_tid),
      .cand_load (cand_load),
      .next_tid  (next_tid),
      .next_m    (next_m)
  );

  // ---- Tracker obligations ------------------------------------------------------
  // A tracker is valid from the cycle after its allocation until its rel_m,
  // is ready only while valid, is not released while ready, and stays ready
  // until it is taken from the offer. Only free trackers are allocated.
  tid_mask_t valid;
  tid_mask_t alloc_m;
  tid_mask_t taken_m;
  tid_mask_t ready_q;
  tid_mask_t taken_q;

  assign alloc_m = (new_valid ? tid_mask_t'(1) << new_tid : '0)
                 | (rec_valid ? tid_mask_t'(1) << rec_tid : '0);
  assign taken_m = take ? tid_mask_t'(1) << cand_tid : '0;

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

  m_ready :
  assume property (@(posedge clk) !rst_n || (ready & ~valid) == '0);
  m_release :
  assume property (@(posedge clk) !rst_n || (rel_m & (ready | ~valid)) == '0);
  m_alloc :
  assume property (@(posedge clk)
    !rst_n || ((alloc_m & (valid | rel_m)) == '0
               && !(new_valid && rec_valid && new_tid == rec_tid)));
  m_stay :
  assume property (@(posedge clk) !rst_n || (ready_q & ~taken_q & ~ready) == '0);
  m_leave :
  assume property (@(posedge clk) !rst_n || (taken_q & ready) == '0);

  // ---- Ready wait -------------------------------------------------------------------
  // Counts the cycles in which a ready tracker waits and the offer moves, as the
  // head count of the tracker reference does.
  localparam int WAIT_W = $clog2(HEAD_WAIT_MAX + 2);

  logic [WAIT_W-1:0] wait_cnt[NUM_TRK];

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_TRK; i++) begin
      if (!rst_n || !ready[i] || taken_m[i]) wait_cnt[i] <= '0;
      else if (cand_load && int'(wait_cnt[i]) <= HEAD_WAIT_MAX) wait_cnt[i] <= wait_cnt[i] + 1'b1;
    end
  end

  logic late;

  always_comb begin
    late = 1'b0;
    for (int i = 0; i < NUM_TRK; i++) if (int'(wait_cnt[i]) > HEAD_WAIT_MAX) late = 1'b1;
  end

  p_ready_wait :
  assert property (@(posedge clk) !rst_n || !late);

endmodule
