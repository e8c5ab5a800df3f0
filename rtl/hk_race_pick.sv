// ============================================================================
// hk_race_pick.sv  Round-robin pick over tracker requests
// ============================================================================

module hk_race_pick #(
    parameter int WIDTH = 64,
    parameter int IDX_W = 6
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] request,
    input  logic             take,
    output logic [WIDTH-1:0] grant,
    output logic [IDX_W-1:0] index,
    output logic             any
);

  // ---- Helpers -------------------------------------------------------------
  // Log-depth prefix OR: every bit at or above the lowest set bit.
  function automatic logic [2*WIDTH-1:0] spread_wide(logic [2*WIDTH-1:0] x);
    logic [2*WIDTH-1:0] r;
    r = x;
    for (int s = 1; s < 2 * WIDTH; s = s * 2) r = r | (r << s);
    return r;
  endfunction

  function automatic logic [WIDTH-1:0] spread_up(logic [WIDTH-1:0] x);
    logic [WIDTH-1:0] r;
    r = x;
    for (int s = 1; s < WIDTH; s = s * 2) r = r | (r << s);
    return r;
  endfunction

  // ---- Pick ----------------------------------------------------------------
  // The requests at or above the pointer sit in the low half and all requests
  // in the high half, so one lowest-set-bit search wraps around without a
  // second search and a select.
  logic [  WIDTH-1:0] above;
  logic [2*WIDTH-1:0] doubled;
  logic [2*WIDTH-1:0] first;

  assign doubled = {request, request & above};
  assign first   = doubled & ~(spread_wide(doubled) << 1);
  assign grant   = first[WIDTH-1:0] | first[2*WIDTH-1:WIDTH];
  assign any     = |request;

  always_comb begin
    index = '0;
    for (int i = 0; i < WIDTH; i++) begin
      if (grant[i]) index = index | IDX_W'(unsigned'(i));
    end
  end

  // ---- Pointer -------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      above <= '0;
    end else if (take && any) begin
      above <= spread_up(grant) << 1;
    end
  end

endmodule
