// ============================================================================
// hk_maint_scrub.sv  ECC scrub interval timer and set cursor
// ============================================================================

module hk_maint_scrub
  import hk_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  slice_t        slice_id,
    input  logic          enable,
    input  logic   [23:0] interval,
    output logic          pass_valid,
    output lk_op_t        pass_op,
    input  logic          pass_take,
    output logic   [31:0] status
);

  localparam int INTERVAL_W = 24;
  localparam int ROUNDS_W = 16;
  localparam logic [INTERVAL_W-1:0] MIN_INTERVAL = INTERVAL_W'(16);

  logic [INTERVAL_W-1:0] timer;
  logic [INTERVAL_W-1:0] period;
  logic                  pending;
  set_t                  next_set;
  logic [  ROUNDS_W-1:0] rounds;

  assign period = (interval < MIN_INTERVAL) ? MIN_INTERVAL : interval;

  // ---- Timer --------------------------------------------------------------------
  // The timer stops while a pass waits for its slot, so a late pass delays the
  // next one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer    <= '0;
      pending  <= 1'b0;
      next_set <= '0;
      rounds   <= '0;
    end else if (!enable) begin
      timer   <= '0;
      pending <= 1'b0;
    end else if (pending) begin
      if (pass_take) begin
        pending  <= 1'b0;
        timer    <= '0;
        next_set <= next_set + set_t'(1);
        if (next_set == set_t'(NUM_SETS - 1)) rounds <= rounds + ROUNDS_W'(1);
      end
    end else if (timer >= period - INTERVAL_W'(1)) begin
      pending <= 1'b1;
    end else begin
      timer <= timer + INTERVAL_W'(1);
    end
  end

  // ---- Pass -----------------------------------------------------------------------
  always_comb begin
    pass_op      = '0;
    pass_op.kind = LK_MAINT;
    pass_op.mop  = MNT_SCRUB;
    pass_op.line = make_line('0, next_set, slice_id);
  end

  assign pass_valid = pending;
  assign status     = {rounds, 5'd0, next_set};

endmodule
