// ============================================================================
// hk_tb_tests_io.svh  I/O slave tests of tb_top
// ============================================================================

localparam int IO_OKAY = 0;
localparam int IO_SLVERR = 2;
localparam int IO_FIXED = 0;
localparam int IO_INCR = 1;
localparam int IO_WRAP = 2;
localparam int IO_STRB_ALL = 0;
localparam int IO_STRB_RANDOM = 1;
localparam int IO_STRB_SPARSE = 2;
localparam int INIT_ROWS = 256;

// ---- Helpers ---------------------------------------------------------------------
task automatic io_wait(int seq_value);
  while (!u_io.done(seq_value)) @(negedge clk);
endtask

task automatic io_expect(int seq_value, int resp, string what);
  io_wait(seq_value);
  if (u_io.resp_of[seq_value] != resp)
    fail($sformatf("%s: response %0d, expected %0d", what, u_io.resp_of[seq_value], resp));
endtask

task automatic io_idle();
  while (u_io.busy()) @(negedge clk);
endtask

function automatic int longest_agent_wait();
  int worst;
  worst = 0;
  foreach (agents[a]) if (agents[a].max_wait > worst) worst = agents[a].max_wait;
  return worst;
endfunction

task automatic io_pool_from(longint lines[$]);
  u_io.lines.delete();
  foreach (lines[i]) u_io.lines.push_back(lines[i]);
endtask

