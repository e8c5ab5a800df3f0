// ============================================================================
// hk_tb_tests_coarse.svh  LP64 coarse-entry I/O write and walk tests
// ============================================================================

// ---- Snoop watch -------------------------------------------------------------------
// For each watched line: the agents sent SnpInv, the number of SnpInv sent and
// of answers the home took, and the cycle of the latest answer
bit [63:0] inv_sent [longint];
int        inv_count[longint];
int        ack_count[longint];
int        ack_last [longint];
int        io_b_last;

always @(posedge clk) begin
  if (rst_n) begin
    if (lnk_out_valid && lnk_out_ch == CH_SNP) begin
      flit_hdr_t h;
      longint    line;
      h    = flit_hdr_t'(lnk_out_hdr);
      line = longint'(addr_line(h.addr));
      if (h.opcode == OP_SNP_INV && inv_sent.exists(line)) begin
        inv_sent[line][int'(h.dst)] = 1'b1;
        inv_count[line]++;
      end
    end
    if (lnk_in_valid) begin
      flit_hdr_t h;
      longint    line;
      h    = flit_hdr_t'(lnk_in_hdr);
      line = longint'(addr_line(h.addr));
      if (inv_sent.exists(line) &&
          (h.opcode == OP_SNP_RESP || (h.opcode == OP_SNP_RESP_DATA && h.beat == 1'b0))) begin
        ack_count[line]++;
        ack_last[line] = cycle;
      end
    end
    if (io_bvalid && io_bready) io_b_last = cycle;
  end
end

function automatic void watch_line(longint line);
  inv_sent[line]  = '0;
  inv_count[line] = 0;
  ack_count[line] = 0;
  ack_last[line]  = -1;
endfunction

function automatic bit [63:0] group_agents(bit [7:0] groups);
  bit [63:0] agents_in;
  agents_in = '0;
  for (int g = 0; g < 8; g++) if (groups[g]) agents_in[g*8+:8] = 8'hff;
  return agents_in;
endfunction

// Every agent of every set group got exactly one SnpInv and answered it
task automatic expect_group_snoops(longint line, bit [7:0] groups, string what);
  bit [63:0] want;
  int        count;
  want  = group_agents(groups);
  count = $countones(want);
  if (inv_sent[line] != want)
    fail($sformatf("%s on line %0h: SnpInv went to agents %016h, expected %016h", what, line,
                   inv_sent[line], want));
  if (inv_count[line] != count)
    fail($sformatf("%s on line %0h: %0d SnpInv sent, expected %0d", what, line, inv_count[line],
                   count));
  if (ack_count[line] != count)
    fail($sformatf("%s on line %0h: %0d acks taken, expected %0d", what, line, ack_count[line],
                   count));
endtask

task automatic wait_first_snoop(longint line, int limit);
  int started;
  started = cycle;
  while (inv_count[line] == 0) begin
    @(negedge clk);
    if (cycle - started > limit) fail($sformatf("no SnpInv for line %0h within %0d cycles", line, limit));
  end
endtask

// The first commit of the line from cycle after on must be I
task automatic expect_commit_i(longint line, int after, string what);
  foreach (commit_log[i]) begin
    if (commit_log[i].cycle >= after && commit_log[i].line == line) begin
      if (commit_log[i].state != int'(DIR_I))
        fail($sformatf("%s on line %0h committed state %0d, expected I", what, line,
                       commit_log[i].state));
      return;
    end
  end
  fail($sformatf("%s on line %0h committed nothing", what, line));
endtask

task automatic expect_uncached(longint line, int except, string what);
  foreach (agents[a])
    if (a != except && agents[a].state_of(line) != ST_I)
      fail($sformatf("%s: agent %0d still holds line %0h in %s", what, a, line,
                     agents[a].state_of(line).name()));
endtask

// ---- I/O write on a coarse entry ---------------------------------------------------------
// Review row 16: a full-line and a partial I/O write to a line with all eight
// groups set snoop all 64 agents and wait for 64 acks. Acks are slow, and in
// half the rounds a request follows the write, so a count that wrapped would
// let it commit beside live copies. Otherwise a ReadShared afterwards must
// miss, which shows the entry was left I.
task automatic t_io_coarse_write();
  need_lp64();
  net_delay_max = 4;
  need("io_coarse_invalidations");
  need("io_full_writes");
  need("io_partial_writes");
  start();
  log_on = 1'b1;
  for (int round = 0; round < 8; round++) begin
    longint line;
    int     s;
    int     issued;
    int     follower;
    line     = mk_line(2100 + round, (round * 97 + 31) % NUM_SETS);
    follower = -1;
    make_coarse(line, 8'hff, round);
    run_cmd(8 * ((round + 3) % 8) + (round + 4) % 8, OP_READ_SHARED, line);
    settle(5);

    watch_line(line);
    net_extra[OP_SNP_RESP] = 150;
    issued = cycle;
    if (round % 2 == 0) s = u_io.write_line(round % 4, line);
    else s = u_io.write_part(round % 4, line, (round * 8) % 64, 4 + round);
    if (round % 4 >= 2) begin
      wait_first_snoop(line, 2000);
      follower = (round * 9 + 5) % NUM_AGENTS;
      send_cmd(follower, round % 4 == 2 ? OP_READ_UNIQUE : OP_READ_SHARED, line);
    end
    io_expect(s, IO_OKAY, round % 2 == 0 ? "full-line write to a coarse line" :
                                           "partial write to a coarse line");
    settle(5);
    net_extra[OP_SNP_RESP] = 0;

    expect_group_snoops(line, 8'hff, "I/O write");
    if (io_b_last <= ack_last[line])
      fail($sformatf("B of the I/O write to line %0h in cycle %0d, before the last ack in cycle %0d",
                     line, io_b_last, ack_last[line]));
    expect_commit_i(line, issued, "I/O write");
    expect_uncached(line, follower, "after the I/O write");
    if (follower < 0) begin
      follower = (round * 11 + 2) % NUM_AGENTS;
      run_cmd(follower, OP_READ_SHARED, line);
      if (agents[follower].state_of(line) != ST_E)
        fail($sformatf("ReadShared after the I/O write got %s, expected E from a miss",
                       agents[follower].state_of(line).name()));
    end
    io_expect(u_io.read_line(5, line), IO_OKAY, "read after the write to a coarse line");
    inv_sent.delete(line);
  end
  log_on = 1'b0;
  finish_test();
endtask

// ---- Walks over coarse entries --------------------------------------------------------------
// Coarse lines with several group patterns, an owned dirty line and an
// uncached one, cleaned by a range walk and then by a sweep. Every agent of
// each set group must get SnpInv and the recall must commit I. Acks are
// slow, and a ReadUnique follows the first recall of the range walk.
task automatic t_maint_coarse_walk();
  bit     [31:0] status;
  bit     [ 7:0] masks    [6];
  longint        lines    [8];
  int            started;
  int            follower;
  int            owner;
  need_lp64();
  masks         = '{8'hff, 8'h1f, 8'hf8, 8'hb7, 8'h7d, 8'hff};
  net_delay_max = 6;
  need("coarse_recalls");
  start();
  log_on = 1'b1;

  for (int pass = 0; pass < 2; pass++) begin
    longint first;
    longint last;
    int     base;
    base = pass == 0 ? 700 : 1500;
    foreach (lines[i]) lines[i] = mk_line(60 + pass, base + i);
    foreach (masks[i]) make_coarse(lines[i], masks[i], (i + pass) % 8);
    owner = 17 + pass;
    run_cmd(owner, OP_READ_UNIQUE, lines[6]);
    run_store(owner, lines[6]);
    settle(5);

    foreach (masks[i]) watch_line(lines[i]);
    net_extra[OP_SNP_RESP] = 120;
    started = cycle;
    first   = lines[0];
    last    = lines[7];
    follower = -1;
    if (pass == 0) begin
      walk_start(WALK_CMD_RANGE, first, last);
      wait_first_snoop(lines[0], 20000);
      follower = 42;
      send_cmd(follower, OP_READ_UNIQUE, lines[0]);
    end else begin
      walk_start(WALK_CMD_SWEEP, 0, 0);
    end
    walk_finish(400000, status);
    net_extra[OP_SNP_RESP] = 0;
    settle(5);

    foreach (masks[i]) begin
      expect_group_snoops(lines[i], masks[i], pass == 0 ? "range walk recall" : "sweep recall");
      expect_commit_i(lines[i], started, pass == 0 ? "range walk recall" : "sweep recall");
      expect_uncached(lines[i], i == 0 ? follower : -1, "after the walk");
    end
    expect_uncached(lines[6], -1, "after the walk");
    if (follower >= 0) run_cmd(follower, OP_WRITE_BACK, lines[0]);
    foreach (masks[i]) inv_sent.delete(lines[i]);
  end
  log_on = 1'b0;
  log_faults_end();
  finish_test();
endtask
