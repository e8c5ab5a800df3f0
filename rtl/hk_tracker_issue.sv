// ============================================================================
// hk_tracker_issue.sv  Issue order of trackers ready to look up
// ============================================================================

module hk_tracker_issue
  import hk_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      new_valid,
    input  tid_t      new_tid,
    input  logic      rec_valid,
    input  tid_t      rec_tid,
    input  tid_mask_t ready,
    input  logic      take,
    output logic      cand_valid,
    output tid_t      cand_tid,
    output logic      pick_load,
    output tid_t      pick_tid
);

  function automatic tid_mask_t tid_bit(tid_t t);
    return tid_mask_t'(1) << t;
  endfunction

  // ---- Age matrix -----------------------------------------------------------
  // older[i][j] is set when tracker j was allocated before tracker i. Only rows
  // and columns of valid trackers are meaningful. A request and a recall
  // allocated in one cycle are ordered request first.
  tid_mask_t older [NUM_TRK];
  tid_mask_t new_m;
  tid_mask_t rec_m;

  assign new_m = new_valid ? tid_bit(new_tid) : '0;
  assign rec_m = rec_valid ? tid_bit(rec_tid) : '0;

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_TRK; r++) begin
      if (new_m[r]) begin
        older[r] <= ~new_m & ~rec_m;
      end else if (rec_m[r]) begin
        older[r] <= ~rec_m;
      end else begin
        older[r] <= older[r] & ~new_m & ~rec_m;
      end
    end
  end

  // ---- Batch ----------------------------------------------------------------
  // Ready trackers are issued in batches, oldest first within a batch. A tracker
  // that becomes ready joins the next batch, so a replaying tracker cannot keep
  // a younger one waiting for more than two batches.
  tid_mask_t batch;
  tid_mask_t cand_m;
  tid_mask_t live;
  tid_mask_t pool;
  tid_mask_t oldest;
  logic      use_batch;
  logic      pick_valid;
  logic      keep;

  assign cand_m    = cand_valid ? tid_bit(cand_tid) : '0;
  assign live      = batch & ready & ~cand_m;
  assign use_batch = |live;
  assign pool      = use_batch ? live : (ready & ~cand_m);

  always_comb begin
    pick_tid = '0;
    for (int i = 0; i < NUM_TRK; i++) begin
      oldest[i] = pool[i] & ~|(pool & older[i]);
      if (oldest[i]) pick_tid = pick_tid | tid_t'(i);
    end
  end

  assign pick_valid = |pool;

  // ---- Candidate ------------------------------------------------------------
  // The offered tracker stays on offer until the pipeline takes it.
  assign keep       = cand_valid & ~take & ready[cand_tid];
  assign pick_load  = ~keep;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid <= 1'b0;
      cand_tid   <= '0;
      batch      <= '0;
    end else begin
      if (pick_load) begin
        cand_valid <= pick_valid;
        cand_tid   <= pick_tid;
      end
      batch <= use_batch ? (batch & ready) : ready;
    end
  end

endmodule
