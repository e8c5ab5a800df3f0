// ============================================================================
// tb_dir_pipe.sv  Unit testbench for the filter pipeline
// ============================================================================

`define HK_DIR_RAM(b, g) dut.g_bank[b].g_group[g].u_ram.g_macro.g_row[0].g_col[0].g_tall.u_macro.mem

module tb_dir_pipe;
  import hk_pkg::*;

  // ---- Settings ------------------------------------------------------------
  localparam int WATCHDOG = 300000;
  localparam slice_t SLICE = 4'h9;
  localparam int INIT_CYCLES = ROWS;
  localparam int TAG_POOL = 20;
  localparam int INSTALL_TAG = 'h4000;
  localparam int GROUP_BITS = WAYS_PER_GROUP * ENTRY_RAW_W;
  localparam int POOL_SETS = 24;

  typedef struct packed {
    logic       valid;
    logic       from_n;
    logic       kill;
    lk_op_t     op;
    way_mask_t  busy_mask;
    way_mask_t  claim_mask;
    logic       wr_en;
    logic       replay;
    way_t       wr_way;
    dir_entry_t wr_entry;
    tid_t       vic_tid;
  } record_t;

  // ---- Clock, reset and DUT ------------------------------------------------
  logic clk;
  logic rst_n;
  logic init_done;

  hk_lookup_if lookup ();
  hk_busy_if busy ();
  hk_decide_if decide ();
  hk_commit_if commit ();
  hk_mem_if mem ();
  hk_maint_if maint ();
  hk_err_if err_corr ();
  hk_err_if err_fence ();

  // No maintenance passes in this testbench
  assign maint.valid    = 1'b0;
  assign maint.op       = '0;
  assign maint.urgent   = 1'b0;
  assign maint.range_lo = '0;
  assign maint.range_hi = '0;
  assign maint.seq      = '0;

  hk_dir_pipe dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .lookup   (lookup.pipe),
      .busy     (busy.pipe),
      .decide   (decide.pipe),
      .commit   (commit.pipe),
      .mem      (mem.pipe),
      .maint    (maint.pipe),
      .err_corr (err_corr.src),
      .err_fence(err_fence.src),
      .init_done(init_done)
  );

  bind hk_dir_pipe hk_dir_pipe_chk u_chk (.*);

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---- Test state ----------------------------------------------------------
  int unsigned seed;
  string       test_name;
  int          cycle;
  int          init_count;

  record_t     stage             [        7];
  lk_op_t      q_queue           [        $];
  lk_op_t      n_queue           [        $];
  logic        offered_q;
  logic        offered_n;
  logic        offered_n_kill;
  lk_op_t      offered_q_op;
  lk_op_t      offered_n_op;
  logic        row_check_pending;
  set_t        row_check_set;
  logic        scan_pending;
  set_t        poke_queue        [        $];

  // Reference filter: RAM holds ref_raw where ref_override is set, else the
  // encoding of ref_entry. Fenced ways carry a double-bit error.
  dir_entry_t  ref_entry         [ NUM_SETS] [WAYS];
  entry_raw_t  ref_raw           [ NUM_SETS] [WAYS];
  logic        ref_override      [ NUM_SETS] [WAYS];
  logic        ref_fence         [ NUM_SETS] [WAYS];
  way_mask_t   busy_table        [ NUM_SETS];
  way_mask_t   claim_table       [ NUM_SETS];
  set_t        set_pool          [POOL_SETS];

  // Stimulus knobs
  logic        traffic;
  int          traffic_pct;
  int          q_offer_pct;
  int          n_share_pct;
  int          kill_pct;
  int          replay_pct;
  int          install_pct;
  int          single_pct;
  int          double_pct;
  int          busy_pct;
  logic        replay_all;
  logic        requeue;
  logic        n_retry;
  int          refuse_pct;
  lk_op_t      stash_done        [        $];
  int          install_count;
  int          double_count;

  // Counters
  int          takes;
  int          q_takes;
  int          n_takes;
  int          kills;
  int          hits;
  int          lookups;
  int          replays;
  int          commits;
  int          victims;
  int          fenced_lookups;
  int          corrected_rows;
  int          set_stalls;
  int          bank_stalls;
  int          installs_victim;
  int          installs_empty;
  int          resets;
  int          first_take;
  int          last_take;
  int          alloc_count       [        4];
  int          alloc_shared;
  int          alloc_exclusive;
  int          claim_shared;
  int          claim_exclusive;
  int          stash_count       [        7];
  int          stash_refused;
  int          release_writes;
  int          release_skips;
  set_t        histogram_set;
  int          histogram         [     WAYS];

  // ---- Counters and failure ------------------------------------------------
  task automatic print_counters();
    $display(
        "lookups %0d takes %0d (q %0d, n %0d) kills %0d hits %0d commits %0d victims %0d replays %0d",
        lookups, takes, q_takes, n_takes, kills, hits, commits, victims, replays);
    $display("alloc empty %0d victim %0d (S %0d, E %0d) claim %0d (S %0d, E %0d) none %0d",
             alloc_count[ALLOC_EMPTY], alloc_count[ALLOC_VICTIM], alloc_shared, alloc_exclusive,
             alloc_count[ALLOC_CLAIM], claim_shared, claim_exclusive, alloc_count[ALLOC_NONE]);
    $display(
        "corrected rows %0d fenced lookups %0d set stalls %0d bank stalls %0d installs %0d/%0d resets %0d",
        corrected_rows, fenced_lookups, set_stalls, bank_stalls, installs_victim, installs_empty,
        resets);
    $display(
        "stash hit %0d empty %0d victim %0d (refused %0d) no way %0d busy %0d fenced %0d, release writes %0d skips %0d",
        stash_count[STASH_HIT], stash_count[STASH_EMPTY], stash_count[STASH_VICTIM], stash_refused,
        stash_count[STASH_NO_WAY], stash_count[STASH_BUSY], stash_count[STASH_FENCED],
        release_writes, release_skips);
  endtask

  task automatic fail(string message);
    print_counters();
    $display("TEST FAILED dir_pipe %s seed=%0d: cycle %0d: %s", test_name, seed, cycle, message);
    $error("cycle %0d: %s", cycle, message);
    $finish;
  endtask

  // ---- Reference SECDED ----------------------------------------------------
  // Written from the code definition: data bits fill the Hamming positions that
  // are not powers of two, check bit j covers positions with bit j set, and the
  // top check bit makes the word's parity even.
  function automatic entry_raw_t ref_encode(dir_entry_t entry);
    /* verilator no_inline_task */
    logic [ENTRY_W-1:0] data;
    logic [      127:0] word;
    logic [  ECC_W-2:0] parity;
    int                 next;
    data   = entry;
    word   = '0;
    parity = '0;
    next   = 0;
    for (int position = 1; position < 128; position++) begin
      if ((position & (position - 1)) != 0 && next < ENTRY_W) begin
        word[position] = data[next];
        next++;
      end
    end
    for (int position = 1; position < 128; position++) begin
      for (int j = 0; j < ECC_W - 1; j++) begin
        if (position[j]) parity[j] = parity[j] ^ word[position];
      end
    end
    return {data, ^{data, parity}, parity};
  endfunction

  function automatic dir_entry_t fence_entry();
    dir_entry_t entry;
    entry       = '0;
    entry.state = DIR_X;
    return entry;
  endfunction

  function automatic entry_raw_t expected_raw(set_t set, int way);
    return ref_override[set][way] ? ref_raw[set][way] : ref_encode(ref_entry[set][way]);
  endfunction

  // ---- RAM model access ----------------------------------------------------
  function automatic logic [RAM_W-1:0] ram_peek(int bank, int group, int row);
    logic [RAM_W-1:0] value;
    case (bank * WAY_GROUPS + group)
      0: value = `HK_DIR_RAM(0, 0) [row];
      1: value = `HK_DIR_RAM(0, 1) [row];
      2: value = `HK_DIR_RAM(0, 2) [row];
      3: value = `HK_DIR_RAM(0, 3) [row];
      4: value = `HK_DIR_RAM(1, 0) [row];
      5: value = `HK_DIR_RAM(1, 1) [row];
      6: value = `HK_DIR_RAM(1, 2) [row];
      7: value = `HK_DIR_RAM(1, 3) [row];
      8: value = `HK_DIR_RAM(2, 0) [row];
      9: value = `HK_DIR_RAM(2, 1) [row];
      10: value = `HK_DIR_RAM(2, 2) [row];
      11: value = `HK_DIR_RAM(2, 3) [row];
      12: value = `HK_DIR_RAM(3, 0) [row];
      13: value = `HK_DIR_RAM(3, 1) [row];
      14: value = `HK_DIR_RAM(3, 2) [row];
      15: value = `HK_DIR_RAM(3, 3) [row];
      16: value = `HK_DIR_RAM(4, 0) [row];
      17: value = `HK_DIR_RAM(4, 1) [row];
      18: value = `HK_DIR_RAM(4, 2) [row];
      19: value = `HK_DIR_RAM(4, 3) [row];
      20: value = `HK_DIR_RAM(5, 0) [row];
      21: value = `HK_DIR_RAM(5, 1) [row];
      22: value = `HK_DIR_RAM(5, 2) [row];
      23: value = `HK_DIR_RAM(5, 3) [row];
      24: value = `HK_DIR_RAM(6, 0) [row];
      25: value = `HK_DIR_RAM(6, 1) [row];
      26: value = `HK_DIR_RAM(6, 2) [row];
      27: value = `HK_DIR_RAM(6, 3) [row];
      28: value = `HK_DIR_RAM(7, 0) [row];
      29: value = `HK_DIR_RAM(7, 1) [row];
      30: value = `HK_DIR_RAM(7, 2) [row];
      31: value = `HK_DIR_RAM(7, 3) [row];
      default: value = 'x;
    endcase
    return value;
  endfunction

  task automatic ram_poke(int bank, int group, int row, logic [RAM_W-1:0] value);
    case (bank * WAY_GROUPS + group)
      0: `HK_DIR_RAM(0, 0) [row] = value;
      1: `HK_DIR_RAM(0, 1) [row] = value;
      2: `HK_DIR_RAM(0, 2) [row] = value;
      3: `HK_DIR_RAM(0, 3) [row] = value;
      4: `HK_DIR_RAM(1, 0) [row] = value;
      5: `HK_DIR_RAM(1, 1) [row] = value;
      6: `HK_DIR_RAM(1, 2) [row] = value;
      7: `HK_DIR_RAM(1, 3) [row] = value;
      8: `HK_DIR_RAM(2, 0) [row] = value;
      9: `HK_DIR_RAM(2, 1) [row] = value;
      10: `HK_DIR_RAM(2, 2) [row] = value;
      11: `HK_DIR_RAM(2, 3) [row] = value;
      12: `HK_DIR_RAM(3, 0) [row] = value;
      13: `HK_DIR_RAM(3, 1) [row] = value;
      14: `HK_DIR_RAM(3, 2) [row] = value;
      15: `HK_DIR_RAM(3, 3) [row] = value;
      16: `HK_DIR_RAM(4, 0) [row] = value;
      17: `HK_DIR_RAM(4, 1) [row] = value;
      18: `HK_DIR_RAM(4, 2) [row] = value;
      19: `HK_DIR_RAM(4, 3) [row] = value;
      20: `HK_DIR_RAM(5, 0) [row] = value;
      21: `HK_DIR_RAM(5, 1) [row] = value;
      22: `HK_DIR_RAM(5, 2) [row] = value;
      23: `HK_DIR_RAM(5, 3) [row] = value;
      24: `HK_DIR_RAM(6, 0) [row] = value;
      25: `HK_DIR_RAM(6, 1) [row] = value;
      26: `HK_DIR_RAM(6, 2) [row] = value;
      27: `HK_DIR_RAM(6, 3) [row] = value;
      28: `HK_DIR_RAM(7, 0) [row] = value;
      29: `HK_DIR_RAM(7, 1) [row] = value;
      30: `HK_DIR_RAM(7, 2) [row] = value;
      31: `HK_DIR_RAM(7, 3) [row] = value;
      default: ;
    endcase
  endtask

  // Writes the row of a set from the reference, for preloads and injections.
  task automatic write_set_row(set_t set);
    for (int g = 0; g < WAY_GROUPS; g++) begin
      logic [RAM_W-1:0] value;
      value = '0;
      for (int k = 0; k < WAYS_PER_GROUP; k++) begin
        value[k*ENTRY_RAW_W+:ENTRY_RAW_W] = expected_raw(set, g * WAYS_PER_GROUP + k);
      end
      ram_poke(int'(set[BANK_W-1:0]), g, int'(set[SET_W-1:BANK_W]), value);
    end
  endtask

  task automatic check_set_row(set_t set);
    for (int g = 0; g < WAY_GROUPS; g++) begin
      logic [RAM_W-1:0] value;
      value = ram_peek(int'(set[BANK_W-1:0]), g, int'(set[SET_W-1:BANK_W]));
      if (value[RAM_W-1:GROUP_BITS] !== '0)
        fail($sformatf("set %0h group %0d pad bits %h", set, g, value[RAM_W-1:GROUP_BITS]));
      for (int k = 0; k < WAYS_PER_GROUP; k++) begin
        int w;
        w = g * WAYS_PER_GROUP + k;
        if (value[k*ENTRY_RAW_W+:ENTRY_RAW_W] !== expected_raw(set, w)) begin
          fail($sformatf(
               "set %0h way %0d stored %h expected %h",
               set,
               w,
               value[k*ENTRY_RAW_W+:ENTRY_RAW_W],
               expected_raw(
                   set, w
               )
               ));
        end
      end
    end
  endtask

  // ---- Reference helpers ---------------------------------------------------
  function automatic logic holds(set_t set, int way);
    return !ref_fence[set][way]
        && (ref_entry[set][way].state == DIR_S || ref_entry[set][way].state == DIR_E);
  endfunction

  function automatic logic set_has_single(set_t set);
    for (int w = 0; w < WAYS; w++) begin
      if (ref_override[set][w] && !ref_fence[set][w]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A single-bit error or a fresh double-bit error, which P4 rewrites
  function automatic logic set_has_rewrite(set_t set);
    for (int w = 0; w < WAYS; w++) begin
      if (ref_override[set][w] && (!ref_fence[set][w] || ref_raw[set][w] != ref_encode(
              fence_entry()
          )))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic set_in_flight(set_t set);
    for (int s = 2; s <= 6; s++) begin
      if (stage[s].valid && line_set(stage[s].op.line) == set) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic tag_t pool_tag(int index);
    /* verilator no_inline_task */
    return tag_t'(index + 1);
  endfunction

  function automatic line_t pool_line(set_t set, int index);
    /* verilator no_inline_task */
    return make_line(pool_tag(index), set, SLICE);
  endfunction

  function automatic agent_t random_agent();
    /* verilator no_inline_task */
    return agent_t'($urandom_range(NUM_AGENTS - 1));
  endfunction

  function automatic dir_entry_t random_entry(tag_t tag, dstate_e state);
    /* verilator no_inline_task */
    dir_entry_t entry;
    entry.tag     = tag;
    entry.state   = state;
    entry.sharers = (state == DIR_S) ? sharers_t'({$urandom, $urandom}) : '0;
    entry.owner   = (state == DIR_E) ? random_agent() : '0;
    return entry;
  endfunction

  function automatic lk_op_t request_op(set_t set, opcode_e opcode, int index);
    /* verilator no_inline_task */
    lk_op_t op;
    op.kind      = LK_REQ;
    op.tid       = tid_t'($urandom);
    op.line      = pool_line(set, index);
    op.opcode    = opcode;
    op.src       = random_agent();
    op.aux_tid   = tid_t'($urandom);
    op.aux_line  = line_t'({$urandom, $urandom});
    op.claim_way = way_t'($urandom);
    op.mop       = MNT_SCRUB;
    op.skip      = '0;
    op.stash     = '0;
    return op;
  endfunction

  // A stashing I/O write to line index of the set
  function automatic lk_op_t stash_op(set_t set, int index);
    /* verilator no_inline_task */
    lk_op_t op;
    op              = request_op(set, ($urandom_range(1) == 0) ? OP_IO_FULL : OP_IO_PART, index);
    op.kind         = LK_IO;
    op.stash.valid  = 1'b1;
    op.stash.target = random_agent();
    return op;
  endfunction

  // The release pass of a committed stash, which empties the way it took
  function automatic lk_op_t release_op(lk_op_t stash, way_t way);
    /* verilator no_inline_task */
    lk_op_t op;
    op           = stash;
    op.kind      = LK_RELEASE;
    op.claim_way = way;
    op.stash     = '0;
    return op;
  endfunction

  function automatic opcode_e random_opcode();
    /* verilator no_inline_task */
    int pick;
    pick = $urandom_range(99);
    if (pick < 30) return OP_READ_SHARED;
    if (pick < 50) return OP_READ_UNIQUE;
    if (pick < 60) return OP_CLEAN_UNIQUE;
    if (pick < 72) return OP_WRITE_BACK;
    if (pick < 90) return OP_EVICT;
    return OP_ATOMIC;
  endfunction

  function automatic lk_op_t random_op(set_t set);
    /* verilator no_inline_task */
    lk_op_t op;
    int     pick;
    op   = request_op(set, random_opcode(), $urandom_range(TAG_POOL - 1));
    pick = $urandom_range(99);
    if (pick < 4) op.kind = LK_IO;
    else if (pick < 7) begin
      // The pass of a queued walk recall looks its line up as a request does
      op.kind = LK_MAINT;
      op.mop  = MNT_RECALL;
    end
    return op;
  endfunction

  function automatic lk_op_t install_op(set_t set);
    lk_op_t op;
    int     way;
    way = $urandom_range(WAYS - 1);
    for (int i = 0; i < WAYS && ref_fence[set][way]; i++) way = (way + 1) % WAYS;
    op           = request_op(set, OP_READ_UNIQUE, $urandom_range(TAG_POOL - 1));
    op.kind      = LK_INSTALL;
    op.claim_way = way_t'(way);
    if (holds(set, way) && $urandom_range(99) < 70) begin
      op.line = make_line(ref_entry[set][way].tag, set, SLICE);
    end
    op.aux_line = make_line(tag_t'(INSTALL_TAG + install_count), set, SLICE);
    install_count++;
    return op;
  endfunction

  function automatic set_t random_pool_set();
    return set_pool[$urandom_range(POOL_SETS-1)];
  endfunction

  // ---- Race model ----------------------------------------------------------
  function automatic dir_entry_t updated_entry(dir_entry_t entry, lk_op_t op);
    /* verilator no_inline_task */
    dir_entry_t next;
    next = entry;
    case (op.opcode)
      OP_READ_SHARED: begin
        if (entry.state == DIR_E) next.sharers = sh_one(entry.owner);
        next.sharers = sh_add(next.sharers, op.src);
        next.state   = DIR_S;
        next.owner   = '0;
      end
      OP_WRITE_BACK, OP_EVICT, OP_ATOMIC: begin
        next.state   = DIR_I;
        next.sharers = '0;
        next.owner   = '0;
      end
      default: begin
        next.state   = DIR_E;
        next.sharers = '0;
        next.owner   = op.src;
      end
    endcase
    return next;
  endfunction

  function automatic dir_entry_t new_entry(line_t line, agent_t owner);
    /* verilator no_inline_task */
    dir_entry_t entry;
    entry.tag     = line_tag(line);
    entry.state   = DIR_E;
    entry.sharers = '0;
    entry.owner   = owner;
    return entry;
  endfunction

  task automatic answer_decision();
    record_t rec;
    rec = stage[5];
    decide.wr_en    = 1'b0;
    decide.replay   = 1'b0;
    decide.wr_way   = way_t'($urandom);
    decide.wr_entry = dir_entry_t'({$urandom, $urandom, $urandom});
    decide.vic_tid  = tid_t'($urandom);
    if (!rec.valid) return;
    if (rec.op.kind == LK_RELEASE) begin
      // The pipeline writes the pass itself and ignores this answer
      decide.wr_en = 1'($urandom_range(1));
      decide.replay = 1'($urandom_range(1));
      stage[5].wr_en = holds(line_set(rec.op.line), int'(rec.op.claim_way)) &&
          ref_entry[line_set(rec.op.line)][rec.op.claim_way].tag == line_tag(rec.op.line);
      stage[5].replay = 1'b0;
      stage[5].wr_way = rec.op.claim_way;
      stage[5].wr_entry = '0;
      stage[5].vic_tid = decide.vic_tid;
      if (stage[5].wr_en) release_writes++;
      else release_skips++;
      return;
    end
    if (rec.op.kind == LK_IO && rec.op.stash.valid
        && decide.stash_way inside {STASH_HIT, STASH_EMPTY, STASH_VICTIM}) begin
      // A victim may be refused its recall tracker, which drops the stash
      if (decide.stash_way == STASH_VICTIM && $urandom_range(99) < refuse_pct) begin
        stash_refused++;
      end else begin
        decide.wr_en    = 1'b1;
        decide.wr_way   = (decide.stash_way == STASH_HIT) ? decide.hit_way : decide.alloc_way;
        decide.wr_entry = new_entry(rec.op.line, rec.op.stash.target);
        decide.vic_tid  = tid_t'($urandom);
        stash_done.push_back(release_op(rec.op, decide.wr_way));
      end
    end else if (replay_all || $urandom_range(99) < replay_pct) begin
      // A replay cancels the write even when wr_en is also raised
      decide.replay = 1'b1;
      decide.wr_en  = 1'($urandom_range(1));
      if (requeue) q_queue.push_back(rec.op);
    end else if (rec.op.kind == LK_INSTALL) begin
      if (!ref_fence[line_set(rec.op.line)][rec.op.claim_way] && !decide.hit) begin
        decide.wr_en    = 1'b1;
        decide.wr_way   = rec.op.claim_way;
        decide.wr_entry = new_entry(rec.op.aux_line, rec.op.src);
        decide.vic_tid  = rec.op.tid;
      end
    end else if (decide.hit) begin
      decide.wr_en    = 1'b1;
      decide.wr_way   = decide.hit_way;
      decide.wr_entry = updated_entry(decide.hit_entry, rec.op);
    end else if (!decide.fenced
                 && (decide.alloc_kind == ALLOC_EMPTY || decide.alloc_kind == ALLOC_VICTIM)
                 && rec.op.opcode inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_CLEAN_UNIQUE}) begin
      decide.wr_en    = 1'b1;
      decide.wr_way   = decide.alloc_way;
      decide.wr_entry = new_entry(rec.op.line, rec.op.src);
    end
    stage[5].wr_en    = decide.wr_en && !decide.replay;
    stage[5].replay   = decide.replay;
    stage[5].wr_way   = decide.wr_way;
    stage[5].wr_entry = decide.wr_entry;
    stage[5].vic_tid  = decide.vic_tid;
  endtask

  // ---- Error injection -----------------------------------------------------
  // Hamming position of a code bit: data bits follow the check bits, and the
  // overall parity bit has no position.
  function automatic int code_position(int bit_index);
    int next;
    if (bit_index < ECC_W - 1) return 1 << bit_index;
    if (bit_index == ECC_W - 1) return 0;
    next = 0;
    for (int position = 3; position < 128; position++) begin
      if ((position & (position - 1)) != 0) begin
        if (next == bit_index - ECC_W) return position;
        next++;
      end
    end
    return -1;
  endfunction

  // Three flipped bits are only injected where their syndrome points past the
  // last used position, so the decoder must report them as uncorrectable.
  task automatic inject(set_t set, int way, int bits);
    entry_raw_t raw;
    int         first;
    int         second;
    int         third;
    raw    = expected_raw(set, way);
    first  = $urandom_range(ENTRY_RAW_W - 1);
    second = (first + 1 + $urandom_range(ENTRY_RAW_W - 2)) % ENTRY_RAW_W;
    third  = first;
    if (bits == 3) begin
      for (int tries = 0; tries < 1000; tries++) begin
        first  = $urandom_range(ENTRY_RAW_W - 1);
        second = $urandom_range(ENTRY_RAW_W - 1);
        third  = $urandom_range(ENTRY_RAW_W - 1);
        if (first != second && second != third && first != third && (code_position(
                first
            ) ^ code_position(
                second
            ) ^ code_position(
                third
            )) > ENTRY_RAW_W - 1)
          break;
      end
    end
    raw[first] = !raw[first];
    if (bits >= 2) raw[second] = !raw[second];
    if (bits == 3) raw[third] = !raw[third];
    ref_raw[set][way]      = raw;
    ref_override[set][way] = 1'b1;
    if (bits >= 2) begin
      ref_fence[set][way] = 1'b1;
      double_count++;
    end
    poke_queue.push_back(set);
  endtask

  task automatic random_injection();
    set_t set;
    int   way;
    set = random_pool_set();
    way = $urandom_range(WAYS - 1);
    if (set_in_flight(set) || ref_override[set][way]) return;
    if ($urandom_range(999) < single_pct) inject(set, way, 1);
    else if ($urandom_range(999) < double_pct && double_count < 8)
      inject(set, way, 2 + $urandom_range(1));
  endtask

  // ---- Drive phase ---------------------------------------------------------
  task automatic drive_cycle();
    if (stage[2].valid && stage[2].from_n) lookup.n_kill = stage[2].kill;
    else lookup.n_kill = ($urandom_range(3) == 0);

    if (stage[3].valid) begin
      busy.busy    = stage[3].busy_mask;
      busy.claimed = stage[3].claim_mask;
    end else begin
      busy.busy    = way_mask_t'($urandom);
      busy.claimed = way_mask_t'($urandom);
    end

    answer_decision();

    if (traffic && rst_n) begin
      if ($urandom_range(99) < traffic_pct) begin
        set_t set;
        set = random_pool_set();
        if ($urandom_range(99) < install_pct) q_queue.push_back(install_op(set));
        else if ($urandom_range(99) < n_share_pct) n_queue.push_back(random_op(set));
        else q_queue.push_back(random_op(set));
      end
      if ($urandom_range(99) < busy_pct) begin
        set_t set;
        set = random_pool_set();
        busy_table[set] = ($urandom_range(3) == 0) ? '1 :
            way_mask_t'($urandom) & way_mask_t'($urandom);
        claim_table[set] = way_mask_t'($urandom) & way_mask_t'($urandom) & way_mask_t'($urandom);
      end
      if (init_done) random_injection();
    end

    // Rows change only here and only on sets that are not in flight
    while (poke_queue.size() > 0) write_set_row(poke_queue.pop_front());

    offered_q      = (q_queue.size() > 0) && ($urandom_range(99) < q_offer_pct);
    offered_q_op   = offered_q ? q_queue[0] : random_op(set_t'($urandom));
    offered_n      = n_queue.size() > 0;
    offered_n_op   = offered_n ? n_queue[0] : random_op(set_t'($urandom));
    offered_n_kill = offered_n && ($urandom_range(99) < kill_pct);
    lookup.q_valid = offered_q;
    lookup.q_op    = offered_q_op;
    lookup.n_valid = offered_n;
    lookup.n_op    = offered_n_op;
  endtask

  // ---- Checks at the end of each cycle -------------------------------------
  function automatic logic hazard(lk_op_t op, logic write_any, set_t write_set);
    set_t set;
    set = line_set(op.line);
    if (write_any && write_set[BANK_W-1:0] == set[BANK_W-1:0]) return 1'b1;
    return set_in_flight(set);
  endfunction

  task automatic check_grants(output logic take_q, output logic take_n);
    logic write_any;
    set_t write_set;
    logic ready;
    write_set = line_set(stage[6].op.line);
    write_any = stage[6].valid && (stage[6].wr_en || set_has_rewrite(write_set));
    ready     = init_count >= INIT_CYCLES;
    if (init_done !== ready) fail($sformatf("init_done expected %0b seen %0b", ready, init_done));
    take_q = ready && offered_q && !hazard(offered_q_op, write_any, write_set);
    take_n = ready && offered_n && !take_q && !hazard(offered_n_op, write_any, write_set);
    if (lookup.q_take !== take_q)
      fail($sformatf("q_take expected %0b seen %0b", take_q, lookup.q_take));
    if (lookup.n_take !== take_n)
      fail($sformatf("n_take expected %0b seen %0b", take_n, lookup.n_take));
    if (ready && offered_q && !take_q) begin
      if (set_in_flight(line_set(offered_q_op.line))) set_stalls++;
      else bank_stalls++;
    end
    if (ready && offered_n && !take_q && !take_n) begin
      if (set_in_flight(line_set(offered_n_op.line))) set_stalls++;
      else bank_stalls++;
    end
    if (take_q || take_n) begin
      if (first_take < 0) first_take = cycle;
      last_take = cycle;
    end
  endtask

  task automatic check_p2();
    record_t rec;
    logic    live;
    logic    read;
    rec = stage[2];
    live = rec.valid && !(rec.from_n && rec.kill);
    read = live && ((rec.op.kind == LK_REQ
        && rec.op.opcode inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_ATOMIC})
        || (rec.op.kind == LK_IO && rec.op.opcode inside {OP_IO_READ, OP_IO_PART}));
    if (busy.q_valid !== live)
      fail($sformatf("busy query expected %0b seen %0b", live, busy.q_valid));
    if (live && busy.q_set !== line_set(rec.op.line)) fail("busy query set");
    if (mem.rd0_valid !== read) fail($sformatf("rd0 expected %0b seen %0b", read, mem.rd0_valid));
    if (read && (mem.rd0_tid !== rec.op.tid || mem.rd0_line !== rec.op.line))
      fail("rd0 tid or line");
    if (rec.valid) begin
      stage[2].busy_mask  = busy_table[line_set(rec.op.line)];
      stage[2].claim_mask = claim_table[line_set(rec.op.line)];
    end
  endtask

  task automatic check_p5();
    record_t     rec;
    set_t        set;
    line_t       compare_line;
    logic        hit;
    int          hit_way;
    way_mask_t   usable;
    way_mask_t   held;
    way_mask_t   pool;
    alloc_kind_e kind;
    logic        fenced;
    rec = stage[5];
    if (decide.valid !== rec.valid)
      fail($sformatf("decide valid expected %0b seen %0b", rec.valid, decide.valid));
    if (!rec.valid) return;
    if (decide.op !== rec.op) fail("decide op");
    lookups++;
    set          = line_set(rec.op.line);
    compare_line = (rec.op.kind == LK_INSTALL) ? rec.op.aux_line : rec.op.line;

    // Hit
    hit          = 1'b0;
    hit_way      = 0;
    fenced       = 1'b0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (holds(set, w) && ref_entry[set][w].tag == line_tag(compare_line)) begin
        hit     = 1'b1;
        hit_way = w;
      end
      if (ref_fence[set][w]) fenced = 1'b1;
    end
    if (decide.hit !== hit) fail($sformatf("hit expected %0b seen %0b", hit, decide.hit));
    if (hit && decide.hit_way !== way_t'(hit_way))
      fail($sformatf("hit way expected %0d seen %0d", hit_way, decide.hit_way));
    if (hit && decide.hit_entry !== ref_entry[set][hit_way]) fail("hit entry");
    if (decide.fenced !== fenced)
      fail($sformatf("fenced expected %0b seen %0b", fenced, decide.fenced));
    if (hit) hits++;
    if (fenced) fenced_lookups++;
    if (set_has_single(set)) corrected_rows++;

    // Install pass
    if (rec.op.kind == LK_INSTALL) begin
      int w;
      w = int'(rec.op.claim_way);
      kind = (holds(set, w) && ref_entry[set][w].tag == line_tag(rec.op.line)) ? ALLOC_VICTIM :
          ALLOC_EMPTY;
      if (decide.alloc_kind !== kind || decide.alloc_way !== rec.op.claim_way) begin
        fail($sformatf(
             "install alloc expected %s way %0d seen %s way %0d",
             kind.name(),
             w,
             decide.alloc_kind.name(),
             decide.alloc_way
             ));
      end
      if (kind == ALLOC_VICTIM) begin
        installs_victim++;
        if (decide.alloc_entry !== ref_entry[set][w] || decide.alloc_line !== rec.op.line)
          fail("install victim entry");
      end else begin
        installs_empty++;
      end
      return;
    end

    // Allocation classes
    usable = '0;
    held   = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (!ref_fence[set][w] && !rec.busy_mask[w] && !rec.claim_mask[w]) usable[w] = 1'b1;
      if (holds(set, w) && rec.busy_mask[w] && !rec.claim_mask[w]) held[w] = 1'b1;
    end
    kind = ALLOC_NONE;
    pool = '0;
    for (int pass = 0; pass < 5 && kind == ALLOC_NONE; pass++) begin
      for (int w = 0; w < WAYS; w++) begin
        dstate_e state;
        state = ref_entry[set][w].state;
        case (pass)
          0: if (usable[w] && state == DIR_I) pool[w] = 1'b1;
          1: if (usable[w] && state == DIR_S) pool[w] = 1'b1;
          2: if (usable[w] && state == DIR_E) pool[w] = 1'b1;
          3: if (held[w] && state == DIR_S) pool[w] = 1'b1;
          default: if (held[w] && state == DIR_E) pool[w] = 1'b1;
        endcase
      end
      if (pool != '0) begin
        kind = (pass == 0) ? ALLOC_EMPTY : (pass < 3) ? ALLOC_VICTIM : ALLOC_CLAIM;
        if (pass == 1) alloc_shared++;
        if (pass == 2) alloc_exclusive++;
        if (pass == 3) claim_shared++;
        if (pass == 4) claim_exclusive++;
      end
    end
    // The way a stashing write takes, or why its stash drops
    begin
      stash_way_e expect_stash;
      expect_stash = STASH_NONE;
      if (rec.op.kind == LK_IO && rec.op.stash.valid
          && rec.op.opcode inside {OP_IO_FULL, OP_IO_PART}) begin
        if (hit) expect_stash = STASH_HIT;
        else if (fenced) expect_stash = STASH_FENCED;
        else if (kind == ALLOC_EMPTY) expect_stash = STASH_EMPTY;
        else if (kind == ALLOC_VICTIM) expect_stash = STASH_VICTIM;
        else if (kind == ALLOC_CLAIM) expect_stash = STASH_BUSY;
        else expect_stash = STASH_NO_WAY;
      end
      if (decide.stash_way !== expect_stash)
        fail($sformatf("stash way expected %s seen %s", expect_stash.name(), decide.stash_way.name()
             ));
      stash_count[expect_stash]++;
    end
    alloc_count[kind]++;
    if (decide.alloc_kind !== kind)
      fail($sformatf(
           "alloc kind expected %s seen %s (pool %h)", kind.name(), decide.alloc_kind.name(), pool
           ));
    if (kind != ALLOC_NONE) begin
      int w;
      w = int'(decide.alloc_way);
      if (w >= WAYS || !pool[w]) fail($sformatf("alloc way %0d not in pool %h", w, pool));
      if (kind != ALLOC_EMPTY) begin
        if (decide.alloc_entry !== ref_entry[set][w]) fail("alloc entry");
        if (decide.alloc_line !== make_line(ref_entry[set][w].tag, set, SLICE)) fail("alloc line");
      end
      if (set == histogram_set) histogram[w]++;
    end
  endtask

  task automatic check_p6();
    record_t    rec;
    set_t       set;
    logic       victim;
    line_t      line;
    tid_t       tid;
    dir_entry_t old;
    rec = stage[6];
    if (commit.valid !== (rec.valid && rec.wr_en))
      fail($sformatf("commit valid expected %0b seen %0b", rec.valid && rec.wr_en, commit.valid));
    if (!rec.valid) return;
    if (rec.replay) replays++;
    set = line_set(rec.op.line);
    if (rec.wr_en) begin
      line   = (rec.op.kind == LK_INSTALL) ? rec.op.aux_line : rec.op.line;
      tid    = (rec.op.kind == LK_INSTALL) ? rec.op.aux_tid : rec.op.tid;
      old    = ref_entry[set][rec.wr_way];
      victim = holds(set, int'(rec.wr_way)) && old.tag != line_tag(line);
      // A walk recall commits the line it takes out, with its recall tracker
      if (rec.op.kind == LK_MAINT) begin
        line   = make_line(old.tag, set, SLICE);
        tid    = rec.vic_tid;
        victim = 1'b0;
      end
      if (commit.tid !== tid || commit.line !== line || commit.entry !== rec.wr_entry)
        fail("commit tid, line or entry");
      if (commit.vic_valid !== victim)
        fail($sformatf("commit victim expected %0b seen %0b", victim, commit.vic_valid));
      if (victim && (commit.vic_tid !== rec.vic_tid || commit.vic_entry !== old
                     || commit.vic_line !== make_line(
              old.tag, set, SLICE
          )))
        fail("commit victim fields");
      commits++;
      if (victim) victims++;
    end

    // The row is rewritten with every correctable error fixed and every
    // fenced way as a fence entry of stamp 0
    for (int w = 0; w < WAYS; w++) begin
      if (!ref_fence[set][w]) ref_override[set][w] = 1'b0;
      else ref_raw[set][w] = ref_encode(fence_entry());
    end
    if (rec.wr_en) ref_entry[set][rec.wr_way] = rec.wr_entry;
    row_check_pending = 1'b1;
    row_check_set     = set;
  endtask

  task automatic sample_cycle();
    logic    take_q;
    logic    take_n;
    record_t next;

    for (int s = 0; s < NUM_SETS; s++) begin
      if (scan_pending || (row_check_pending && set_t'(s) == row_check_set))
        check_set_row(set_t'(s));
    end
    row_check_pending = 1'b0;
    scan_pending      = 1'b0;

    check_grants(take_q, take_n);
    check_p2();
    check_p5();
    check_p6();

    next        = '0;
    next.valid  = take_q || take_n;
    next.from_n = take_n;
    next.kill   = take_n && offered_n_kill;
    next.op     = take_q ? offered_q_op : offered_n_op;
    if (take_q) begin
      q_takes++;
      void'(q_queue.pop_front());
    end
    if (offered_n) begin
      void'(n_queue.pop_front());
      if (take_n) n_takes++;
      else if (n_retry) q_queue.push_back(offered_n_op);
    end
    if (take_q || take_n) takes++;
    if (stage[2].valid && stage[2].from_n && stage[2].kill) kills++;

    stage[6] = stage[5];
    stage[5] = stage[4];
    stage[4] = stage[3];
    stage[3] = (stage[2].valid && stage[2].from_n && stage[2].kill) ? '0 : stage[2];
    stage[2] = next;
    if (!rst_n) begin
      for (int s = 0; s < 7; s++) stage[s] = '0;
      row_check_pending = 1'b0;
    end
  endtask

  // ---- Cycle engine --------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) init_count <= 0;
    else init_count <= init_count + 1;
    if (cycle > WATCHDOG) fail("watchdog");
  end

  always @(posedge clk) begin
    #1;
    drive_cycle();
  end

  always @(negedge clk) begin
    sample_cycle();
  end

  // ---- Test sequencing -----------------------------------------------------
  task automatic clear_reference();
    for (int s = 0; s < NUM_SETS; s++) begin
      busy_table[s]  = '0;
      claim_table[s] = '0;
      for (int w = 0; w < WAYS; w++) begin
        ref_entry[s][w]    = '0;
        ref_raw[s][w]      = '0;
        ref_override[s][w] = 1'b0;
        ref_fence[s][w]    = 1'b0;
      end
    end
    double_count = 0;
  endtask

  task automatic step(int cycles);
    repeat (cycles) @(posedge clk);
    #2;
  endtask

  task automatic apply_reset(int cycles);
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    step(cycles);
    clear_reference();
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    while (!init_done) step(1);
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    while (q_queue.size() > 0 || n_queue.size() > 0 || stage[2].valid || stage[3].valid
           || stage[4].valid || stage[5].valid || stage[6].valid || row_check_pending
           || poke_queue.size() > 0) begin
      step(1);
      guard++;
      if (guard > 20000) fail("pipeline did not drain");
    end
  endtask

  task automatic check_all_rows();
    scan_pending = 1'b1;
    while (scan_pending) step(1);
  endtask

  task automatic expect_count(string what, int seen, int minimum);
    if (seen < minimum) fail($sformatf("%s: %0d seen, at least %0d expected", what, seen, minimum));
  endtask

  task automatic quiet_knobs();
    traffic     = 1'b0;
    traffic_pct = 0;
    q_offer_pct = 100;
    n_share_pct = 0;
    kill_pct    = 0;
    replay_pct  = 0;
    install_pct = 0;
    single_pct  = 0;
    double_pct  = 0;
    busy_pct    = 0;
    replay_all  = 1'b0;
    requeue     = 1'b0;
    n_retry     = 1'b1;
    refuse_pct  = 0;
  endtask

  task automatic random_knobs();
    traffic     = 1'b1;
    traffic_pct = 70;
    q_offer_pct = 85;
    n_share_pct = 60;
    kill_pct    = 10;
    replay_pct  = 8;
    install_pct = 5;
    single_pct  = 30;
    double_pct  = 3;
    busy_pct    = 10;
    requeue     = 1'b1;
  endtask

  // Fills a set with random content: any state, no empty way, or only E
  // entries (lowest state 0, 1 or 2), fences included when asked.
  task automatic preload_set(set_t set, int fence_pct, int lowest = 0);
    for (int w = 0; w < WAYS; w++) begin
      dstate_e state;
      int      pick;
      pick  = $urandom_range(2, lowest);
      state = (pick == 0) ? DIR_I : (pick == 1) ? DIR_S : DIR_E;
      ref_entry[set][w]    = random_entry(pool_tag(w), state);
      ref_override[set][w] = 1'b0;
      ref_fence[set][w]    = 1'b0;
      if ($urandom_range(99) < fence_pct) begin
        ref_fence[set][w] = 1'b1;
        ref_override[set][w] = 1'b1;
        ref_raw[set][w] = ref_encode(ref_entry[set][w]) ^
            entry_raw_t'(3 << $urandom_range(ENTRY_RAW_W - 2));
      end
    end
    poke_queue.push_back(set);
  endtask

  // ---- Tests ---------------------------------------------------------------
  task automatic test_init();
    // A candidate waits through initialization and is taken in the first cycle after it.
    q_queue.push_back(request_op(set_pool[0], OP_READ_SHARED, 0));
    while (!init_done) begin
      if (lookup.q_take || lookup.n_take) fail("grant before initialization");
      step(1);
    end
    check_all_rows();
    step(1);
    expect_count("takes right after init", q_takes, 1);
    wait_idle();
    apply_reset(3);
    for (int i = 0; i < 40; i++) n_queue.push_back(random_op(random_pool_set()));
    wait_init();
    wait_idle();
    check_all_rows();
    resets++;
  endtask

  task automatic test_basic();
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < POOL_SETS; i++) begin
        for (int t = 0; t < 4; t++) q_queue.push_back(request_op(set_pool[i], OP_READ_SHARED, t));
      end
    end
    for (int i = 0; i < POOL_SETS; i++)
      n_queue.push_back(request_op(set_pool[i], OP_READ_UNIQUE, 2));
    for (int i = 0; i < POOL_SETS; i++) q_queue.push_back(request_op(set_pool[i], OP_EVICT, 1));
    wait_idle();
    expect_count("hits", hits, 200);
    expect_count("empty allocations", alloc_count[ALLOC_EMPTY], 90);
  endtask

  task automatic test_victim();
    replay_all = 1'b1;
    for (int i = 0; i < 720; i++) begin
      set_t set;
      set = set_t'($urandom_range(NUM_SETS - 1));
      wait_idle();
      case (i % 6)
        0: begin
          preload_set(set, (i % 4 == 0) ? 15 : 0);
          busy_table[set]  = way_mask_t'($urandom);
          claim_table[set] = way_mask_t'($urandom) & way_mask_t'($urandom);
        end
        1: begin
          preload_set(set, 10, 1);
          busy_table[set]  = way_mask_t'($urandom) & way_mask_t'($urandom);
          claim_table[set] = '0;
        end
        2: begin
          preload_set(set, 10, 2);
          busy_table[set]  = way_mask_t'($urandom) & way_mask_t'($urandom);
          claim_table[set] = way_mask_t'($urandom) & way_mask_t'($urandom) & ~busy_table[set];
        end
        3: begin
          preload_set(set, 10, 1);
          busy_table[set] = ~way_mask_t'($urandom_range(3)) |
              (way_mask_t'(1) << $urandom_range(WAYS - 1));
          claim_table[set] = way_mask_t'($urandom) & way_mask_t'($urandom) & way_mask_t'($urandom);
        end
        4: begin
          preload_set(set, 10, 2);
          busy_table[set]  = '1;
          claim_table[set] = way_mask_t'($urandom) & way_mask_t'($urandom);
        end
        default: begin
          preload_set(set, 20, 0);
          busy_table[set]  = '1;
          claim_table[set] = '1;
        end
      endcase
      q_queue.push_back(request_op(set, OP_READ_SHARED, TAG_POOL - 1));
    end
    wait_idle();

    // Twelve equal candidates must not always give the same way
    histogram_set = set_pool[3];
    for (int w = 0; w < WAYS; w++) begin
      ref_entry[histogram_set][w] = random_entry(pool_tag(w), DIR_S);
    end
    busy_table[histogram_set]  = '0;
    claim_table[histogram_set] = '0;
    poke_queue.push_back(histogram_set);
    for (int i = 0; i < 96; i++)
      q_queue.push_back(request_op(histogram_set, OP_READ_SHARED, TAG_POOL - 1));
    wait_idle();
    begin
      int distinct;
      distinct = 0;
      for (int w = 0; w < WAYS; w++) if (histogram[w] > 0) distinct++;
      expect_count("distinct ways among equal candidates", distinct, 8);
    end
    expect_count("empty allocations", alloc_count[ALLOC_EMPTY], 40);
    expect_count("shared victims", alloc_shared, 60);
    expect_count("exclusive victims", alloc_exclusive, 60);
    expect_count("shared claims", claim_shared, 40);
    expect_count("exclusive claims", claim_exclusive, 60);
    expect_count("no allocation", alloc_count[ALLOC_NONE], 60);
  endtask

  task automatic test_interlock();
    for (int i = 0; i < 40; i++) begin
      set_t set;
      set = set_pool[i%3];
      q_queue.push_back(random_op(set));
      n_queue.push_back(random_op(set));
    end
    wait_idle();
    for (int i = 0; i < 200; i++) begin
      q_queue.push_back(random_op(set_pool[$urandom_range(5)]));
      if (i % 2 == 0) n_queue.push_back(random_op(set_pool[$urandom_range(5)]));
    end
    wait_idle();
    expect_count("same-set stalls", set_stalls, 100);
  endtask

  task automatic test_bank();
    // The sixth request shares its bank with the first, whose write is in P6
    for (int i = 0; i < 30; i++) begin
      set_t first;
      first = {8'(i + 1), 3'(i)};
      wait_idle();
      n_queue.push_back(request_op(first, OP_READ_UNIQUE, 0));
      for (int k = 1; k < 5; k++)
      n_queue.push_back(request_op({8'(i + 1), 3'(i + k)}, OP_READ_UNIQUE, 0));
      n_queue.push_back(request_op({8'(i + 100), 3'(i)}, OP_READ_UNIQUE, 0));
    end
    wait_idle();
    expect_count("bank stalls", bank_stalls, 30);
  endtask

  task automatic test_ecc_single();
    for (int i = 0; i < 300; i++) begin
      set_t set;
      int   way;
      set = set_pool[i%POOL_SETS];
      way = $urandom_range(WAYS - 1);
      wait_idle();
      if (i % 2 == 0) preload_set(set, 0);
      inject(set, way, 1);
      if (i % 3 == 0) replay_pct = 100;
      else replay_pct = 0;
      if (holds(set, way)) q_queue.push_back(request_op(set, OP_READ_SHARED, way));
      else q_queue.push_back(request_op(set, OP_READ_UNIQUE, $urandom_range(TAG_POOL - 1)));
      wait_idle();
      if (set_has_single(set)) fail("single-bit error left in the row");
    end
    replay_pct = 0;
    expect_count("corrected rows", corrected_rows, 300);
  endtask

  task automatic test_ecc_double();
    for (int i = 0; i < 120; i++) begin
      set_t set;
      int   way;
      set = set_pool[i%POOL_SETS];
      wait_idle();
      if (i < POOL_SETS) preload_set(set, 0);
      way = $urandom_range(WAYS - 1);
      if (i % 4 == 0 && !ref_override[set][way]) begin
        // Double error on a line that is looked up: it must miss
        q_queue.push_back(request_op(set, OP_READ_SHARED, way));
        inject(set, way, 2);
      end else if (i % 4 == 2 && !ref_override[set][way]) begin
        q_queue.push_back(request_op(set, OP_READ_UNIQUE, way));
        inject(set, way, 3);
      end else if (!ref_override[set][way]) begin
        inject(set, way, 1);
      end
      for (int t = 0; t < 3; t++)
      q_queue.push_back(request_op(set, random_opcode(), $urandom_range(TAG_POOL - 1)));
    end
    wait_idle();
    expect_count("fenced lookups", fenced_lookups, 100);
  endtask

  task automatic test_stream();
    int start_takes;
    int window;
    window = 512;
    wait_idle();
    start_takes = takes;
    first_take  = -1;
    for (int i = 0; i < window; i++) begin
      n_queue.push_back(request_op(
                        set_t'(i), (i % 2 == 0) ? OP_READ_SHARED : OP_READ_UNIQUE, i % TAG_POOL));
    end
    wait_idle();
    if (takes - start_takes != window || last_take - first_take + 1 != window) begin
      fail($sformatf(
           "stream took %0d lookups in %0d cycles, expected %0d in %0d",
           takes - start_takes,
           last_take - first_take + 1,
           window,
           window
           ));
    end
    $display("stream: %0d lookups in %0d cycles, rd0 one cycle and P5 four cycles after the grant",
             window, last_take - first_take + 1);
  endtask

  task automatic test_kill();
    // Requests the pipeline turns away are dropped here, so that every one
    // comes through n and about half are killed.
    kill_pct = 50;
    n_retry  = 1'b0;
    for (int i = 0; i < 400; i++) n_queue.push_back(random_op(set_t'($urandom)));
    wait_idle();
    kill_pct = 0;
    n_retry  = 1'b1;
    expect_count("kills", kills, 150);
  endtask

  task automatic test_install();
    for (int i = 0; i < POOL_SETS; i++) preload_set(set_pool[i], 0);
    for (int i = 0; i < 300; i++) begin
      set_t set;
      set = random_pool_set();
      wait_idle();
      q_queue.push_back(install_op(set));
      q_queue.push_back(request_op(set, OP_READ_SHARED, $urandom_range(TAG_POOL - 1)));
    end
    wait_idle();
    expect_count("installs over the victim", installs_victim, 100);
    expect_count("installs into a changed way", installs_empty, 30);
  endtask

  // Stashing writes over every kind of set, then the release passes of the
  // stashes that took a way, some of them after the way was fenced.
  task automatic test_stash();
    refuse_pct = 30;
    for (int i = 0; i < 600; i++) begin
      set_t set;
      int   index;
      set = set_t'($urandom_range(NUM_SETS - 1));
      wait_idle();
      case (i % 5)
        0: begin
          preload_set(set, 0);
          busy_table[set]  = way_mask_t'($urandom) & way_mask_t'($urandom);
          claim_table[set] = '0;
        end
        1: begin
          preload_set(set, 0, 1);
          busy_table[set]  = way_mask_t'($urandom) & way_mask_t'($urandom);
          claim_table[set] = way_mask_t'($urandom) & way_mask_t'($urandom) & ~busy_table[set];
        end
        2: begin
          preload_set(set, 0, 1);
          busy_table[set]  = '1;
          claim_table[set] = way_mask_t'($urandom) & way_mask_t'($urandom);
        end
        3: begin
          preload_set(set, 20, 0);
          busy_table[set]  = way_mask_t'($urandom);
          claim_table[set] = way_mask_t'($urandom) & way_mask_t'($urandom);
        end
        default: begin
          preload_set(set, 0, 1);
          busy_table[set]  = '1;
          claim_table[set] = '1;
        end
      endcase
      index = ($urandom_range(3) == 0) ? $urandom_range(WAYS - 1) : TAG_POOL - 1;
      q_queue.push_back(stash_op(set, index));
      wait_idle();
      if (stash_done.size() > 0 && $urandom_range(1) == 0) begin
        lk_op_t pass;
        pass = stash_done.pop_front();
        // Now and then the way is fenced before its pass, which then leaves it
        if ($urandom_range(9) == 0) inject(line_set(pass.line), int'(pass.claim_way), 2);
        q_queue.push_back(pass);
      end
    end
    while (stash_done.size() > 0) q_queue.push_back(stash_done.pop_front());
    wait_idle();
    refuse_pct = 0;
    expect_count("stash hits", stash_count[STASH_HIT], 60);
    expect_count("stash empty ways", stash_count[STASH_EMPTY], 30);
    expect_count("stash victims", stash_count[STASH_VICTIM], 60);
    expect_count("stash victims refused", stash_refused, 15);
    expect_count("stash drops with no way", stash_count[STASH_NO_WAY], 40);
    expect_count("stash drops with every way busy", stash_count[STASH_BUSY], 40);
    expect_count("stash drops in a fenced set", stash_count[STASH_FENCED], 20);
    expect_count("release pass writes", release_writes, 150);
    expect_count("release passes over a fence", release_skips, 5);
  endtask

  task automatic test_random(int cycles);
    random_knobs();
    step(cycles);
    traffic = 1'b0;
    wait_idle();
    expect_count("hits", hits, cycles / 20);
    expect_count("victims", victims, 20);
    expect_count("replays", replays, 20);
    expect_count("corrected rows", corrected_rows, 20);
    expect_count("fenced lookups", fenced_lookups, 20);
  endtask

  task automatic test_reset();
    random_knobs();
    step(800);
    apply_reset(2);
    resets++;
    step(1);
    wait_init();
    step(1500);
    traffic = 1'b0;
    wait_idle();
    apply_reset(1);
    wait_init();
    check_all_rows();
    random_knobs();
    step(300);
    traffic = 1'b0;
    wait_idle();
    expect_count("lookups after reset", lookups, 500);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));

    cycle             = 0;
    init_count        = 0;
    row_check_pending = 1'b0;
    scan_pending      = 1'b0;
    install_count     = 0;
    first_take        = -1;
    last_take         = -1;
    histogram_set     = '1;
    for (int s = 0; s < 7; s++) stage[s] = '0;
    for (int i = 0; i < POOL_SETS; i++) set_pool[i] = {8'(8'h11 + 8'h4d * (i / BANKS)), 3'(i)};
    quiet_knobs();
    clear_reference();

    lookup.q_valid  = 1'b0;
    lookup.n_valid  = 1'b0;
    lookup.n_kill   = 1'b0;
    lookup.q_op     = '0;
    lookup.n_op     = '0;
    busy.busy       = '0;
    busy.claimed    = '0;
    decide.wr_en    = 1'b0;
    decide.replay   = 1'b0;
    decide.wr_way   = '0;
    decide.wr_entry = '0;
    decide.vic_tid  = '0;
    offered_q       = 1'b0;
    offered_n       = 1'b0;
    offered_n_kill  = 1'b0;
    offered_q_op    = '0;
    offered_n_op    = '0;

    rst_n           = 1'b0;
    step(4);
    rst_n = 1'b1;

    case (test_name)
      "init":  test_init();
      "basic": begin
        wait_init();
        test_basic();
      end
      "victim": begin
        wait_init();
        test_victim();
      end
      "interlock": begin
        wait_init();
        test_interlock();
      end
      "bank": begin
        wait_init();
        test_bank();
      end
      "ecc1": begin
        wait_init();
        test_ecc_single();
      end
      "ecc2": begin
        wait_init();
        test_ecc_double();
      end
      "stream": begin
        wait_init();
        test_stream();
      end
      "kill": begin
        wait_init();
        test_kill();
      end
      "install": begin
        wait_init();
        test_install();
      end
      "reset": begin
        wait_init();
        test_reset();
      end
      "random": begin
        wait_init();
        test_random(20000);
      end
      "stash": begin
        wait_init();
        test_stash();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    wait_idle();
    step(2);
    check_all_rows();
    print_counters();
    $display("TEST PASSED dir_pipe %s seed=%0d", test_name, seed);
    $finish;
  end

endmodule
