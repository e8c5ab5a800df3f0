// ============================================================================
// hk_chk_arm.sv  Checker enable once the unit has been reset
// ============================================================================

module hk_chk_arm (
    input logic clk,
    input logic rst_n,
    input logic port_on
);

  // ---- First reset ------------------------------------------------------------
  // From an unknown or random start the unit's reset register holds no value
  // of the testbench until the third edge, and a low it shows before then may
  // reset the unit without flushing what rst_n has not reached. Only a low
  // sampled from the third edge on counts as the first reset, however many
  // edges it lasts. The flags start known because they belong to the checks,
  // not to the design.
  bit [1:0] edges;
  bit       reset_seen;

  initial begin
    edges      = 2'd0;
    reset_seen = 1'b0;
  end

  always @(posedge clk) begin
    if (edges != 2'd2) edges <= edges + 2'd1;
    if (rst_n === 1'b0 && edges == 2'd2) reset_seen <= 1'b1;
  end

  // ---- Enables ------------------------------------------------------------------
  // port_armed also needs the unit's port open. The standard reads a disable
  // condition as it stands after the rising edge, and some simulators take its
  // value from before the edge. Both flags change only at the falling edge, so
  // the two readings agree, and a check that starts at an edge where the unit
  // is reset is disabled in both. The checkers read the flags by name.
  bit armed;
  bit port_armed;

  initial begin
    armed      = 1'b0;
    port_armed = 1'b0;
  end

  always @(negedge clk) begin
    armed      <= reset_seen && rst_n === 1'b1;
    port_armed <= reset_seen && rst_n === 1'b1 && port_on === 1'b1;
  end

  // ---- Never armed --------------------------------------------------------------
  final if (!reset_seen) $error("%m: the unit was never reset, so its checks never ran");

endmodule
