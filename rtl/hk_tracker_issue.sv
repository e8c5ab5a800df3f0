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
    output logic      cand_load,
    output tid_t      next_tid,
    output tid_mask_t next_m
);

  // ---- Age matrix -----------------------------------------------------------
  // older[i][j] is set when tracker j was allocated before tracker i. Only rows
  // and columns of valid trackers are meaningful. A request and a recall
  // allocated in one cycle are ordered request first. Allocations enter the
  // matrix a cycle late, which keeps the recall CAM off its 4,096 flops. A
  // tracker ready in the cycle after its allocation is searched from the
  // registered pool one cycle later, when its row and column are written.
  tid_mask_t older       [NUM_TRK];
  tid_mask_t new_m;
  tid_mask_t rec_m;
  logic      new_valid_q;
  tid_t      new_tid_q;
  logic      rec_valid_q;
  tid_t      rec_tid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      new_valid_q <= 1'b0;
      new_tid_q   <= '0;
      rec_valid_q <= 1'b0;
      rec_tid_q   <= '0;
    end else begin
      new_valid_q <= new_valid;
      new_tid_q   <= new_tid;
      rec_valid_q <= rec_valid;
      rec_tid_q   <= rec_tid;
    end
  end

  assign new_m = tid_bit(new_valid_q, new_tid_q);
  assign rec_m = tid_bit(rec_valid_q, rec_tid_q);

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
  // a younger one waiting for more than two batches. The pool is registered
  // before the age search, which keeps the pool's 64-way fan-out into the
  // matrix behind a flop. A pooled tracker is still ready a cycle later,
  // because only an offered tracker can be taken.
  tid_mask_t batch;
  tid_mask_t cand_m;
  logic      next_valid;
  logic      next_load;
  tid_mask_t held_m;
  tid_mask_t live;
  tid_mask_t pool;
  tid_mask_t pool_q;
  tid_mask_t pick_pool;
  tid_mask_t oldest;
  tid_t      pick_tid;
  logic      use_batch;
  logic      pick_valid;

  assign live      = batch & ready & ~held_m;
  assign use_batch = |live;
  assign pool      = use_batch ? live : (ready & ~held_m);
  assign pick_pool = pool_q & ~cand_m & ~next_m;

  always_comb begin
    pick_tid = '0;
    for (int i = 0; i < NUM_TRK; i++) begin
      oldest[i] = pick_pool[i] & ~|(pick_pool & older[i]);
      if (oldest[i]) pick_tid = pick_tid | tid_t'(i);
    end
  end

  assign pick_valid = |pick_pool;

  // ---- Next and candidate ---------------------------------------------------
  // The pick is held in a next register before it is offered, so the age
  // search ends in a register and the operation is selected from it. The
  // offered tracker stays on offer until the pipeline takes it, and a
  // tracker stays ready until it is taken.
  assign cand_load = ~cand_valid | take;
  assign next_load = ~next_valid | cand_load;
  assign held_m    = cand_m | next_m;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid <= 1'b0;
      cand_tid   <= '0;
      cand_m     <= '0;
      next_valid <= 1'b0;
      next_tid   <= '0;
      next_m     <= '0;
      batch      <= '0;
      pool_q     <= '0;
    end else begin
      if (cand_load) begin
        cand_valid <= next_valid;
        cand_tid   <= next_tid;
        cand_m     <= next_m;
      end
      if (next_load) begin
        next_valid <= pick_valid;
        next_tid   <= pick_tid;
        next_m     <= oldest;
      end
      batch  <= use_batch ? (batch & ready) : ready;
      pool_q <= pool;
    end
  end

endmodule
