// ============================================================================
// hk_race_queue.sv  One outbound message stream over the trackers
// ============================================================================

module hk_race_queue
  import hk_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  tid_mask_t request,
    input  logic      ready,
    output tid_mask_t take,
    output tid_mask_t load_mask,
    output logic      valid,
    output tid_t      tid
);

  // ---- Geometry ------------------------------------------------------------
  // The pick is split over two registers: each group of eight trackers keeps
  // a winner chosen round-robin among its own requests, and the output is
  // chosen round-robin among the group winners. Neither search reaches past
  // eight requests, which costs a cycle between a request and its pick.
  localparam int BIT_W = 3;
  localparam int GROUP = 1 << BIT_W;
  localparam int GROUPS = NUM_TRK / GROUP;
  localparam int GROUP_W = TID_W - BIT_W;

  typedef logic [GROUP-1:0] bits_t;
  typedef logic [GROUPS-1:0] groups_t;

  if (GROUPS * GROUP != NUM_TRK || GROUPS > (1 << GROUP_W)) begin : g_bad_width
    $error("hk_race_queue: %0d trackers do not split into groups of %0d", NUM_TRK, GROUP);
  end

  function automatic bits_t bits_first(bits_t x);
    return x & ~(bits_t'(x << 1) | bits_t'(x << 2) | bits_t'(x << 3) | bits_t'(x << 4)
                 | bits_t'(x << 5) | bits_t'(x << 6) | bits_t'(x << 7));
  endfunction

  function automatic bits_t bits_after(bits_t x);
    bits_t r;
    r = x;
    for (int k = 1; k < GROUP; k = k * 2) r = r | (r << k);
    return r << 1;
  endfunction

  function automatic groups_t groups_first(groups_t x);
    groups_t r;
    r = '0;
    for (int g = GROUPS - 1; g >= 0; g--) if (x[g]) r = groups_t'(1) << g;
    return r;
  endfunction

  function automatic groups_t groups_after(groups_t x);
    groups_t r;
    r = x;
    for (int k = 1; k < GROUPS; k = k * 2) r = r | (r << k);
    return r << 1;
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

  // The slots hear of a pick a cycle later (take), so a picked tracker still
  // requests in the next cycle and is left out of it.
  tid_mask_t taken_q;
  tid_mask_t live;
  logic      load;
  groups_t   pick_group;

  assign live = request & ~taken_q;

  // ---- Group winners -------------------------------------------------------
  // A group looks for a new winner when it has none, when its winner stopped
  // requesting, or when its winner is picked. The search resumes after the
  // last winner and leaves out the current one.
  groups_t win_valid_q;
  bits_t   win_q       [GROUPS];
  bits_t   last_q      [GROUPS];
  groups_t win_ok;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    bits_t group_req;
    bits_t cand;
    bits_t cand_after;
    bits_t next_win;
    logic  reload;

    assign group_req  = live[g*GROUP+:GROUP];
    assign win_ok[g]  = win_valid_q[g] && (win_q[g] & group_req) != '0;
    assign cand       = group_req & ~(win_valid_q[g] ? win_q[g] : '0);
    assign cand_after = cand & bits_after(last_q[g]);
    assign next_win   = bits_first((cand_after != '0) ? cand_after : cand);
    assign reload     = !win_ok[g] || (load && pick_group[g]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        win_valid_q[g] <= 1'b0;
        win_q[g]       <= '0;
        last_q[g]      <= '0;
      end else if (reload) begin
        win_valid_q[g] <= cand != '0;
        win_q[g]       <= next_win;
        if (cand != '0) last_q[g] <= next_win;
      end
    end
  end

  // ---- Output pick -----------------------------------------------------------
  // Out of reset every group counts as after the last pick.
  groups_t group_after_q;
  groups_t ok_after;
  bits_t   pick_bits;
  logic    any;

  assign ok_after   = win_ok & group_after_q;
  assign pick_group = groups_first((ok_after != '0) ? ok_after : win_ok);
  assign any        = win_ok != '0;
  assign load       = any && (!valid || ready);

  always_comb begin
    pick_bits = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (pick_group[g]) pick_bits = pick_bits | win_q[g];
    end
    for (int g = 0; g < GROUPS; g++) begin
      load_mask[g*GROUP+:GROUP] = (load && pick_group[g]) ? win_q[g] : '0;
    end
  end

  // ---- Output register -----------------------------------------------------
  assign take = taken_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid         <= 1'b0;
      tid           <= '0;
      taken_q       <= '0;
      group_after_q <= '1;
    end else begin
      taken_q <= load_mask;
      if (load) begin
        valid         <= 1'b1;
        tid           <= {groups_index(pick_group), bits_index(pick_bits)};
        group_after_q <= groups_after(pick_group);
      end else if (ready) begin
        valid <= 1'b0;
      end
    end
  end

endmodule
