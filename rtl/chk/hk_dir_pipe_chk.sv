// ============================================================================
// hk_dir_pipe_chk.sv  Assertions for the filter pipeline
// ============================================================================

module hk_dir_pipe_chk
  import hk_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     init_done,
    input logic                     q_valid,
    input logic                     n_valid,
    input logic                     n_kill,
    input logic                     q_take,
    input logic                     n_take,
    input logic                     take,
    input logic        [BANK_W-1:0] take_bank,
    input set_t                     take_set,
    input logic                     write_any,
    input logic        [BANK_W-1:0] write_bank,
    input logic                     p2_valid,
    input logic                     p2_new,
    input lk_op_t                   p2_op,
    input logic                     p3_valid,
    input lk_op_t                   p3_op,
    input logic                     p4_valid,
    input lk_op_t                   p4_op,
    input lk_op_t                   p5_op,
    input logic                     p6_valid,
    input lk_op_t                   p6_op,
    input alloc_kind_e              alloc_kind,
    input way_mask_t                alloc_select,
    input way_mask_t                p4_match,
    input way_mask_t                p4_busy,
    input way_mask_t                p4_claimed,
    input way_mask_t                p4_uncorrectable,
    input logic                     p5_valid,
    input way_mask_t                p5_uncorrectable,
    input logic                     race_wr_en,
    input way_t                     race_wr_way,
    input logic                     race_replay,
    input logic                     commit_valid,
    input way_t                     p6_wr_way,
    input dir_entry_t               p6_wr_entry,
    input logic                     m_valid,
    input logic                     m_take,
    input logic                     m_ready,
    input logic                     m_urgent,
    input logic                     walk_pass,
    input way_mask_t                walk_candidates,
    input way_mask_t                p4_shared,
    input way_mask_t                p4_exclusive,
    input logic        [WAY_GROUPS-1:0] ram_enable    [BANKS],
    input logic        [WAY_GROUPS-1:0] p6_group_write
);

  localparam int FLIGHT = 5;
  localparam int CODE_W = ENTRY_RAW_W;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---- Arbitration ---------------------------------------------------------
  a_one_grant :
  assert property ($onehot0({q_take, n_take, m_take}));
  a_m_grant_valid :
  assert property (m_take |-> m_valid && m_ready);
  a_m_slot_bound :
  assert property (m_urgent && m_ready |-> m_take)
  else $error("maintenance pass waited past its slot bound");
  a_q_grant_valid :
  assert property (q_take |-> q_valid);
  a_n_grant_valid :
  assert property (n_take |-> n_valid);
  a_no_grant_in_init :
  assert property (!init_done |-> !take);
  a_write_wins :
  assert property (take && write_any |-> take_bank != write_bank);

  // ---- Macro activity ---------------------------------------------------------
  // A macro is enabled only to initialize, to read the bank taken in P1, or
  // to write a way group that the P6 row changes.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank_use
    for (genvar g = 0; g < WAY_GROUPS; g++) begin : g_group_use
      a_ram_enable_used :
      assert property (ram_enable[b][g] |-> !init_done || (take && take_bank == b) ||
                       (write_any && write_bank == b && p6_group_write[g]))
      else $error("filter macro %0d.%0d enabled with no use", b, g);
    end
  end

  // ---- Same-set interlock ----------------------------------------------------
  logic [FLIGHT-1:0] flight_valid;
  set_t              flight_set   [FLIGHT];
  logic              set_clash;
  logic              take_clash;

  assign flight_valid  = {p6_valid, p5_valid, p4_valid, p3_valid, p2_valid};
  assign flight_set[0] = line_set(p2_op.line);
  assign flight_set[1] = line_set(p3_op.line);
  assign flight_set[2] = line_set(p4_op.line);
  assign flight_set[3] = line_set(p5_op.line);
  assign flight_set[4] = line_set(p6_op.line);

  always_comb begin
    set_clash  = 1'b0;
    take_clash = 1'b0;
    for (int i = 0; i < FLIGHT; i++) begin
      if (flight_valid[i] && flight_set[i] == take_set) take_clash = 1'b1;
      for (int j = i + 1; j < FLIGHT; j++) begin
        if (flight_valid[i] && flight_valid[j] && flight_set[i] == flight_set[j]) set_clash = 1'b1;
      end
    end
  end

  a_interlock :
  assert property (!set_clash);
  a_grant_clear :
  assert property (take |-> !take_clash);

  // ---- Latency -------------------------------------------------------------
  a_q_latency :
  assert property (q_take |-> ##4 p5_valid);
  a_n_latency :
  assert property (n_take ##1 !n_kill |-> ##3 p5_valid);
  a_killed :
  assert property (n_take ##1 n_kill |-> ##3 !p5_valid);
  a_p5_source :
  assert property (p5_valid |-> $past(take, 4));
  a_p2_source :
  assert property (p2_valid |-> $past(take) && (p2_new == $past(n_take)));

  // ---- Hit and allocation --------------------------------------------------
  a_hit_unique :
  assert property (p4_valid |-> $onehot0(p4_match));
  a_hit_readable :
  assert property (p4_valid |-> (p4_match & p4_uncorrectable) == '0);
  a_walk_choice :
  assert property (p4_valid && walk_pass && alloc_kind == ALLOC_VICTIM |-> $onehot(
      alloc_select
  ) && (alloc_select & walk_candidates &
        (p4_shared | p4_exclusive) & ~p4_uncorrectable & ~p4_op.skip) != '0);
  a_walk_none :
  assert property (p4_valid && walk_pass |-> alloc_kind inside {ALLOC_VICTIM, ALLOC_NONE});
  a_alloc_usable :
  assert property (p4_valid && p4_op.kind != LK_INSTALL && !walk_pass
                   && (alloc_kind == ALLOC_EMPTY || alloc_kind == ALLOC_VICTIM)
                   |-> $onehot(
      alloc_select
  ) && (alloc_select & (p4_busy | p4_claimed | p4_uncorrectable)) == '0);
  a_claim_held :
  assert property (p4_valid && p4_op.kind != LK_INSTALL && !walk_pass && alloc_kind == ALLOC_CLAIM
                   |-> $onehot(
      alloc_select
  ) && (alloc_select & p4_busy) != '0 && (alloc_select & (p4_claimed | p4_uncorrectable)) == '0);
  a_none_empty :
  assert property (p4_valid && alloc_kind == ALLOC_NONE |-> alloc_select == '0);

  // ---- Decision and commit -------------------------------------------------
  a_write_way :
  assert property (p5_valid && race_wr_en && !race_replay |-> race_wr_way < WAY_W'(WAYS)
                   && !p5_uncorrectable[race_wr_way]);
  a_commit_way :
  assert property (commit_valid |-> p6_wr_way < WAY_W'(WAYS));
  a_commit_state :
  assert property (commit_valid |-> p6_wr_entry.state != DIR_X);

  // ---- Committed entry -----------------------------------------------------
  // The entry proof of make formal: an E entry has one owner, the requester of
  // a request pass or the target of a stashing write, and no sharer. An S entry has sharers and no owner, with
  // the LP64 field well formed, and an I entry is empty. The requester of an
  // install pass is not seen here, so its owner is not compared.
  function automatic logic sharers_ok(sharers_t s);
    logic ok;
    if (!LP64) return 1'b1;
    ok = 1'b1;
    if (s[MODE_BIT]) begin
      for (int b = NUM_GROUPS; b < MODE_BIT; b++) if (s[b]) ok = 1'b0;
      if (sh_groups(s) == '0) ok = 1'b0;
    end else begin
      for (int k = 0; k < NUM_PTRS; k++) begin
        if (!slot_valid(s, k) && s[k*PTR_SLOT_W+:PTR_SLOT_W] != '0) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  a_commit_exclusive :
  assert property (commit_valid && p6_wr_entry.state == DIR_E |-> p6_wr_entry.sharers == '0
                   && (p6_op.kind == LK_INSTALL || p6_wr_entry.owner == (
      p6_op.kind == LK_IO && p6_op.stash.valid ? p6_op.stash.target : p6_op.src)))
  else $error("E entry committed with sharers or another owner");
  a_commit_shared :
  assert property (commit_valid && p6_wr_entry.state == DIR_S |-> p6_wr_entry.owner == '0
                   && !sh_empty(p6_wr_entry.sharers) && sharers_ok(p6_wr_entry.sharers))
  else $error("S entry committed with an owner or a malformed sharer field");
  a_commit_empty :
  assert property (commit_valid && p6_wr_entry.state == DIR_I |-> p6_wr_entry.sharers == '0
                   && p6_wr_entry.owner == '0)
  else $error("I entry committed with a holder");

  // ---- SECDED round trip ---------------------------------------------------
  // Every committed entry is encoded, then decoded clean, with one flipped bit
  // and with two, walking the flipped positions over successive commits.
  logic [7:0] flip_first;
  logic [7:0] flip_gap;
  logic [7:0] flip_second;
  entry_raw_t clean_code;
  entry_raw_t single_code;
  entry_raw_t double_code;
  entry_raw_t clean_fixed;
  entry_raw_t single_fixed;
  entry_raw_t double_fixed;
  dir_entry_t clean_data;
  dir_entry_t single_data;
  dir_entry_t double_data;
  logic [2:0] corrected;
  logic [2:0] uncorrectable;
  logic [ECC_W-1:0] syndrome[3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flip_first <= '0;
      flip_gap   <= 8'd1;
    end else if (commit_valid) begin
      if (flip_first == 8'(CODE_W - 1)) begin
        flip_first <= '0;
        flip_gap   <= (flip_gap == 8'(CODE_W - 1)) ? 8'd1 : flip_gap + 8'd1;
      end else begin
        flip_first <= flip_first + 8'd1;
      end
    end
  end

  assign flip_second = (flip_first + flip_gap >= 8'(CODE_W)) ? flip_first + flip_gap - 8'(CODE_W)
                                                              : flip_first + flip_gap;
  assign single_code = clean_code ^ (entry_raw_t'(1) << flip_first);
  assign double_code = single_code ^ (entry_raw_t'(1) << flip_second);

  hk_secded_enc #(
      .DATA_W (ENTRY_W),
      .CHECK_W(ECC_W)
  ) u_enc (
      .data(p6_wr_entry),
      .code(clean_code)
  );

  hk_secded_dec #(
      .DATA_W (ENTRY_W),
      .CHECK_W(ECC_W)
  ) u_dec_clean (
      .code         (clean_code),
      .fixed        (clean_fixed),
      .data         (clean_data),
      .corrected    (corrected[0]),
      .uncorrectable(uncorrectable[0]),
      .syndrome     (syndrome[0])
  );

  hk_secded_dec #(
      .DATA_W (ENTRY_W),
      .CHECK_W(ECC_W)
  ) u_dec_single (
      .code         (single_code),
      .fixed        (single_fixed),
      .data         (single_data),
      .corrected    (corrected[1]),
      .uncorrectable(uncorrectable[1]),
      .syndrome     (syndrome[1])
  );

  hk_secded_dec #(
      .DATA_W (ENTRY_W),
      .CHECK_W(ECC_W)
  ) u_dec_double (
      .code         (double_code),
      .fixed        (double_fixed),
      .data         (double_data),
      .corrected    (corrected[2]),
      .uncorrectable(uncorrectable[2]),
      .syndrome     (syndrome[2])
  );

  a_code_clean :
  assert property (commit_valid |-> !corrected[0] && !uncorrectable[0]
                   && clean_data == p6_wr_entry && clean_fixed == clean_code
                   && syndrome[0] == '0);
  a_code_single :
  assert property (commit_valid |-> corrected[1] && !uncorrectable[1]
                   && single_data == p6_wr_entry && single_fixed == clean_code);
  a_code_double :
  assert property (commit_valid |-> !corrected[2] && uncorrectable[2]
                   && double_fixed == double_code);

  // ---- Initialization ------------------------------------------------------------
  a_empty_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !(p2_valid || p3_valid || p4_valid || p5_valid || p6_valid))
  else $error("operation in the pipeline during filter initialization");

  a_new_valid :
  assert property (@(posedge clk) disable iff (!rst_n) p2_new |-> p2_valid)
  else $error("P2 marks a new request with no operation");

  logic unused_inputs;
  assign unused_inputs = ^{double_data, p2_op, p3_op, p4_op, p5_op, p6_op};

endmodule
