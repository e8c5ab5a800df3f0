// ============================================================================
// hk_dir_pipe.sv  Six-stage snoop filter pipeline
// ============================================================================

module hk_dir_pipe
  import hk_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
           hk_lookup_if.pipe lookup,
           hk_busy_if.pipe   busy,
           hk_decide_if.pipe decide,
           hk_commit_if.pipe commit,
           hk_mem_if.pipe    mem,
           hk_maint_if.pipe  maint,
           hk_err_if.src     err_corr,
           hk_err_if.src     err_fence,
    output logic             init_done
);

  localparam int GROUP_W = WAYS_PER_GROUP * ENTRY_RAW_W;
  localparam int FLIGHT = 5;
  localparam logic [15:0] LFSR_SEED = 16'hACE1;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [GROUP_W-1:0] group_row_t;

  if (GROUP_W > RAM_W) begin : g_row_too_wide
    $error("hk_dir_pipe: %0d ways do not fit in one RAM row", WAYS_PER_GROUP);
  end

  function automatic dir_entry_t select_entry(entry_raw_t [WAYS-1:0] codes, way_mask_t select);
    dir_entry_t entry;
    entry = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (select[w]) entry = entry | dir_entry_t'(codes[w][ENTRY_RAW_W-1:ECC_W]);
    end
    return entry;
  endfunction

  // ---- Stage registers -----------------------------------------------------
  logic                         p2_valid;
  logic                         p2_new;
  lk_op_t                       p2_op;

  logic                         p3_valid;
  lk_op_t                       p3_op;
  group_row_t                   p3_row            [WAY_GROUPS];

  logic                         p4_valid;
  lk_op_t                       p4_op;
  entry_raw_t  [      WAYS-1:0] p4_fixed;
  way_mask_t                    p4_corrected;
  way_mask_t                    p4_uncorrectable;
  way_mask_t                    p4_upset;
  logic        [     ECC_W-1:0] p4_syndrome       [      WAYS];
  way_mask_t                    p4_empty;
  way_mask_t                    p4_shared;
  way_mask_t                    p4_exclusive;
  way_mask_t                    p4_match;
  way_mask_t                    p4_victim_match;
  way_mask_t                    p4_busy;
  way_mask_t                    p4_claimed;

  logic                         p5_valid;
  lk_op_t                       p5_op;
  logic                         p5_hit;
  way_t                         p5_hit_way;
  dir_entry_t                   p5_hit_entry;
  alloc_kind_e                  p5_alloc_kind;
  way_t                         p5_alloc_way;
  dir_entry_t                   p5_alloc_entry;
  line_t                        p5_alloc_line;
  logic                         p5_fenced;
  stash_way_e                   p5_stash_way;
  logic                         p5_release;
  logic                         p5_release_hit;
  entry_raw_t  [      WAYS-1:0] p5_fixed;
  way_mask_t                    p5_rewrite;
  way_mask_t                    p5_uncorrectable;
  way_mask_t                    p5_cleared;
  logic                         p5_corr_any;
  way_t                         p5_corr_way;
  logic        [     ECC_W-1:0] p5_corr_syndrome;
  tag_t                         p5_corr_tag;
  logic                         p5_upset_any;
  way_t                         p5_upset_way;
  logic        [     ECC_W-1:0] p5_upset_syndrome;

  logic                         p6_valid;
  lk_op_t                       p6_op;
  entry_raw_t  [      WAYS-1:0] p6_fixed;
  logic        [WAY_GROUPS-1:0] p6_group_write;
  way_mask_t                    p6_uncorrectable;
  logic                         p6_wr_en;
  way_t                         p6_wr_way;
  dir_entry_t                   p6_wr_entry;
  tid_t                         p6_vic_tid;

  set_t                         p2_set;
  set_t                         p6_set;

  assign p2_set = line_set(p2_op.line);
  assign p6_set = line_set(p6_op.line);

  // ---- Initialization ------------------------------------------------------
  row_t init_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_row  <= '0;
      init_done <= 1'b0;
    end else if (!init_done) begin
      init_row  <= init_row + row_t'(1);
      init_done <= (init_row == row_t'(ROWS - 1));
    end
  end

  assign maint.init_done = init_done;

  // ---- P6 write-back -------------------------------------------------------
  group_row_t group_data   [WAY_GROUPS];
  logic       commit_valid;
  logic       write_any;
  bank_t      write_bank;
  row_t       write_row;

  hk_dir_write u_write (
      .valid           (p6_valid),
      .op              (p6_op),
      .fixed           (p6_fixed),
      .uncorrectable   (p6_uncorrectable),
      .wr_en           (p6_wr_en),
      .wr_way          (p6_wr_way),
      .wr_entry        (p6_wr_entry),
      .vic_tid         (p6_vic_tid),
      .group_data      (group_data),
      .commit_valid    (commit_valid),
      .commit_tid      (commit.tid),
      .commit_line     (commit.line),
      .commit_entry    (commit.entry),
      .commit_vic_valid(commit.vic_valid),
      .commit_vic_tid  (commit.vic_tid),
      .commit_vic_line (commit.vic_line),
      .commit_vic_entry(commit.vic_entry)
  );

  assign commit.valid = commit_valid;
  assign write_any    = |p6_group_write;
  assign write_bank   = p6_set[BANK_W-1:0];
  assign write_row    = p6_set[SET_W-1:BANK_W];

  // ---- P1 arbitration ------------------------------------------------------
  // A candidate waits while its set is anywhere in P2 to P6, so a row is never
  // read again before its write-back. The P6 write owns its bank this cycle.
  logic                q_valid;
  logic                n_valid;
  logic                m_valid;
  logic                n_kill;
  logic                q_take;
  logic                n_take;
  logic                m_take;
  logic                take;
  set_t                q_set;
  set_t                n_set;
  set_t                m_set;
  logic                q_hazard;
  logic                n_hazard;
  logic                m_hazard;
  logic                m_ready;
  logic                m_urgent;
  lk_op_t              take_op;
  set_t                take_set;
  bank_t               take_bank;
  row_t                take_row;
  logic   [FLIGHT-1:0] flight_valid;
  set_t                flight_set   [FLIGHT];

  assign q_valid = lookup.q_valid;
  assign n_valid = lookup.n_valid;
  assign n_kill = lookup.n_kill;
  assign q_set = line_set(lookup.q_op.line);
  assign n_set = line_set(lookup.n_op.line);
  assign m_valid = maint.valid;
  assign m_set = line_set(maint.op.line);

  assign flight_valid = {p6_valid, p5_valid, p4_valid, p3_valid, p2_valid};
  assign flight_set[0] = p2_set;
  assign flight_set[1] = line_set(p3_op.line);
  assign flight_set[2] = line_set(p4_op.line);
  assign flight_set[3] = line_set(p5_op.line);
  assign flight_set[4] = p6_set;

  always_comb begin
    q_hazard = write_any && (write_bank == q_set[BANK_W-1:0]);
    n_hazard = write_any && (write_bank == n_set[BANK_W-1:0]);
    m_hazard = write_any && (write_bank == m_set[BANK_W-1:0]);
    for (int s = 0; s < FLIGHT; s++) begin
      q_hazard = q_hazard || (flight_valid[s] && (flight_set[s] == q_set));
      n_hazard = n_hazard || (flight_valid[s] && (flight_set[s] == n_set));
      m_hazard = m_hazard || (flight_valid[s] && (flight_set[s] == m_set));
    end
  end

  // Maintenance passes take the slots that agents leave, and one slot ahead
  // of them once hk_maint marks the offered pass urgent.
  assign m_ready       = init_done && m_valid && !m_hazard;
  assign m_urgent      = maint.urgent;
  assign q_take        = init_done && q_valid && !q_hazard && !(m_urgent && m_ready);
  assign n_take        = init_done && n_valid && !n_hazard && !q_take && !(m_urgent && m_ready);
  assign m_take        = m_ready && !q_take && !n_take;
  assign take          = q_take || n_take || m_take;
  assign take_op       = q_take ? lookup.q_op : n_take ? lookup.n_op : maint.op;
  assign take_set      = line_set(take_op.line);
  assign take_bank     = take_set[BANK_W-1:0];
  assign take_row      = take_set[SET_W-1:BANK_W];

  assign lookup.q_take = q_take;
  assign lookup.n_take = n_take;
  assign maint.take    = m_take;

  // ---- Filter RAMs ---------------------------------------------------------
  group_row_t                  ram_rdata [BANKS][WAY_GROUPS];
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the checker reads the macro enables.
  logic       [WAY_GROUPS-1:0] ram_enable[BANKS];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic bank_write;
    logic bank_read;
    row_t bank_addr;

    assign bank_write = write_any && (write_bank == bank_t'(b));
    assign bank_read  = take && (take_bank == bank_t'(b));
    assign bank_addr  = !init_done ? init_row : bank_write ? write_row : take_row;

    for (genvar g = 0; g < WAY_GROUPS; g++) begin : g_group
      logic ram_ce;
      logic ram_we;

      assign ram_ce = !init_done || (bank_write && p6_group_write[g]) || bank_read;
      assign ram_we = !init_done || bank_write;
      assign ram_enable[b][g] = ram_ce;

      hk_sram #(
          .DEPTH(ROWS),
          .WIDTH(GROUP_W)
      ) u_ram (
          .clk  (clk),
          .ce   (ram_ce),
          .we   (ram_we),
          .addr (bank_addr),
          .wdata(init_done ? group_data[g] : '0),
          .rdata(ram_rdata[b][g])
      );
    end
  end

  // ---- P2 read -------------------------------------------------------------
  logic  p2_live;
  bank_t p2_bank;

  assign p2_bank = p2_set[BANK_W-1:0];

  // A killed request still holds its set in the P1 interlock for the cycle of
  // the kill, which keeps n_kill out of the grant path.
  assign p2_live = p2_valid && !(p2_new && n_kill);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p2_valid <= 1'b0;
      p2_new   <= 1'b0;
    end else begin
      p2_valid <= take;
      p2_new   <= n_take;
    end
  end

  always_ff @(posedge clk) begin
    p2_op <= take_op;
  end

  assign busy.q_valid = p2_live;
  assign busy.q_set = p2_set;
  assign busy.q_req = p2_op.kind == LK_REQ;
  assign busy.q_walk = p2_op.kind == LK_MAINT && p2_op.mop inside {MNT_RANGE, MNT_SWEEP, MNT_CLEAR};
  assign busy.q_tid = p2_op.tid;

  assign mem.rd0_valid = p2_live && (((p2_op.kind == LK_REQ)
      && (p2_op.opcode inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_ATOMIC}))
      || ((p2_op.kind == LK_IO) && (p2_op.opcode inside {OP_IO_READ, OP_IO_PART})));
  assign mem.rd0_tid = p2_op.tid;
  assign mem.rd0_line = p2_op.line;

  // ---- P3 decode and compare -----------------------------------------------
  entry_raw_t [ WAYS-1:0] p3_raw;
  entry_raw_t [ WAYS-1:0] p3_fixed;
  way_mask_t              p3_corrected;
  way_mask_t              p3_uncorrectable;
  way_mask_t              p3_upset;
  logic       [ECC_W-1:0] p3_syndrome      [WAYS];
  way_mask_t              p3_empty;
  way_mask_t              p3_shared;
  way_mask_t              p3_exclusive;
  way_mask_t              p3_match;
  way_mask_t              p3_victim_match;
  line_t                  p3_lookup_line;

  always_ff @(posedge clk) begin
    if (!rst_n) p3_valid <= 1'b0;
    else p3_valid <= p2_live;
  end

  always_ff @(posedge clk) begin
    p3_op <= p2_op;
    for (int g = 0; g < WAY_GROUPS; g++) p3_row[g] <= ram_rdata[p2_bank][g];
  end

  for (genvar g = 0; g < WAY_GROUPS; g++) begin : g_unpack
    for (genvar k = 0; k < WAYS_PER_GROUP; k++) begin : g_slot
      assign p3_raw[g*WAYS_PER_GROUP+k] = p3_row[g][k*ENTRY_RAW_W+:ENTRY_RAW_W];
    end
  end

  assign p3_lookup_line = (p3_op.kind == LK_INSTALL) ? p3_op.aux_line : p3_op.line;

  hk_dir_match u_match (
      .raw          (p3_raw),
      .lookup_tag   (line_tag(p3_lookup_line)),
      .victim_tag   (line_tag(p3_op.line)),
      .fixed        (p3_fixed),
      .corrected    (p3_corrected),
      .uncorrectable(p3_uncorrectable),
      .upset        (p3_upset),
      .syndrome     (p3_syndrome),
      .empty        (p3_empty),
      .shared       (p3_shared),
      .exclusive    (p3_exclusive),
      .match        (p3_match),
      .victim_match (p3_victim_match)
  );

  // ---- P4 choice -----------------------------------------------------------
  logic        [15:0] lfsr;
  way_t               start;
  logic               hit;
  way_mask_t          hit_select;
  way_t               hit_way;
  alloc_kind_e        alloc_kind;
  way_mask_t          alloc_select;
  way_t               alloc_way;
  logic               fenced;
  dir_entry_t         alloc_entry;
  line_t              p4_alloc_line;

  always_ff @(posedge clk) begin
    if (!rst_n) p4_valid <= 1'b0;
    else p4_valid <= p3_valid;
  end

  always_ff @(posedge clk) begin
    p4_op            <= p3_op;
    p4_fixed         <= p3_fixed;
    p4_corrected     <= p3_corrected;
    p4_uncorrectable <= p3_uncorrectable;
    p4_upset         <= p3_upset;
    p4_syndrome      <= p3_syndrome;
    p4_empty         <= p3_empty;
    p4_shared        <= p3_shared;
    p4_exclusive     <= p3_exclusive;
    p4_match         <= p3_match;
    p4_victim_match  <= p3_victim_match;
    p4_busy          <= busy.busy;
    p4_claimed       <= busy.claimed;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) lfsr <= LFSR_SEED;
    else lfsr <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
  end

  // Folds 12 to 15 onto 0 to 3, a small bias that replacement tolerates.
  assign start = (lfsr[3:2] == 2'b11) ? way_t'(lfsr[1:0]) : way_t'(lfsr[3:0]);

  // ---- P4 maintenance ------------------------------------------------------
  // A set pass names no line, so it never hits. A range pass takes ways whose
  // line lies in the range, a sweep every valid way. A clearing sweep empties
  // fence entries stamped before the latest flush.
  logic                  is_maint;
  logic                  set_pass;
  logic                  walk_pass;
  logic                  clear_pass;
  way_mask_t             match_in;
  way_mask_t             in_range;
  way_mask_t             walk_candidates;
  way_mask_t             clear_mask;
  entry_raw_t            fence_code;
  dir_entry_t            fence_entry;
  entry_raw_t [WAYS-1:0] p4_written;

  assign is_maint   = p4_op.kind == LK_MAINT;
  assign set_pass   = is_maint && p4_op.mop != MNT_RECALL;
  assign walk_pass  = is_maint && p4_op.mop inside {MNT_RANGE, MNT_SWEEP, MNT_CLEAR};
  assign clear_pass = is_maint && p4_op.mop == MNT_CLEAR;
  assign match_in   = set_pass ? '0 : p4_match;

  dir_entry_t p4_entry[WAYS];
  line_t      way_line[WAYS];

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      p4_entry[w] = dir_entry_t'(p4_fixed[w][ENTRY_RAW_W-1:ECC_W]);
      way_line[w] = make_line(p4_entry[w].tag, line_set(p4_op.line), line_slice(p4_op.line));
      in_range[w]   = (p4_op.mop != MNT_RANGE)
          || (way_line[w] >= maint.range_lo && way_line[w] <= maint.range_hi);
      clear_mask[w] = clear_pass && p4_uncorrectable[w] && !p4_upset[w]
          && (p4_entry[w].tag[FENCE_SEQ_W-1:0] != maint.seq);
    end
  end

  assign walk_candidates = walk_pass ? ((p4_shared | p4_exclusive) & in_range & ~p4_op.skip) : '0;

  // New fences take the current stamp
  always_comb begin
    fence_entry                      = '0;
    fence_entry.state                = DIR_X;
    fence_entry.tag[FENCE_SEQ_W-1:0] = maint.seq;
  end

  hk_secded_enc #(
      .DATA_W (ENTRY_W),
      .CHECK_W(ECC_W)
  ) u_fence_enc (
      .data(fence_entry),
      .code(fence_code)
  );

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      if (p4_upset[w]) p4_written[w] = fence_code;
      else if (clear_mask[w]) p4_written[w] = '0;
      else p4_written[w] = p4_fixed[w];
    end
  end

  hk_dir_victim u_victim (
      .kind           (p4_op.kind),
      .claim_way      (p4_op.claim_way),
      .start          (start),
      .uncorrectable  (p4_uncorrectable),
      .empty          (p4_empty),
      .shared         (p4_shared),
      .exclusive      (p4_exclusive),
      .match          (match_in),
      .victim_match   (p4_victim_match),
      .busy           (p4_busy),
      .claimed        (p4_claimed),
      .walk           (walk_pass),
      .walk_candidates(walk_candidates),
      .hit            (hit),
      .hit_select     (hit_select),
      .hit_way        (hit_way),
      .alloc_kind     (alloc_kind),
      .alloc_select   (alloc_select),
      .alloc_way      (alloc_way),
      .fenced         (fenced)
  );

  // ---- P4 stash and release pass --------------------------------------------
  // A stashing write keeps its hit way, or takes the way a miss would take if
  // it is empty or a victim; a claim, no way or a fenced miss drops the stash.
  // A release pass empties its recorded way only while that way still holds
  // its line, so a fence written over it in the meantime stays.
  logic       stash_write;
  stash_way_e stash_way;
  logic       release_pass;
  logic       release_hit;

  assign stash_write = p4_op.kind == LK_IO && p4_op.stash.valid
      && (p4_op.opcode == OP_IO_FULL || p4_op.opcode == OP_IO_PART);

  always_comb begin
    if (!stash_write) stash_way = STASH_NONE;
    else if (hit) stash_way = STASH_HIT;
    else if (fenced) stash_way = STASH_FENCED;
    else begin
      unique case (alloc_kind)
        ALLOC_EMPTY:  stash_way = STASH_EMPTY;
        ALLOC_VICTIM: stash_way = STASH_VICTIM;
        ALLOC_CLAIM:  stash_way = STASH_BUSY;
        default:      stash_way = STASH_NO_WAY;
      endcase
    end
  end

  assign release_pass = p4_op.kind == LK_RELEASE;
  assign release_hit  = (p4_match & (way_mask_t'(1) << p4_op.claim_way)) != '0;

  assign alloc_entry   = select_entry(p4_fixed, alloc_select);
  assign p4_alloc_line = make_line(alloc_entry.tag, line_set(p4_op.line), line_slice(p4_op.line));
  assign busy.vic_line = p4_alloc_line;

  // ---- P5 decision ---------------------------------------------------------
  logic race_wr_en;
  way_t race_wr_way;
  logic race_replay;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p5_valid   <= 1'b0;
      p5_release <= 1'b0;
    end else begin
      p5_valid   <= p4_valid;
      p5_release <= p4_valid && release_pass;
    end
  end

  always_ff @(posedge clk) begin
    p5_op            <= p4_op;
    p5_hit           <= hit;
    p5_hit_way       <= hit_way;
    p5_hit_entry     <= select_entry(p4_fixed, hit_select);
    p5_alloc_kind    <= alloc_kind;
    p5_alloc_way     <= alloc_way;
    p5_alloc_entry   <= alloc_entry;
    p5_alloc_line    <= p4_alloc_line;
    p5_fenced        <= fenced;
    p5_stash_way     <= stash_way;
    p5_release_hit   <= release_hit;
    p5_fixed         <= p4_written;
    p5_rewrite       <= p4_corrected | p4_upset | clear_mask;
    p5_uncorrectable <= p4_uncorrectable;
    p5_cleared       <= clear_mask;
  end

  // ---- Error reports -------------------------------------------------------
  // One record per pass and kind, for the lowest way
  way_mask_t corr_first;
  way_mask_t upset_first;
  way_t      corr_way;
  way_t      upset_way;

  assign corr_first  = lowest_way(p4_corrected);
  assign upset_first = lowest_way(p4_upset);
  assign corr_way    = encode_way(corr_first);
  assign upset_way   = encode_way(upset_first);

  logic [ECC_W-1:0] corr_syndrome;
  logic [ECC_W-1:0] upset_syndrome;

  always_comb begin
    corr_syndrome  = '0;
    upset_syndrome = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (corr_first[w]) corr_syndrome = corr_syndrome | p4_syndrome[w];
      if (upset_first[w]) upset_syndrome = upset_syndrome | p4_syndrome[w];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p5_corr_any  <= 1'b0;
      p5_upset_any <= 1'b0;
    end else begin
      p5_corr_any  <= p4_valid && p4_corrected != '0;
      p5_upset_any <= p4_valid && p4_upset != '0;
    end
  end

  always_ff @(posedge clk) begin
    p5_corr_way       <= corr_way;
    p5_corr_syndrome  <= corr_syndrome;
    p5_corr_tag       <= select_entry(p4_fixed, corr_first).tag;
    p5_upset_way      <= upset_way;
    p5_upset_syndrome <= upset_syndrome;
  end

  always_comb begin
    err_corr.rec            = '0;
    err_corr.rec.cls        = ERR_CORR;
    err_corr.rec.line       = make_line(p5_corr_tag, line_set(p5_op.line), line_slice(p5_op.line));
    err_corr.rec.set        = line_set(p5_op.line);
    err_corr.rec.way        = p5_corr_way;
    err_corr.rec.loc_valid  = 1'b1;
    err_corr.rec.syndrome   = p5_corr_syndrome;
    err_fence.rec           = '0;
    err_fence.rec.cls       = ERR_UNCORR;
    err_fence.rec.line      = make_line('0, line_set(p5_op.line), line_slice(p5_op.line));
    err_fence.rec.set       = line_set(p5_op.line);
    err_fence.rec.way       = p5_upset_way;
    err_fence.rec.loc_valid = 1'b1;
    err_fence.rec.syndrome  = p5_upset_syndrome;
  end

  assign err_corr.valid  = p5_corr_any;
  assign err_fence.valid = p5_upset_any;

  // ---- Fence view of maintenance passes --------------------------------------
  way_mask_t fence_left_mask;

  assign fence_left_mask     = p5_uncorrectable & ~p5_cleared;
  assign maint.fence_left    = fence_left_mask != '0;
  assign maint.fence_way     = encode_way(lowest_way(fence_left_mask));
  assign maint.fence_cleared = p5_cleared != '0;

  assign decide.valid        = p5_valid;
  assign decide.op           = p5_op;
  assign decide.hit          = p5_hit;
  assign decide.hit_way      = p5_hit_way;
  assign decide.hit_entry    = p5_hit_entry;
  assign decide.alloc_kind   = p5_alloc_kind;
  assign decide.alloc_way    = p5_alloc_way;
  assign decide.alloc_entry  = p5_alloc_entry;
  assign decide.alloc_line   = p5_alloc_line;
  assign decide.fenced       = p5_fenced;
  assign decide.stash_way    = p5_stash_way;

  // The release pass writes its own way, whatever hk_race answers
  dir_entry_t race_wr_entry;

  assign race_wr_en          = p5_release ? p5_release_hit : decide.wr_en;
  assign race_wr_way         = p5_release ? p5_op.claim_way : decide.wr_way;
  assign race_wr_entry       = p5_release ? '0 : decide.wr_entry;
  assign race_replay         = !p5_release && decide.replay;

  // ---- P6 write ------------------------------------------------------------
  // The macros to write are decided here rather than in P6, because the bank
  // they occupy feeds the P1 grant in the same cycle.
  way_mask_t                  race_select;
  logic      [WAY_GROUPS-1:0] group_write;

  assign race_select = (race_wr_en && !race_replay) ? (way_mask_t'(1) << race_wr_way) : '0;

  for (genvar g = 0; g < WAY_GROUPS; g++) begin : g_group_write
    assign group_write[g] = p5_valid
        && ((race_select[g*WAYS_PER_GROUP+:WAYS_PER_GROUP] | p5_rewrite[g*WAYS_PER_GROUP+:WAYS_PER_GROUP]) != '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p6_valid       <= 1'b0;
      p6_wr_en       <= 1'b0;
      p6_group_write <= '0;
    end else begin
      p6_valid       <= p5_valid;
      p6_wr_en       <= p5_valid && race_wr_en && !race_replay;
      p6_group_write <= group_write;
    end
  end

  always_ff @(posedge clk) begin
    p6_op            <= p5_op;
    p6_fixed         <= p5_fixed;
    p6_uncorrectable <= p5_uncorrectable;
    p6_wr_way        <= race_wr_way;
    p6_wr_entry      <= race_wr_entry;
    p6_vic_tid       <= decide.vic_tid;
  end

endmodule