// A one-byte to 32-byte write at an offset, with the given strobe pattern
task automatic io_write_at(int id, longint line, int offset, int size, int len, int burst,
                           int strb_mode, output int seq_value);
  seq_value = u_io.push(1'b1, id, (line << 6) + longint'(offset), len, size, burst, 1'b0, strb_mode);
endtask

// ---- Stash control ------------------------------------------------------------------
// ENABLE takes effect for writes whose AW handshake follows the APB write.
task automatic stash_enable(bit on);
  apb_write(R_STASH_CTRL, on ? STASH_ENABLE : 32'h0);
endtask

// Clears the three counts and keeps ENABLE as given
task automatic stash_clear(bit on);
  apb_write(R_STASH_CTRL, STASH_CLEAR | (on ? STASH_ENABLE : 32'h0));
endtask

// The model checks each count read against the outcomes it has seen.
task automatic stash_counts(output int accepted, output int declined, output int dropped);
  bit [31:0] value;
  apb_read(R_STASH_ACCEPTED, value);
  accepted = int'(value[15:0]);
  apb_read(R_STASH_DECLINED, value);
  declined = int'(value[15:0]);
  apb_read(R_STASH_DROPPED, value);
  dropped = int'(value[15:0]);
endtask

// ---- Basic ------------------------------------------------------------------------
task automatic t_io_smoke();
  longint line[4];
  int     s;
  foreach (line[i]) line[i] = mk_line(1, 30 + i);
  active_agents = 2;
  need("io_full_writes");
  need("io_partial_writes");
  start();
  io_expect(u_io.write_line(0, line[0]), IO_OKAY, "full-line write");
  io_expect(u_io.read_line(0, line[0]), IO_OKAY, "read of the written line");
  io_expect(u_io.write_part(1, line[0], 8, 8), IO_OKAY, "partial write");
  io_expect(u_io.read_line(2, line[0]), IO_OKAY, "read after the partial write");
  run_cmd(0, OP_READ_SHARED, line[0]);
  io_write_at(3, line[1], 5, 0, 9, 1, IO_STRB_ALL, s);
  io_expect(s, IO_OKAY, "byte burst");
  io_write_at(3, line[1], 16, 2, 7, 2, IO_STRB_RANDOM, s);
  io_expect(s, IO_OKAY, "wrapping burst");
  io_write_at(4, line[1], 3, 0, 3, 0, IO_STRB_ALL, s);
  io_expect(s, IO_OKAY, "fixed burst");
  io_expect(u_io.push(1'b0, 5, (line[1] << 6) + 12, 3, 2, 2, 1'b0, 0), IO_OKAY, "wrapping read");
  run_cmd(1, OP_READ_UNIQUE, line[1]);
  run_store(1, line[1]);
  io_expect(u_io.read_line(6, line[1]), IO_OKAY, "read of a dirty line");
  finish_test();
endtask

// ---- Random mixes -------------------------------------------------------------------
// I/O bursts of every type on the agents' lines, under the reordering network
task automatic io_random_setup();
  pool_small();
  for (int i = 0; i < 16; i++) pool.push_back(mk_line(40 + i, (i * 131) % NUM_SETS));
  io_pool_from(pool);
  u_io.random_io = 1'b1;
  u_io.issue_pm  = 80;
  u_io.write_pct = 50;
  u_io.full_pct  = 30;
  u_io.num_ids   = 6;
  net_delay_max  = 30;
  issue_pm       = 40;
  need("io_snoop_copies");
  need("io_write_invalidations");
  need("io_full_writes");
  need("io_partial_writes");
endtask

// Among the random traffic, an agent takes a line of its own unique and
// stores to it every 1,000 cycles, and a partial I/O write then lands on the
// dirty line, so every seed merges into an owner's data.
//
// Under qos_mix the ReadUnique of a step draws its class at random, and the
// step has no window of its own. A class with a reserve is bounded by
// ceil(n / R(c)) rounds of T(c), which at the queue depths of these runs
// reaches tens of thousands of cycles. A class with no reserve has no bound
// below a limit of N, and above it only one through the life of every
// tracker, I/O operations included, which the model does not measure. The
// step waits under the progress watchdog, and every Retry of a class with a
// reserve is checked against its bound at the end. The one-class runs keep
// the window.
localparam int DIRTY_WINDOW = 5000;

task automatic io_random_bounds();
  for (int c = 0; c < NUM_CLS; c++) begin
    if (qos_reserve_now[c] > 0) part_bound_check("io_random_qos", c, 1'b1, 1'b0);
    else $display("tb_top: class %0d has no reserve, its grant waits are not bounded here", c);
  end
endtask

task automatic t_io_random();
  int accepted;
  int declined;
  int dropped;
  int longest_step;
  io_random_setup();
  stash_pct         = 30;
  stash_decline_pct = 5;
  if ($value$plusargs("stash_pct=%d", stash_pct)) $display("tb_top: stash_pct %0d", stash_pct);
  need("io_dirty_merges");
  start();
  qos_mix_start();
  if (stash_pct > 0) stash_enable(1'b1);
  random_on    = 1'b1;
  longest_step = 0;
  for (int k = 0; k < 10; k++) begin
    longint line;
    int     agent;
    int     started;
    line  = mk_line(300 + k, (k * 211 + 17) % NUM_SETS);
    agent = (k * 7 + seed) % NUM_AGENTS;
    qos_wait(1000);
    send_cmd(agent, OP_READ_UNIQUE, line);
    send_store(agent, line);
    started = cycle;
    while (agents[agent].state_of(line) != ST_M) begin
      @(negedge clk);
      if (!qos_mix && cycle - started > DIRTY_WINDOW)
        fail($sformatf("agent %0d did not make line %0h dirty", agent, line));
    end
    if (cycle - started > longest_step) longest_step = cycle - started;
    void'(u_io.write_part(u_io.num_ids, line, 8 * (k % 8), 8));
  end
  qos_wait(5000);
  if (stash_pct > 0) begin
    random_on = 1'b0;
    wait_idle();
    stash_counts(accepted, declined, dropped);
  end
  qos_mix_end();
  target($sformatf("io_dirty_step %0d none", longest_step), "INFO");
  if (qos_mix) io_random_bounds();
  finish_test();
endtask

// R and B backpressure, gaps on the master's valids, crossing bursts and
// exclusive reads, with memory and link backpressure
task automatic t_io_backpressure();
  io_random_setup();
  u_io.rready_pct    = 40;
  u_io.bready_pct    = 40;
  u_io.valid_gap_pct = 30;
  u_io.cross_pct     = 4;
  u_io.lock_pct      = 10;
  in_skip_pct        = '{20, 20, 20};
  out_rtn_pct        = '{100, 50, 50, 50};
  mem_ar_pct         = 50;
  mem_w_pct          = 50;
  mem_r_gap_pct      = 30;
  mem_jitter         = 40;
  mem_interleave     = 1'b1;
  wd_idle            = 8000;
  need("io_refused_bursts");
  start();
  run_random(12000);
  finish_test();
endtask

// ---- Directed cases ----------------------------------------------------------------------
// An I/O write and an agent ReadUnique reach one line together, in both
// orders, on lines held in I, S and M
task automatic t_io_write_ru();
  need("io_write_invalidations");
  net_delay_max = 6;
  start();
  for (int round = 0; round < 18; round++) begin
    longint line;
    int     s;
    int     requester;
    line      = mk_line(700 + round, (round * 23) % NUM_SETS);
    requester = 10 + round % 8;
    case (round % 3)
      1: begin
        run_cmd(0, OP_READ_SHARED, line);
        run_cmd(1, OP_READ_SHARED, line);
      end
      2: begin
        run_cmd(2, OP_READ_UNIQUE, line);
        run_store(2, line);
      end
      default: ;
    endcase
    settle(3);
    if (round % 2 == 0) s = u_io.write_line(round % 4, line);
    else s = u_io.write_part(round % 4, line, 32, 16);
    repeat (round % 5) @(negedge clk);
    send_cmd(requester, OP_READ_UNIQUE, line);
    io_wait(s);
    wait_agent(requester);
    // The write may have come after the ReadUnique and taken the line
    if (agents[requester].state_of(line) inside {ST_E, ST_M}) run_store(requester, line);
    run_cmd(20, OP_READ_SHARED, line);
    settle(3);
  end
  finish_test();
endtask

// Partial writes of several shapes to a line an agent holds in M
task automatic t_io_partial_dirty();
  need("io_dirty_merges");
  net_delay_max = 6;
  start();
  for (int round = 0; round < 12; round++) begin
    longint line;
    int     s;
    int     owner;
    line  = mk_line(800 + round, (round * 41) % NUM_SETS);
    owner = round % 8;
    run_cmd(owner, OP_READ_UNIQUE, line);
    run_store(owner, line);
    case (round % 4)
      0: io_write_at(1, line, 13, 0, 0, 1, IO_STRB_ALL, s);
      1: io_write_at(1, line, 0, 5, 1, 1, IO_STRB_RANDOM, s);
      2: io_write_at(1, line, 24, 3, 3, 2, IO_STRB_SPARSE, s);
      default: io_write_at(1, line, 40, 2, 5, 1, IO_STRB_ALL, s);
    endcase
    io_expect(s, IO_OKAY, "partial write to an M line");
    if (agents[owner].state_of(line) != ST_I)
      fail($sformatf("owner %0d still holds line %0h after an I/O write", owner, line));
    run_cmd(20 + round % 8, OP_READ_SHARED, line);
    io_expect(u_io.read_line(2, line), IO_OKAY, "read after the merge");
  end
  finish_test();
endtask

// A full-line write to a line held by several sharers
task automatic t_io_full_shared();
  need("io_write_invalidations");
  need("io_full_writes");
  net_delay_max = 8;
  start();
  for (int round = 0; round < 8; round++) begin
    longint line;
    int     s;
    line = mk_line(900 + round, (round * 57) % NUM_SETS);
    for (int k = 0; k < 2 + round % 5; k++) run_cmd(k + round, OP_READ_SHARED, line);
    s = u_io.write_line(round % 3, line);
    io_expect(s, IO_OKAY, "full-line write to an S line");
    for (int k = 0; k < 2 + round % 5; k++)
      if (agents[k + round].state_of(line) != ST_I)
        fail($sformatf("sharer %0d still holds line %0h after a full-line write", k + round, line));
    run_cmd(round, OP_READ_SHARED, line);
    run_cmd(30, OP_READ_UNIQUE, line);
  end
  finish_test();
endtask

// Same-ID writes to four lines while agents keep reading and writing them:
// a read that sees a write must see every earlier write of that ID
task automatic t_io_same_id();
  longint lines[8];
  foreach (lines[i]) lines[i] = mk_line(1000 + i, 200 + i % 2);
  need("io_write_invalidations");
  pool.delete();
  foreach (lines[i]) pool.push_back(lines[i]);
  net_delay_max   = 20;
  issue_pm        = 60;
  weight[CORE_AT] = 0;
  start();
  random_on = 1'b1;
  for (int i = 0; i < 48; i++) begin
    int s;
    if (i % 3 == 2) s = u_io.write_part(3, lines[i % 4], (i * 8) % 64, 8);
    else s = u_io.write_line(3, lines[i % 4]);
    s = u_io.write_line(5, lines[4 + i % 4]);
    repeat (10) @(negedge clk);
  end
  io_idle();
  random_on = 1'b0;
  wait_idle();
  foreach (lines[i]) read_back(i, lines[i]);
  finish_test();
endtask

// The closing read of a line, by the first agent from a given one that does
// not hold it, or a ReadUnique from a sharer when every agent holds it in S
task automatic read_back(int first, longint line);
  for (int k = 0; k < NUM_AGENTS; k++) begin
    int agent;
    agent = (first + k) % NUM_AGENTS;
    if (agents[agent].state_of(line) == ST_I) begin
      run_cmd(agent, OP_READ_SHARED, line);
      return;
    end
  end
  run_cmd(first, OP_READ_UNIQUE, line);
endtask

// An I/O read of an M line copies the owner's data and leaves it in M
task automatic t_io_snpcopy();
  need("io_snoop_copies");
  net_delay_max = 6;
  start();
  for (int round = 0; round < 8; round++) begin
    longint     line;
    int         owner;
    int         s;
    line_data_t value;
    line  = mk_line(1100 + round, (round * 67) % NUM_SETS);
    owner = round;
    run_cmd(owner, OP_READ_UNIQUE, line);
    if (round % 4 != 3) run_store(owner, line);
    value = agents[owner].cache[line].data;
    s     = u_io.read_line(round % 2, line);
    io_expect(s, IO_OKAY, "read of an owned line");
    if (u_io.rdata_of[s] != value) fail($sformatf("I/O read of line %0h did not return the owner's data", line));
    if (agents[owner].state_of(line) != (round % 4 != 3 ? ST_M : ST_E))
      fail($sformatf("owner %0d holds line %0h in %s after SnpCopy", owner, line,
                     agents[owner].state_of(line).name()));
    // The owner keeps writing without a request, and the next read sees it
    if (round % 4 != 3) begin
      run_store(owner, line);
      s = u_io.read_line(2, line);
      io_expect(s, IO_OKAY, "second read of an owned line");
      if (u_io.rdata_of[s] != agents[owner].cache[line].data)
        fail($sformatf("second I/O read of line %0h missed the owner's store", line));
    end
    run_cmd(owner, OP_WRITE_BACK, line);
  end
  finish_test();
endtask

// Reads and partial writes meeting memory read errors and poisoned lines
task automatic t_io_mem_errors();
  longint err_line;
  longint bad_line;
  longint good_line;
  int     s;
  err_line  = mk_line(1200, 300);
  bad_line  = mk_line(1201, 301);
  good_line = mk_line(1202, 302);
  net_delay_max = 6;
  need("io_read_errors");
  need("io_poison_errors");
  start();

  // Every memory read of err_line fails
  mem_err_line[err_line] = MEM_ERR_SLVERR;
  io_expect(u_io.read_line(0, err_line), IO_SLVERR, "read with a memory read error");
  io_expect(u_io.write_part(1, err_line, 0, 8), IO_SLVERR, "partial write with a memory read error");
  mem_err_line.delete(err_line);

  // An Atomic leaves bad_line poisoned in memory
  mem_err_line[bad_line] = MEM_ERR_POISON;
  send_atomic(4, bad_line, ATOM_ADD, 0, 128'd1);
  wait_agent(4);
  settle(400);
  mem_err_line.delete(bad_line);
  io_expect(u_io.read_line(0, bad_line), IO_SLVERR, "read of a poisoned line");
  io_expect(u_io.write_part(1, bad_line, 16, 16), IO_SLVERR, "partial write of a poisoned line");
  io_expect(u_io.read_line(0, bad_line), IO_SLVERR, "read after the refused merge");
  io_expect(u_io.write_line(2, bad_line), IO_OKAY, "full-line write over poison");
  io_expect(u_io.read_line(0, bad_line), IO_OKAY, "read after the full-line write");

  // A dirty owner's poisoned copy
  mem_err_line[good_line] = MEM_ERR_POISON;
  run_cmd(5, OP_READ_UNIQUE, good_line);
  mem_err_line.delete(good_line);
  run_store(5, good_line);
  io_expect(u_io.read_line(3, good_line), IO_SLVERR, "read of a poisoned owned line");
  io_expect(u_io.write_part(3, good_line, 4, 4), IO_SLVERR, "partial write of a poisoned owned line");
  run_cmd(6, OP_READ_SHARED, good_line);
  finish_test();
endtask

// Bursts that leave their line get SLVERR and change nothing
task automatic t_io_cross();
  longint line[2];
  int     s;
  line[0] = mk_line(1300, 310);
  line[1] = mk_line(1301, 311);
  need("io_refused_bursts");
  start();
  run_cmd(0, OP_READ_UNIQUE, line[0]);
  run_store(0, line[0]);
  s = u_io.push(1'b1, 1, (line[0] << 6) + 48, 3, 4, 1, 1'b0, IO_STRB_ALL);
  io_expect(s, IO_SLVERR, "write crossing a line");
  s = u_io.push(1'b0, 1, (line[1] << 6) + 32, 2, 5, 1, 1'b0, IO_STRB_ALL);
  io_expect(s, IO_SLVERR, "read crossing a line");
  s = u_io.push(1'b1, 2, (line[1] << 6) + 60, 1, 3, 1, 1'b0, IO_STRB_ALL);
  io_expect(s, IO_SLVERR, "unaligned write crossing a line");
  if (agents[0].state_of(line[0]) != ST_M) fail("a refused write changed the owner's line");
  run_cmd(1, OP_READ_SHARED, line[0]);
  run_cmd(2, OP_READ_SHARED, line[1]);
  finish_test();
endtask

// Reset in the middle of I/O and agent traffic, with a read and a write
// presented from the first cycle after reset
task automatic t_io_reset();
  int ar_seen;
  int aw_seen;
  int credit_seen;
  int released;
  int r;
  int w;
  io_random_setup();
  start();
  run_random(3000);
  for (int pass = 0; pass < 2; pass++) begin
    random_on = 1'b0;
    @(negedge clk);
    model_on = 1'b0;
    rst_n    = 1'b0;
    repeat (4 + pass * 3) @(negedge clk);
    net.reset();
    foreach (agents[a]) agents[a].reset();
    outstanding     = 0;
    out_depth_given = 1'b0;
    last_progress   = cycle;
    model_start();
    model_on = 1'b1;
    rst_n    = 1'b1;
    released = cycle;
    r        = u_io.read_line(1, pool[0]);
    w        = u_io.write_line(2, pool[1]);
    ar_seen     = -1;
    aw_seen     = -1;
    credit_seen = -1;
    while (ar_seen < 0 || aw_seen < 0 || credit_seen < 0) begin
      @(negedge clk);
      if (credit_seen < 0 && lnk_in_crd_rtn[CH_REQ]) credit_seen = cycle;
      if (ar_seen < 0 && io_arvalid && io_arready) ar_seen = cycle;
      if (aw_seen < 0 && io_awvalid && io_awready) aw_seen = cycle;
      if (cycle - released > 2000) fail("I/O access not accepted within 2000 cycles of reset");
    end
    $display("tb_top: I/O read accepted %0d cycles after reset, write %0d, first credit %0d",
             ar_seen - released, aw_seen - released, credit_seen - released);
    // Presented from the first cycle after reset, so accepted once
    // initialization ends, and within one allocation turn of it
    if (ar_seen - released < INIT_ROWS || aw_seen - released < INIT_ROWS)
      fail("an I/O access was accepted before initialization ended");
    if (ar_seen - released > INIT_ROWS + 16 || aw_seen - released > INIT_ROWS + 16)
      fail("an I/O access presented at reset waited past its first turn");
    io_expect(r, IO_OKAY, "read presented at reset");
    io_expect(w, IO_OKAY, "write presented at reset");
    run_random(3000);
  end
  finish_test();
endtask

// Review row 17: I/O accesses that miss in a set whose way lost its entry
task automatic t_io_fenced();
  int     set;
  longint line[8];
  set = 515;
  foreach (line[i]) line[i] = mk_line(1 + i, set);
  net_delay_max = 5;
  need("io_fenced_misses");
  start();
  run_cmd(0, OP_READ_UNIQUE, line[0]);
  run_store(0, line[0]);
  run_cmd(1, OP_READ_SHARED, line[1]);
  settle(5);
  inject_set(set, 2);
  for (int way = 0; way < WAYS; way++)
    model_add(hkm_fence(cycle - 1, way < 2 ? line[way] : mk_line(100 + way, set)));

  // The owned line whose entry was lost, then lines never cached
  io_expect(u_io.read_line(0, line[0]), IO_SLVERR, "read of a lost M line");
  io_expect(u_io.write_line(1, line[0]), IO_SLVERR, "full-line write of a lost M line");
  io_expect(u_io.write_part(1, line[0], 8, 8), IO_SLVERR, "partial write of a lost M line");
  io_expect(u_io.read_line(0, line[2]), IO_SLVERR, "read miss in a fenced set");
  io_expect(u_io.write_line(2, line[3]), IO_SLVERR, "full-line write miss in a fenced set");
  io_expect(u_io.write_part(2, line[4], 0, 32), IO_SLVERR, "partial write miss in a fenced set");
  if (agents[0].state_of(line[0]) != ST_M) fail("a refused I/O write took the owner's line");

  // The owner's dirty data reaches memory and later readers get poison
  run_cmd(0, OP_WRITE_BACK, line[0]);
  run_cmd(5, OP_READ_SHARED, line[0]);
  finish_test();
endtask

// ---- Order of agent requests and I/O operations --------------------------------------
// Handshake cycles of the latest AW and last W beat at the I/O slave
int io_aw_seen;
int io_wlast_seen;

always @(posedge clk) begin
  if (rst_n) begin
    if (io_awvalid && io_awready) io_aw_seen = cycle;
    if (io_wvalid && io_wready && io_wlast) io_wlast_seen = cycle;
  end
end

// The latest acceptance of a request at or after a cycle, which is the
// credited resend when the first one was retried
function automatic int accepted_last(int agent, opcode_e op, longint line, int after);
  int found;
  found = -1;
  foreach (accept_log[i])
  if (accept_log[i].cycle >= after && accept_log[i].src == agent && accept_log[i].op == op &&
        accept_log[i].line == line)
    found = accept_log[i].cycle;
  return found;
endfunction

// A ReadUnique and a full-line I/O write reach a shared line a few cycles
// apart, in either order. A burst of requests from sixteen other agents
// keeps the request port busy, so the write can take the port only when its
// turn comes and may pass agent requests already accepted. Either may commit
// first. The first commit on the line shows which did, and the model checks
// the entries and data of both orders.
localparam int RACE_BURST = 16;
localparam int RACE_ROUNDS = 24;

task automatic t_io_order_race();
  hk_tb_rng rng;
  int       agent_first;
  int       io_first;
  int       overtaken;
  int       retried;
  rng = new(seed, 4000);
  net_delay_min = 0;
  net_delay_max = 2;
  agent_first   = 0;
  io_first      = 0;
  overtaken     = 0;
  retried       = 0;
  need("io_write_invalidations");
  need("io_full_writes");
  start();
  for (int round = 0; round < RACE_ROUNDS; round++) begin
    longint line;
    int     requester;
    int     request_at;
    int     write_at;
    int     mark;
    int     s;
    int     accepted;
    int     retries_before;
    int     first_commit;
    string  order;
    line      = mk_line(1400 + round, (round * 29 + 3) % NUM_SETS);
    requester = RACE_BURST + round % 8;
    run_cmd(NUM_AGENTS - 2, OP_READ_SHARED, line);
    run_cmd(NUM_AGENTS - 1, OP_READ_SHARED, line);
    settle(2);
    accept_log.delete();
    commit_log.delete();
    log_on         = 1'b1;
    mark           = cycle;
    retries_before = agents[requester].retries;
    request_at     = rng.range(0, 20);
    write_at       = rng.range(0, 20);
    s              = -1;

    // The burst goes out first, the two racing operations at their cycles
    for (int a = 0; a < RACE_BURST; a++)
    send_cmd(a, OP_READ_SHARED, mk_line(1500 + round, (a * 127 + round * 7) % NUM_SETS));
    for (int step = 0; step <= 20; step++) begin
      if (step == request_at) send_cmd(requester, OP_READ_UNIQUE, line);
      if (step == write_at) s = u_io.write_line(round % 4, line);
      @(negedge clk);
    end
    io_expect(s, IO_OKAY, "full-line write racing a ReadUnique");
    wait_idle();
    log_on = 1'b0;

    accepted = accepted_last(requester, OP_READ_UNIQUE, line, mark);
    first_commit = -1;
    foreach (commit_log[k])
    if (first_commit < 0 && commit_log[k].line == line) first_commit = k;
    if (accepted < 0 || first_commit < 0)
      fail($sformatf("round %0d: no acceptance or no commit seen for line %0h", round, line));
    if (agents[requester].retries != retries_before) retried++;

    // The write commits I, the ReadUnique E with the requester as owner
    if (commit_log[first_commit].state == int'(DIR_I)) begin
      io_first++;
      order = "the I/O write";
      if (accepted < io_wlast_seen) overtaken++;
      if (agents[requester].state_of(line) == ST_I)
        fail($sformatf("round %0d: requester lost a line the write committed before", round));
    end else begin
      agent_first++;
      order = "the ReadUnique";
      if (agents[requester].state_of(line) != ST_I)
        fail($sformatf("round %0d: requester kept a line the later write invalidated", round));
    end
    $display("tb_top: round %0d: ReadUnique accepted in cycle %0d, AW in %0d,%s%0d, %s%s",
             round, accepted, io_aw_seen, " last W beat in ", io_wlast_seen, order,
             " committed first");
    read_back(NUM_AGENTS - 3, line);
  end
  $display("tb_top: io_order_race: ReadUnique first %0d, I/O write first %0d, %s%0d, %0d %s",
           agent_first, io_first, "write first after the ReadUnique was accepted ", overtaken,
           retried, "ReadUniques retried");
  finish_test();
endtask

// The same race with agent requests waiting in the inbound request buffer.
// Twenty-four agents overload the trackers, so requests are retried, and the
// outbound response channel returns few credits, so the Retry messages drain
// slowly and the requests behind them wait in the buffer. The I/O write is
// issued a swept number of cycles after the ReadUnique is accepted, with
// three rates of response credits, so that it can take the request port
// while the ReadUnique waits.
localparam int BACKLOG_AGENTS = 24;
localparam int BACKLOG_ROUNDS = 72;

task automatic t_io_order_backlog();
  int agent_first;
  int io_first;
  int overtaken;
  int retried;
  net_delay_min = 0;
  net_delay_max = 4;
  mem_lat       = 30;
  active_agents = BACKLOG_AGENTS;
  issue_pm      = 300;
  pool_large(512);
  agent_first = 0;
  io_first    = 0;
  overtaken   = 0;
  retried     = 0;
  need("retries");
  need("io_write_invalidations");
  need("io_full_writes");
  start();
  for (int round = 0; round < BACKLOG_ROUNDS; round++) begin
    longint line;
    int     requester;
    int     delay;
    int     credit_pct;
    int     write_due;
    int     mark;
    int     s;
    int     accepted;
    int     retries_before;
    int     first_commit;
    string  order;
    line       = mk_line(1700 + round, (round * 29 + 1003) % NUM_SETS);
    requester  = BACKLOG_AGENTS + round % 4;
    credit_pct = 10 + 10 * (round % 3);
    delay      = (round / 3) % 8;
    run_cmd(NUM_AGENTS - 2, OP_READ_SHARED, line);
    run_cmd(NUM_AGENTS - 1, OP_READ_SHARED, line);
    settle(2);
    accept_log.delete();
    commit_log.delete();
    log_on         = 1'b1;
    mark           = cycle;
    retries_before = agents[requester].retries;

    // Overload with slow Retry drain, then the ReadUnique
    out_rtn_pct[CH_RSP] = credit_pct;
    random_on           = 1'b1;
    repeat (40) @(negedge clk);
    send_cmd(requester, OP_READ_UNIQUE, line);
    write_due = -1;
    s         = -1;
    for (int step = 0; step < 1000 && s < 0; step++) begin
      @(negedge clk);
      for (int k = accept_log.size() - 1; k >= 0 && accept_log[k].cycle == cycle - 1; k--)
      if (write_due < 0 && accept_log[k].src == requester && accept_log[k].op == OP_READ_UNIQUE &&
            accept_log[k].line == line)
        write_due = cycle + delay;
      if (write_due < 0 && step == 999) write_due = cycle;
      if (write_due >= 0 && cycle >= write_due) s = u_io.write_line(round % 4, line);
    end
    repeat (60) @(negedge clk);
    random_on           = 1'b0;
    out_rtn_pct[CH_RSP] = 100;
    io_expect(s, IO_OKAY, "full-line write racing a ReadUnique behind waiting requests");
    wait_idle();
    log_on = 1'b0;

    accepted     = accepted_last(requester, OP_READ_UNIQUE, line, mark);
    first_commit = -1;
    foreach (commit_log[k])
    if (first_commit < 0 && commit_log[k].line == line) first_commit = k;
    if (accepted < 0 || first_commit < 0)
      fail($sformatf("round %0d: no acceptance or no commit seen for line %0h", round, line));
    if (agents[requester].retries != retries_before) retried++;

    if (commit_log[first_commit].state == int'(DIR_I)) begin
      io_first++;
      order = "the I/O write";
      if (accepted < io_wlast_seen) overtaken++;
      if (agents[requester].state_of(line) == ST_I)
        fail($sformatf("round %0d: requester lost a line the write committed before", round));
    end else begin
      agent_first++;
      order = "the ReadUnique";
      if (agents[requester].state_of(line) != ST_I)
        fail($sformatf("round %0d: requester kept a line the later write invalidated", round));
    end
    $display("tb_top: round %0d: %0d%% credits, ReadUnique accepted in cycle %0d, AW in %0d,%s%0d, %s%s",
             round, credit_pct, accepted, io_aw_seen, " last W beat in ", io_wlast_seen, order,
             " committed first");
    read_back(NUM_AGENTS - 3, line);
  end
  $display("tb_top: io_order_backlog: ReadUnique first %0d, I/O write first %0d, %s%0d, %0d %s",
           agent_first, io_first, "write first after the ReadUnique was accepted ", overtaken,
           retried, "ReadUniques retried");
  if (overtaken == 0) fail("no round had the write commit first after the ReadUnique was accepted");
  finish_test();
endtask

// ---- Design review cases ---------------------------------------------------------------
// The set's lines are held by I/O operations of one ID while a miss in the
// set waits behind an older I/O read of another ID on its own line, and the
// oldest operation of the ID waits behind that miss. The R channel is
// stalled throughout, so only an operation that releases its line before
// its response lets the miss through.
task automatic io_set_hold(bit write, int set, int tag);
  longint lines  [WAYS];
  longint fresh;
  int     seqs   [$];
  int     blocker;
  int     accepted;
  int     start_cycle;
  fresh = mk_line(tag + 100, set);
  net_delay_max = 4;
  start();
  fill_set(set, tag, 0, lines);

  // Slow snoop answers and memory keep every line held for hundreds of cycles
  u_io.r_stall                = 1'b1;
  mem_lat                     = 400;
  net_extra[OP_SNP_RESP_DATA] = 300;
  net_extra[OP_SNP_RESP]      = 300;
  blocker                     = u_io.read_line(8, fresh);
  repeat (20) @(negedge clk);
  log_on = 1'b1;
  send_cmd(20, OP_READ_UNIQUE, fresh);
  accepted = -1;
  while (accepted < 0) begin
    @(negedge clk);
    accepted = accepted_at(20, OP_READ_UNIQUE, fresh, 0);
  end
  log_on = 1'b0;
  repeat (2) @(negedge clk);
  if (write) seqs.push_back(u_io.write_line(7, fresh));
  else seqs.push_back(u_io.read_line(7, fresh));
  foreach (lines[i]) begin
    if (!write) seqs.push_back(u_io.read_line(7, lines[i]));
    else if (i % 2 != 0) seqs.push_back(u_io.write_part(7, lines[i], 8 * (i % 8), 8));
    else seqs.push_back(u_io.write_line(7, lines[i]));
  end
  start_cycle = cycle;
  while (!agents[20].idle()) begin
    @(negedge clk);
    if (cycle - start_cycle > 4000)
      fail("the miss did not complete while same-ID operations held the set's lines");
  end
  $display("tb_top: miss in the held set completed %0d cycles after the same-ID operations",
           cycle - start_cycle);
  mem_lat                     = 50;
  net_extra[OP_SNP_RESP_DATA] = 0;
  net_extra[OP_SNP_RESP]      = 0;
  u_io.r_stall                = 1'b0;
  io_expect(blocker, IO_OKAY, "read ahead of the miss");
  foreach (seqs[i]) io_expect(seqs[i], IO_OKAY, "same-ID operation in a held set");
  foreach (lines[i]) run_cmd(21 + i % 8, OP_READ_SHARED, lines[i]);
  run_cmd(29, OP_READ_SHARED, fresh);
  finish_test();
endtask

// First review, row 7: same-ID reads to a full set
task automatic t_io_set_reads();
  need("io_snoop_copies");
  need("victims");
  io_set_hold(1'b0, 650, 50);
endtask

// First review, row 8: same-ID writes to the lines of one set
task automatic t_io_set_writes();
  need("io_write_invalidations");
  need("victims");
  io_set_hold(1'b1, 660, 70);
endtask

// Second review, row 6: the master stalls RREADY with 64 reads queued while
// agents run random traffic. Every agent request must still complete.
task automatic t_io_rready_stall();
  int stall_start;
  int accepted_max;
  pool_large(1024);
  issue_pm      = 40;
  net_delay_max = 20;
  start();
  u_io.r_stall = 1'b1;
  for (int i = 0; i < 64; i++) void'(u_io.read_line(i % 8, pool[(i * 13) % pool.size()]));
  random_on   = 1'b1;
  stall_start = cycle;
  accepted_max = 0;
  repeat (8000) begin
    @(negedge clk);
    if (u_io.outstanding_reads() > accepted_max) accepted_max = u_io.outstanding_reads();
  end
  random_on = 1'b0;
  foreach (agents[a]) begin
    while (!agents[a].idle()) begin
      @(negedge clk);
      if (cycle - stall_start > 20000)
        fail($sformatf("agent %0d still has requests open with the I/O read channel stalled", a));
    end
  end
  $display("tb_top: %0d agent requests completed with RREADY stalled, %0d reads accepted",
           total_done(), accepted_max);
  $display("tb_top: longest agent wait %0d cycles", longest_agent_wait());
  if (accepted_max > IO_TRK_MAX)
    fail($sformatf("%0d I/O reads accepted, above the %0d trackers I/O may hold", accepted_max,
                   IO_TRK_MAX));
  if (total_done() == 0) fail("no agent request completed");
  u_io.r_stall = 1'b0;
  finish_test();
endtask

// ---- Throughput ------------------------------------------------------------------------------
// Full-line reads, then full-line writes, to lines no agent holds
// With stash set, every write names a target agent, in turn
task automatic io_stream(bit write, bit stash, int count, output int percent);
  int first;
  int seq_last;
  int beats;
  first = -1;
  beats = write ? 0 : u_io.r_beats;
  for (int i = 0; i < count; i++) begin
    longint line;
    line = mk_line(3000 + i / NUM_SETS + (write ? 64 : 0) + (stash ? 128 : 0), i % NUM_SETS);
    if (!write) seq_last = u_io.read_line(i % 8, line);
    else if (stash) seq_last = u_io.write_line_stash(i % 8, line, i % NUM_AGENTS);
    else seq_last = u_io.write_line(i % 8, line);
  end
  while (first < 0) begin
    @(negedge clk);
    if ((write && io_awvalid) || (!write && io_arvalid)) first = cycle;
  end
  io_idle();
  if (write) percent = (count * 2) * 100 / (cycle - first);
  else percent = (u_io.r_beats - beats) * 100 / (cycle - first);
endtask

task automatic t_io_throughput();
  int read_pct;
  int write_pct;
  net_delay_max = 2;
  start();
  repeat (20) @(negedge clk);
  io_stream(1'b0, 1'b0, 600, read_pct);
  io_stream(1'b1, 1'b0, 600, write_pct);
  target($sformatf("io_read_data_busy %0d none", read_pct), "INFO");
  target($sformatf("io_write_data_busy %0d none", write_pct), "INFO");

  // Full-line writes that each stash in an idle agent
  stash_enable(1'b1);
  io_stream(1'b1, 1'b1, 600, write_pct);
  target($sformatf("io_write_data_busy_stash %0d none", write_pct), "INFO");
  finish_test();
endtask

// ---- Dispatch -------------------------------------------------------------------------------
task automatic run_test_io(string name, output bit found);
  found = 1'b1;
  case (name)
    "io_smoke":        t_io_smoke();
    "io_random":       t_io_random();
    "io_random_qos":   begin
      qos_mix = 1'b1;
      t_io_random();
    end
    "io_backpressure": t_io_backpressure();
    "io_write_ru":     t_io_write_ru();
    "io_partial_dirty": t_io_partial_dirty();
    "io_full_shared":  t_io_full_shared();
    "io_same_id":      t_io_same_id();
    "io_order_race":   t_io_order_race();
    "io_order_backlog": t_io_order_backlog();
    "io_snpcopy":      t_io_snpcopy();
    "io_mem_errors":   t_io_mem_errors();
    "io_cross":        t_io_cross();
    "io_reset":        t_io_reset();
    "io_fenced":       t_io_fenced();
    "io_set_reads":    t_io_set_reads();
    "io_set_writes":   t_io_set_writes();
    "io_rready_stall": t_io_rready_stall();
    "io_throughput":   t_io_throughput();
    "io_coarse_write": t_io_coarse_write();
    default:           found = 1'b0;
  endcase
endtask
