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

  // ---- Geometry ------------------------------------------------------------
  // Requests are searched in groups of eight: the lowest group with a request
  // after the last grant, else the lowest group with any request, and inside
  // it the lowest bit. No net of the search reaches more than a group.
  localparam int BIT_W = 3;
  localparam int GROUP = 1 << BIT_W;
  localparam int GROUPS = WIDTH / GROUP;
  localparam int GROUP_W = IDX_W - BIT_W;

  typedef logic [GROUP-1:0] bits_t;
  typedef logic [GROUPS-1:0] groups_t;

  if (GROUPS * GROUP != WIDTH || (1 << IDX_W) != WIDTH) begin : g_bad_width
    $error("hk_race_pick: WIDTH must be 2**IDX_W and a multiple of %0d", GROUP);
  end

  function automatic bits_t bits_first(bits_t x);
    bits_t r;
    r = '0;
    for (int b = GROUP - 1; b >= 0; b--) if (x[b]) r = bits_t'(1) << b;
    return r;
  endfunction

  function automatic groups_t groups_first(groups_t x);
    groups_t r;
    r = '0;
    for (int g = GROUPS - 1; g >= 0; g--) if (x[g]) r = groups_t'(1) << g;
    return r;
  endfunction

  function automatic bits_t bits_spread(bits_t x);
    bits_t r;
    r = x;
    for (int k = 1; k < GROUP; k = k * 2) r = r | (r << k);
    return r;
  endfunction

  function automatic groups_t groups_spread(groups_t x);
    groups_t r;
    r = x;
    for (int k = 1; k < GROUPS; k = k * 2) r = r | (r << k);
    return r;
  endfunction

  function automatic logic [BIT_W-1:0] bits_index(bits_t onehot);
    logic [BIT_W-1:0] r;
    r = '0;
    for (int b = 0; b < GROUP; b++) if (onehot[b]) r = r | BIT_W'(unsigned'(b));
    return r;
  endfunction

  function automatic logic [GROUP_W-1:0] groups_index(groups_t onehot);
    logic [GROUP_W-1:0] r;
    r = '0;
    for (int g = 0; g < GROUPS; g++) if (onehot[g]) r = r | GROUP_W'(unsigned'(g));
    return r;
  endfunction

  // ---- Pointer -------------------------------------------------------------
  // The last grant is kept as its masks, so the search starts at flops: the
  // groups after it, its own group and the bits after it in that group. Out
  // of reset every group counts as after it.
  groups_t group_after;
  groups_t group_at;
  bits_t   bit_after;

  // ---- Search ----------------------------------------------------------------
  bits_t   group_req   [GROUPS];
  bits_t   first_any   [GROUPS];
  bits_t   first_after [GROUPS];
  groups_t group_any;
  groups_t group_next;
  groups_t pick_group;
  logic    wrap;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    assign group_req[g] = request[g*GROUP+:GROUP];
    assign group_any[g] = group_req[g] != '0;
    assign first_any[g] = bits_first(group_req[g]);
    assign first_after[g] = bits_first(group_req[g] & bit_after);
    assign group_next[g]  = group_after[g] ? group_any[g]
                          : group_at[g] && ((group_req[g] & bit_after) != '0);
  end

  assign wrap       = group_next == '0;
  assign pick_group = groups_first(wrap ? group_any : group_next);
  assign any        = group_any != '0;

  bits_t pick_bits;

  always_comb begin
    pick_bits = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (pick_group[g]) begin
        pick_bits = pick_bits | ((!wrap && group_at[g]) ? first_after[g] : first_any[g]);
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      grant[g*GROUP+:GROUP] = pick_group[g] ? pick_bits : '0;
    end
  end

  assign index = {groups_index(pick_group), bits_index(pick_bits)};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_after <= '1;
      group_at    <= '0;
      bit_after   <= '0;
    end else if (take && any) begin
      group_after <= groups_spread(pick_group) << 1;
      group_at    <= pick_group;
      bit_after   <= bits_spread(pick_bits) << 1;
    end
  end

endmodule
