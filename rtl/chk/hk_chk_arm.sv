// ============================================================================
// hk_chk_arm.sv  Checker enable once the unit has been reset
// ============================================================================

module hk_chk_arm (
    input logic clk,
    input logic rst_n
);

  // A run from an unknown or random state leaves the unit's reset register
  // undefined for the first two edges, and an undefined low there resets the
  // unit without flushing what rst_n has not reached, so the checks wait for
  // two edges in a row that reset the unit. The flags start known because
  // they belong to the checks, not to the design. The checkers read armed by
  // name.
  bit   low_seen;
  bit   reset_seen;
  logic armed;

  initial begin
    low_seen   = 1'b0;
    reset_seen = 1'b0;
  end

  always @(posedge clk) begin
    low_seen <= rst_n === 1'b0;
    if (rst_n === 1'b0 && low_seen) reset_seen <= 1'b1;
  end

  assign armed = reset_seen && rst_n === 1'b1;

endmodule
