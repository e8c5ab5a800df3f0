// ============================================================================
// hk_tb_tests_stash.svh  I/O stash tests of tb_top
// ============================================================================

localparam int STASH_ACCEPT = 0;
localparam int STASH_DECLINE = 1;
localparam int STASH_DROP = 2;

// Cycles a test waits for an answer, and the quiet time after the B of a
// dropped stash in which no StashData may appear
localparam int STASH_ANSWER_LIMIT = 4000;
localparam int STASH_QUIET = 300;

// ---- Port watch ------------------------------------------------------------------
// Every StashData (checked field by field), every StashAck taken at the inbound
// port, every AW handshake with its stash request, and the value of every
// full-line write assembled from its W beats
typedef struct {
  int         cycle;
  longint     line;
  int         dst;
  int         htid;
  line_data_t value;
} stash_data_t;

typedef struct {
  int     cycle;
  longint line;
  int     src;
  int     htid;
  int     state;
} stash_ack_t;

typedef struct {
  int     cycle;
  longint line;
  int     id;
  bit     stash;
  int     target;
  bit     full;
} stash_aw_t;

typedef struct {
  longint     line;
  bit         full;
  int         beat;
  line_data_t value;
} stash_w_t;

stash_data_t stash_datas  [$];
stash_ack_t  stash_strays [$];
stash_ack_t  stray_seen   [$];
stash_data_t stash_open   [longint];
stash_ack_t  stash_acks   [$];
stash_aw_t   stash_aws    [$];
stash_w_t    stash_w_q    [$];
line_data_t  stash_written[longint];
bit [63:0]   stash_snooped[longint];
int          stash_snoop_op[longint];
int          stash_comp_htid[longint];

function automatic string stash_header_fault(flit_hdr_t h);
  if (h.state != ST_E) return $sformatf("state %0d", h.state);
  if (h.poison) return "poison set";
  if (h.addr[LINE_OFS_W-1:0] != '0) return "address not line aligned";
  if (h.txn != '0 || h.fwd_id != '0 || h.fwd_txn != '0 || h.src != '0)
    return "txn, fwd_id, fwd_txn or src not zero";
  if (h.atom_op != ATOM_ADD || h.credit || h.err) return "atom_op, credit or err not zero";
  return "";
endfunction

function automatic void stash_watch_out(flit_hdr_t h, beat_t data);
  longint line;
  string  fault;
  line = longint'(addr_line(h.addr));
  if (h.opcode == OP_SNP_INV || h.opcode == OP_SNP_FWD_SHARED || h.opcode == OP_SNP_FWD_UNIQUE ||
      h.opcode == OP_SNP_COPY) begin
    if (!stash_snooped.exists(line)) stash_snooped[line] = '0;
    stash_snooped[line][int'(h.dst)] = 1'b1;
    stash_snoop_op[line] = int'(h.opcode);
  end
  if (h.opcode == OP_COMP_DATA && h.beat == 1'b0) stash_comp_htid[line] = int'(h.htid);
  if (h.opcode != OP_STASH_DATA) return;
  fault = stash_header_fault(h);
  if (fault != "") tb_error($sformatf("StashData on line %0h to agent %0d: %s", line, h.dst, fault));
  if (h.beat == 1'b0) begin
    if (stash_open.exists(line))
      tb_error($sformatf("StashData beat 0 on line %0h before beat 1 of the last one", line));
    stash_open[line].cycle = cycle;
    stash_open[line].line  = line;
    stash_open[line].dst   = int'(h.dst);
    stash_open[line].htid  = int'(h.htid);
    stash_open[line].value = '0;
    stash_open[line].value[DATA_W-1:0] = data;
  end else if (!stash_open.exists(line)) begin
    tb_error($sformatf("StashData beat 1 on line %0h without beat 0", line));
  end else begin
    if (int'(h.dst) != stash_open[line].dst || int'(h.htid) != stash_open[line].htid)
      tb_error($sformatf("StashData beats on line %0h differ in dst or htid", line));
    stash_open[line].value[DATA_W+:DATA_W] = data;
    stash_datas.push_back(stash_open[line]);
    stash_open.delete(line);
  end
endfunction

// A StashAck that the test sent as a stray is kept apart, so the answer
// lists hold only the agents' own
function automatic void stash_watch_in(flit_hdr_t h);
  stash_ack_t a;
  if (h.opcode != OP_STASH_ACK) return;
  a = '{cycle: cycle, line: longint'(addr_line(h.addr)), src: int'(h.src), htid: int'(h.htid),
        state: int'(h.state)};
  foreach (stash_strays[i]) begin
    if (stash_strays[i].line == a.line && stash_strays[i].src == a.src &&
        stash_strays[i].htid == a.htid && stash_strays[i].state == a.state) begin
      stash_strays.delete(i);
      stray_seen.push_back(a);
      return;
    end
  end
  stash_acks.push_back(a);
endfunction

always @(posedge clk) begin
  if (rst_n) begin
    if (lnk_out_valid) stash_watch_out(flit_hdr_t'(lnk_out_hdr), lnk_out_data);
    if (lnk_in_valid && lnk_in_ch == CH_RSP) stash_watch_in(flit_hdr_t'(lnk_in_hdr));
    if (io_awvalid && io_awready) begin
      bit full;
      full = io_awlen == 8'd1 && io_awsize == 3'd5 && io_awburst == 2'(IO_INCR) &&
          io_awaddr[LINE_OFS_W-1:0] == '0;
      stash_aws.push_back('{cycle: cycle, line: longint'(addr_line(io_awaddr)), id: int'(io_awid),
                            stash: io_awuser.valid, target: int'(io_awuser.target), full: full});
      stash_w_q.push_back('{line: longint'(addr_line(io_awaddr)), full: full, beat: 0, value: '0});
    end
    if (io_wvalid && io_wready && stash_w_q.size() > 0) begin
      if (stash_w_q[0].beat < BEATS) stash_w_q[0].value[stash_w_q[0].beat*DATA_W+:DATA_W] = io_wdata;
      stash_w_q[0].beat++;
      if (io_wlast) begin
        if (stash_w_q[0].full) stash_written[stash_w_q[0].line] = stash_w_q[0].value;
        void'(stash_w_q.pop_front());
      end
    end
  end else begin
    stash_open.delete();
    stash_w_q.delete();
  end
end

// ---- Lookups in the watch ------------------------------------------------------------
function automatic int stash_data_count(longint line, int after);
  int found;
  found = 0;
  foreach (stash_datas[i]) if (stash_datas[i].line == line && stash_datas[i].cycle >= after) found++;
  return found;
endfunction

function automatic int stash_data_index(longint line, int after);
  foreach (stash_datas[i]) if (stash_datas[i].line == line && stash_datas[i].cycle >= after) return i;
  return -1;
endfunction

function automatic int stash_ack_index(longint line, int after);
  foreach (stash_acks[i]) if (stash_acks[i].line == line && stash_acks[i].cycle >= after) return i;
  return -1;
endfunction

function automatic int stash_aw_index(longint line, int after);
  foreach (stash_aws[i]) if (stash_aws[i].line == line && stash_aws[i].cycle >= after) return i;
  return -1;
endfunction

// Commits of a line from a cycle on, as indices of commit_log
function automatic void stash_commits(longint line, int after, ref int found[$]);
  found.delete();
  foreach (commit_log[i]) if (commit_log[i].line == line && commit_log[i].cycle >= after) found.push_back(i);
endfunction

function automatic void stash_watch_clear();
  stash_datas.delete();
  stash_acks.delete();
  stash_strays.delete();
  stray_seen.delete();
  stash_aws.delete();
  stash_written.delete();
  stash_snooped.delete();
  stash_snoop_op.delete();
  stash_comp_htid.delete();
endfunction

// ---- Registers ----------------------------------------------------------------------
int stash_base_accepted;
int stash_base_declined;
int stash_base_dropped;
int stash_want_accepted;
int stash_want_declined;
int stash_want_dropped;
int stash_base_acc_sent;
int stash_base_dec_sent;

task automatic stash_counts_base();
  stash_counts(stash_base_accepted, stash_base_declined, stash_base_dropped);
  stash_want_accepted = 0;
  stash_want_declined = 0;
  stash_want_dropped  = 0;
  stash_base_acc_sent = stash_acc_sent;
  stash_base_dec_sent = stash_dec_sent;
endtask

task automatic stash_counts_check(string what);
  int accepted;
  int declined;
  int dropped;
  stash_counts(accepted, declined, dropped);
  $display("tb_top: %s: stash counts accepted %0d, declined %0d, dropped %0d", what,
           accepted - stash_base_accepted, declined - stash_base_declined,
           dropped - stash_base_dropped);
  if (accepted - stash_base_accepted != stash_want_accepted ||
      declined - stash_base_declined != stash_want_declined ||
      dropped - stash_base_dropped != stash_want_dropped)
    fail($sformatf(
         "%s: STASH_ACCEPTED, DECLINED and DROPPED rose by %0d, %0d and %0d, expected %0d, %0d and %0d",
         what,
         accepted - stash_base_accepted,
         declined - stash_base_declined,
         dropped - stash_base_dropped,
         stash_want_accepted,
         stash_want_declined,
         stash_want_dropped
         ));
endtask

// Every StashData was answered once by its target, and the agents sent as
// many acceptances and refusals as the home took
task automatic stash_answers_check(string what);
  int accepts;
  int declines;
  accepts  = 0;
  declines = 0;
  foreach (stash_acks[i]) begin
    if (stash_acks[i].state == int'(ST_E)) accepts++;
    else declines++;
  end
  if (stash_acc_sent - stash_base_acc_sent != accepts ||
      stash_dec_sent - stash_base_dec_sent != declines)
    fail($sformatf("%s: agents sent %0d acceptances and %0d refusals, the home took %0d and %0d",
                   what, stash_acc_sent - stash_base_acc_sent,
                   stash_dec_sent - stash_base_dec_sent, accepts, declines));
  if (accepts + declines != stash_datas.size())
    fail($sformatf("%s: %0d StashAcks for %0d StashData", what, accepts + declines,
                   stash_datas.size()));
endtask

// ---- Setup and outcome checks ----------------------------------------------------------------
task automatic stash_start();
  start();
  stash_watch_clear();
  commit_log.delete();
  log_on = 1'b1;
  stash_enable(1'b1);
  stash_counts_base();
endtask

task automatic stash_finish();
  wait_idle();
  stash_counts_check("at the end");
  stash_answers_check("at the end");
  finish_test();
endtask

// The AW of the write at or after a cycle carried the stash request
task automatic stash_aw_check(longint line, int after, bit stash, int target, string what);
  int k;
  k = stash_aw_index(line, after);
  if (k < 0) fail($sformatf("%s: no AW for line %0h", what, line));
  if (stash_aws[k].stash != stash || (stash && stash_aws[k].target != target))
    fail($sformatf("%s: AWUSER of the write to line %0h asked %0d for agent %0d, expected %0d for %0d",
                   what, line, stash_aws[k].stash, stash_aws[k].target, stash, target));
endtask

task automatic stash_wait_ack(longint line, int after, string what, output int k);
  int started;
  started = cycle;
  k = stash_ack_index(line, after);
  while (k < 0) begin
    @(negedge clk);
    if (cycle - started > STASH_ANSWER_LIMIT)
      fail($sformatf("%s: no StashAck for line %0h within %0d cycles", what, line,
                     STASH_ANSWER_LIMIT));
    k = stash_ack_index(line, after);
  end
endtask

// Waits for the commit of a line after a cycle, -1 when none came in time
task automatic stash_wait_commit(longint line, int after, int limit, output int index);
  int found[$];
  int started;
  started = cycle;
  stash_commits(line, after, found);
  while (found.size() == 0 && cycle - started < limit) begin
    @(negedge clk);
    stash_commits(line, after, found);
  end
  index = found.size() > 0 ? found[0] : -1;
endtask

// One stashing write from its issue at cycle after: B with its response, then
// the outcome at the ports and in the commits. An accepted stash leaves the
// target in E with the StashData value (the written line for a full-line
// write), a declined one commits E for the target and then I, and a dropped
// one sends no StashData.
task automatic stash_expect(int seq_value, longint line, int target, int outcome, int resp,
                            int after, string what);
  int k;
  int d;
  int found[$];
  io_expect(seq_value, resp, what);
  stash_aw_check(line, after, 1'b1, target, what);
  if (outcome == STASH_DROP) begin
    repeat (STASH_QUIET) @(negedge clk);
    if (stash_data_count(line, after) != 0)
      fail($sformatf("%s: StashData sent for line %0h, expected the stash dropped", what, line));
    stash_want_dropped++;
    return;
  end

  stash_wait_ack(line, after, what, k);
  d = stash_data_index(line, after);
  if (d < 0 || stash_data_count(line, after) != 1)
    fail($sformatf("%s: %0d StashData for line %0h", what, stash_data_count(line, after), line));
  if (stash_datas[d].dst != target)
    fail($sformatf("%s: StashData for line %0h went to agent %0d, expected %0d", what, line,
                   stash_datas[d].dst, target));
  if (stash_acks[k].src != target || stash_acks[k].htid != stash_datas[d].htid)
    fail($sformatf("%s: StashAck from agent %0d with htid %0d, StashData to %0d with htid %0d",
                   what, stash_acks[k].src, stash_acks[k].htid, target, stash_datas[d].htid));
  if (stash_written.exists(line) && stash_aws[stash_aw_index(line, after)].full &&
      stash_datas[d].value != stash_written[line])
    fail($sformatf("%s: StashData for line %0h is not the written line", what, line));

  stash_commits(line, after, found);
  if (found.size() == 0 || commit_log[found[0]].state != int'(DIR_E) ||
      commit_log[found[0]].owner != target)
    fail($sformatf("%s: the write to line %0h did not commit E for agent %0d", what, line, target));

  if (outcome == STASH_ACCEPT) begin
    if (stash_acks[k].state != int'(ST_E))
      fail($sformatf("%s: agent %0d declined the stash of line %0h", what, target, line));
    if (agents[target].state_of(line) != ST_E || agents[target].cache[line].data != stash_datas[d].value)
      fail($sformatf("%s: agent %0d holds line %0h in %s, expected E with the StashData", what,
                     target, line, agents[target].state_of(line).name()));
    stash_want_accepted++;
  end else begin
    int release_commit;
    if (stash_acks[k].state == int'(ST_E))
      fail($sformatf("%s: agent %0d accepted the stash of line %0h, expected a refusal", what,
                     target, line));
    // Second commit of the transaction, from its release pass
    stash_wait_commit(line, stash_acks[k].cycle, 1000, release_commit);
    if (release_commit < 0 || commit_log[release_commit].state != int'(DIR_I))
      fail($sformatf("%s: no release commit of I for line %0h after the refusal", what, line));
    stash_commits(line, after, found);
    if (found.size() < 2 || found[1] != release_commit)
      fail($sformatf("%s: line %0h committed again between the stash and its release", what, line));
    stash_want_declined++;
  end
endtask

// A line written from the I/O port with a stash and followed to its outcome
task automatic stash_line(int id, longint line, int target, int outcome, string what);
  int mark;
  int s;
  mark = cycle;
  s    = u_io.write_line_stash(id, line, target);
  stash_expect(s, line, target, outcome, IO_OKAY, mark, what);
endtask

task automatic stash_part(int id, longint line, int offset, int bytes, int target, int outcome,
                          string what);
  int mark;
  int s;
  mark = cycle;
  s    = u_io.write_part_stash(id, line, offset, bytes, target);
  stash_expect(s, line, target, outcome, IO_OKAY, mark, what);
endtask

// A line of the set with a tag that no other test uses
function automatic longint stash_fresh(int tag, int set);
  return mk_line(6000 + tag, set);
endfunction

// ---- Accepted ------------------------------------------------------------------------------
// Misses in empty sets, full-line and partial, to targets across the agents
task automatic t_stash_miss_empty();
  net_delay_max = 6;
  need("io_full_writes");
  need("io_partial_writes");
  stash_start();
  for (int round = 0; round < 12; round++) begin
    longint line;
    int     target;
    line   = stash_fresh(round, (round * 173 + 11) % NUM_SETS);
    target = (round * 11 + 3) % NUM_AGENTS;
    if (round % 3 == 2) stash_part(round % 4, line, (round * 8) % 64, 8, target, STASH_ACCEPT, "partial miss");
    else stash_line(round % 4, line, target, STASH_ACCEPT, "full-line miss");
    expect_uncached(line, target, "after a stash on a miss");
    // The stashed copy is clean and usable: a store, then a read elsewhere
    if (round % 2 == 0) run_store(target, line);
    run_cmd((target + 1) % NUM_AGENTS, OP_READ_SHARED, line);
  end
  stash_finish();
endtask

// Misses in full sets with every line idle: the victim is recalled with a
// free recall tracker. Rounds alternate between a set with one S entry, the
// preferred victim, and a set of E entries with a dirty one.
task automatic t_stash_miss_victim();
  longint lines[WAYS];
  net_delay_max = 4;
  need("victims");
  stash_start();
  for (int round = 0; round < 6; round++) begin
    int     set;
    longint line;
    int     target;
    int     found[$];
    int     mark;
    int     s;
    set    = 400 + round * 37;
    target = 20 + round % 8;
    line   = stash_fresh(100 + round, set);
    if (round % 2 == 0) begin
      fill_set(set, 300 + round * 16, round % WAYS, lines);
    end else begin
      foreach (lines[i]) begin
        lines[i] = mk_line(300 + round * 16 + i, set);
        send_cmd(i, OP_READ_UNIQUE, lines[i]);
      end
      wait_idle();
      run_store(round % WAYS, lines[round % WAYS]);
    end
    settle(5);
    mark = cycle;
    if (round % 3 == 1) s = u_io.write_part_stash(1, line, 16, 16, target);
    else s = u_io.write_line_stash(1, line, target);
    stash_expect(s, line, target, STASH_ACCEPT, IO_OKAY, mark, "miss in a full set");
    stash_commits(line, mark, found);
    if (!commit_log[found[0]].victim)
      fail($sformatf("round %0d: the stash of line %0h took no victim", round, line));
    if (round % 2 == 0 && commit_log[found[0]].victim_line != lines[round % WAYS])
      fail($sformatf("round %0d: victim %0h, expected the S line %0h", round,
                     commit_log[found[0]].victim_line, lines[round % WAYS]));
    wait_idle();
    expect_uncached(commit_log[found[0]].victim_line, -1, "after the victim recall");
    run_cmd(target, OP_WRITE_BACK, line);
  end
  stash_finish();
endtask

// Hits in S: the target among the sharers, then not. Every sharer, the
// target included, is invalidated before the StashData.
task automatic t_stash_hit_shared();
  net_delay_max = 8;
  need("io_write_invalidations");
  stash_start();
  for (int round = 0; round < 8; round++) begin
    longint line;
    int     target;
    int     sharers;
    int     mark;
    line    = stash_fresh(200 + round, (round * 59 + 7) % NUM_SETS);
    sharers = 2 + round % 4;
    for (int k = 0; k < sharers; k++) run_cmd(4 + round + k, OP_READ_SHARED, line);
    target = round % 2 == 0 ? 4 + round + round % sharers : 24 + round % 8;
    watch_line(line);
    mark = cycle;
    if (round % 4 == 3) stash_part(2, line, 40, 4, target, STASH_ACCEPT, "partial hit in S");
    else stash_line(2, line, target, STASH_ACCEPT, "full-line hit in S");
    for (int k = 0; k < sharers; k++)
      if (!inv_sent[line][4+round+k])
        fail($sformatf("round %0d: sharer %0d of line %0h got no SnpInv", round, 4 + round + k, line));
    if (stash_datas[stash_data_index(line, mark)].cycle <= ack_last[line])
      fail($sformatf("round %0d: StashData before the last invalidation ack", round));
    expect_uncached(line, target, "after a stash on an S line");
    run_cmd(0, OP_READ_UNIQUE, line);
  end
  stash_finish();
endtask

// Hits in E with a dirty owner: a partial write merges over the owner's data
// and the merged line is stashed at another agent
task automatic t_stash_hit_dirty_partial();
  net_delay_max = 6;
  need("io_dirty_merges");
  stash_start();
  for (int round = 0; round < 8; round++) begin
    longint line;
    int     owner;
    int     target;
    line   = stash_fresh(300 + round, (round * 71 + 5) % NUM_SETS);
    owner  = round % 8;
    target = 16 + round % 8;
    run_cmd(owner, OP_READ_UNIQUE, line);
    run_store(owner, line);
    watch_line(line);
    stash_part(round % 3, line, (round * 12) % 56, 1 + round % 8, target, STASH_ACCEPT,
               "partial write over a dirty owner");
    if (!inv_sent[line][owner]) fail($sformatf("round %0d: the owner got no SnpInv", round));
    expect_uncached(line, target, "after a merged stash");
    run_cmd(owner, OP_READ_SHARED, line);
  end
  stash_finish();
endtask

// The target is already the owner, clean or dirty: it is invalidated like
// any holder and then takes the written line back in E
task automatic t_stash_owner_target();
  net_delay_max = 6;
  need("io_write_invalidations");
  stash_start();
  for (int round = 0; round < 8; round++) begin
    longint line;
    int     owner;
    line  = stash_fresh(400 + round, (round * 83 + 9) % NUM_SETS);
    owner = 3 + round;
    run_cmd(owner, OP_READ_UNIQUE, line);
    if (round % 2 == 0) run_store(owner, line);
    watch_line(line);
    if (round % 4 >= 2) stash_part(1, line, 8, 24, owner, STASH_ACCEPT, "partial write to the owner");
    else stash_line(1, line, owner, STASH_ACCEPT, "full-line write to the owner");
    if (!inv_sent[line][owner]) fail($sformatf("round %0d: the owning target got no SnpInv", round));
    run_store(owner, line);
    run_cmd(owner + 10, OP_READ_SHARED, line);
  end
  stash_finish();
endtask

// ---- Declined ------------------------------------------------------------------------------
// The target's own ReadShared or ReadUnique crosses the stash: StashData is
// slowed in the network, so the request is outstanding when it arrives, and
// the request waits at the home until the release pass.
task automatic t_stash_decline_request();
  net_delay_max = 4;
  stash_start();
  for (int round = 0; round < 8; round++) begin
    longint  line;
    int      target;
    int      mark;
    int      s;
    int      k;
    opcode_e op;
    line   = stash_fresh(500 + round, (round * 97 + 13) % NUM_SETS);
    target = 8 + round;
    op     = round % 2 == 0 ? OP_READ_SHARED : OP_READ_UNIQUE;
    if (round % 4 >= 2) run_cmd(2, OP_READ_SHARED, line);
    net_extra[OP_STASH_DATA] = 300;
    mark = cycle;
    s    = u_io.write_line_stash(3, line, target);
    io_wait(s);
    send_cmd(target, op, line);
    stash_expect(s, line, target, STASH_DECLINE, IO_OKAY, mark, "stash crossed by the target's request");
    net_extra[OP_STASH_DATA] = 0;
    stash_wait_ack(line, mark, "crossing", k);
    wait_agent(target);
    if (accepted_at(target, op, line, mark) < 0)
      fail($sformatf("round %0d: the target's request was never accepted", round));
    if (agents[target].state_of(line) != ST_E)
      fail($sformatf("round %0d: the target holds line %0h in %s after its own request", round,
                     line, agents[target].state_of(line).name()));
  end
  stash_finish();
endtask

// The target's Evict (clean E) or WriteBack (M) of the line is pending when the
// StashData arrives. The drop is slowed in the network so the stashing write
// commits first, and it completes as a stale drop after the release pass.
task automatic t_stash_decline_drop();
  net_delay_max = 4;
  need("evict_stale");
  need("writeback_stale");
  stash_start();
  for (int round = 0; round < 8; round++) begin
    longint  line;
    int      target;
    int      mark;
    int      s;
    opcode_e op;
    line   = stash_fresh(600 + round, (round * 101 + 17) % NUM_SETS);
    target = 12 + round;
    op     = round % 2 == 0 ? OP_EVICT : OP_WRITE_BACK;
    run_cmd(target, OP_READ_UNIQUE, line);
    if (op == OP_WRITE_BACK) run_store(target, line);
    net_extra[op] = 200;
    mark = cycle;
    s    = round % 4 >= 2 ? u_io.write_part_stash(2, line, 0, 32, target) :
                           u_io.write_line_stash(2, line, target);
    send_cmd(target, op, line);
    stash_expect(s, line, target, STASH_DECLINE, IO_OKAY, mark, "stash crossed by the target's drop");
    net_extra[op] = 0;
    wait_agent(target);
    if (agents[target].state_of(line) != ST_I)
      fail($sformatf("round %0d: the target still holds line %0h after its drop", round, line));
    run_cmd(target + 1, OP_READ_SHARED, line);
  end
  stash_finish();
endtask

// Agents decline at random and three always decline. Each refusal must
// commit twice, each acceptance once, and the counts must match the answers.
task automatic t_stash_decline_random();
  int declined;
  int accepted;
  net_delay_max       = 10;
  stash_decline_pct   = 40;
  stash_decline_force = 64'h0000_0000_0000_0124;
  stash_start();
  declined = 0;
  accepted = 0;
  for (int round = 0; round < 40; round++) begin
    longint line;
    int     target;
    int     mark;
    int     s;
    int     k;
    int     found[$];
    line   = stash_fresh(700 + round, (round * 43 + 21) % NUM_SETS);
    target = (round * 7 + 2) % NUM_AGENTS;
    mark   = cycle;
    s      = u_io.write_line_stash(round % 4, line, target);
    io_expect(s, IO_OKAY, "stash with random refusal");
    stash_wait_ack(line, mark, "random refusal", k);
    if (stash_acks[k].state == int'(ST_E)) begin
      if (stash_decline_force[target])
        fail($sformatf("agent %0d accepted although it always declines", target));
      accepted++;
      stash_want_accepted++;
      if (agents[target].state_of(line) != ST_E)
        fail($sformatf("agent %0d accepted line %0h but holds it in %s", target, line,
                       agents[target].state_of(line).name()));
    end else begin
      int release_commit;
      declined++;
      stash_want_declined++;
      stash_wait_commit(line, stash_acks[k].cycle, 1000, release_commit);
      if (release_commit < 0 || commit_log[release_commit].state != int'(DIR_I))
        fail($sformatf("line %0h: no release commit of I after the refusal", line));
      if (agents[target].state_of(line) != ST_I)
        fail($sformatf("agent %0d declined line %0h but holds it", target, line));
    end
    stash_commits(line, mark, found);
    if (found.size() != (stash_acks[k].state == int'(ST_E) ? 1 : 2))
      fail($sformatf("line %0h: %0d commits for one stash", line, found.size()));
  end
  $display("tb_top: stash_decline_random: %0d accepted, %0d declined", accepted, declined);
  if (accepted == 0 || declined == 0) fail("the refusals did not mix acceptances and refusals");
  stash_finish();
endtask

// ---- Dropped -------------------------------------------------------------------------------
// ENABLE clear drops every stash. The bit is sampled at the AW handshake, so
// a write accepted before an APB write that flips it keeps its decision. Such
// a write is held at its line's wait list by a ReadUnique whose CompAck is
// parked, and looks up only after the flip. CLEAR zeroes the counts.
task automatic t_stash_drop_disabled();
  longint held;
  int     mark;
  int     s;
  net_delay_max = 4;
  stash_start();

  stash_enable(1'b0);
  for (int round = 0; round < 4; round++) begin
    longint line;
    line = stash_fresh(800 + round, (round * 113 + 1) % NUM_SETS);
    if (round % 2 == 1) run_cmd(round, OP_READ_SHARED, line);
    if (round < 2) stash_line(1, line, 10 + round, STASH_DROP, "stash while disabled");
    else stash_part(1, line, 4, 4, 10 + round, STASH_DROP, "partial stash while disabled");
  end
  stash_counts_check("while disabled");

  // Accepted on AW while enabled, looked up after the clear: stashes
  for (int flip = 0; flip < 2; flip++) begin
    longint line;
    line = stash_fresh(810 + flip, 900 + flip);
    stash_enable(flip == 0);
    net_extra[OP_COMP_ACK] = MAX_DELAY;
    run_cmd(5, OP_READ_UNIQUE, line);
    if (park_flits(OP_COMP_ACK, 5) != 1) fail("no CompAck to park");
    net_extra[OP_COMP_ACK] = 0;
    mark = cycle;
    s    = u_io.write_line_stash(2, line, 6);
    while (stash_aw_index(line, mark) < 0) @(negedge clk);
    stash_enable(flip != 0);
    repeat (20) @(negedge clk);
    unpark_line(line);
    stash_expect(s, line, 6, flip == 0 ? STASH_ACCEPT : STASH_DROP, IO_OKAY, mark,
                 flip == 0 ? "stash accepted on AW before the clear" :
                             "stash dropped on AW before the set");
    run_cmd(5, OP_READ_SHARED, line);
  end
  stash_counts_check("after the flips");

  // CLEAR zeroes all three, and later outcomes count from zero
  stash_clear(1'b1);
  stash_base_accepted = 0;
  stash_base_declined = 0;
  stash_base_dropped  = 0;
  stash_want_accepted = 0;
  stash_want_declined = 0;
  stash_want_dropped  = 0;
  stash_counts_check("after CLEAR");
  held = stash_fresh(820, 910);
  stash_line(0, held, 7, STASH_ACCEPT, "stash after CLEAR");
  stash_finish();
endtask

// Every way of the set is held by a ReadUnique whose CompAck is parked, so
// a stashing miss finds no usable way and is dropped at its lookup. An
// ordinary write to another line of the set under the same hold gives the B
// latency the stashing write must not exceed.
localparam int STASH_B_SLACK = 4;

task automatic t_stash_drop_busy_ways();
  longint held[WAYS];
  int     set;
  net_delay_min = 0;
  net_delay_max = 0;
  mem_lat       = 30;
  stash_start();
  for (int round = 0; round < 3; round++) begin
    int plain_latency;
    int stash_latency;
    int mark;
    int s;
    int found[$];
    longint plain_line;
    longint line;
    set = 1000 + round * 53;
    net_extra[OP_COMP_ACK] = MAX_DELAY;
    foreach (held[i]) begin
      held[i] = stash_fresh(900 + round * 16 + i, set);
      send_cmd(1 + i, OP_READ_UNIQUE, held[i]);
    end
    foreach (held[i]) wait_agent(1 + i);
    foreach (held[i])
      if (park_flits(OP_COMP_ACK, 1 + i) != 1) fail($sformatf("no CompAck of agent %0d to park", 1 + i));
    net_extra[OP_COMP_ACK] = 0;
    settle(4);

    plain_line = stash_fresh(950 + round * 2, set);
    line       = stash_fresh(951 + round * 2, set);
    mark       = cycle;
    s          = round == 1 ? u_io.write_part(3, plain_line, 8, 8) : u_io.write_line(3, plain_line);
    io_expect(s, IO_OKAY, "ordinary write into a held set");
    plain_latency = u_io.done_at[s] - mark;
    settle(4);
    mark = cycle;
    s    = round == 1 ? u_io.write_part_stash(3, line, 8, 8, 25) : u_io.write_line_stash(3, line, 25);
    stash_expect(s, line, 25, STASH_DROP, IO_OKAY, mark, "stash into a held set");
    stash_latency = u_io.done_at[s] - mark;
    stash_commits(line, mark, found);
    if (found.size() != 0) fail($sformatf("round %0d: the dropped stash committed line %0h", round, line));
    $display("tb_top: stash_drop_busy_ways round %0d: B after %0d cycles, %0d without the stash",
             round, stash_latency, plain_latency);
    if (stash_latency > plain_latency + STASH_B_SLACK)
      fail($sformatf("round %0d: the dropped stash's B took %0d cycles, the ordinary write's %0d",
                     round, stash_latency, plain_latency));
    unpark_all();
    wait_idle();
    run_cmd(26, OP_READ_SHARED, line);
  end
  stash_finish();
endtask

// ---- Held and claimed sets -------------------------------------------------------------
// Every way of the set holds a line of a ReadUnique whose CompAck is parked
task automatic stash_hold_set(int set, int tag, int first_agent, ref longint held[WAYS]);
  net_extra[OP_COMP_ACK] = MAX_DELAY;
  foreach (held[i]) begin
    held[i] = stash_fresh(tag + i, set);
    send_cmd(first_agent + i, OP_READ_UNIQUE, held[i]);
  end
  foreach (held[i]) wait_agent(first_agent + i);
  foreach (held[i])
    if (park_flits(OP_COMP_ACK, first_agent + i) != 1)
      fail($sformatf("no CompAck of agent %0d to park", first_agent + i));
  net_extra[OP_COMP_ACK] = 0;
  settle(4);
endtask

// Every way of the set is held as above, and twelve ReadShared misses then
// claim one held way each. A stashing miss finds no way it may use or claim
// and is dropped at its lookup, with its B as soon as an ordinary write's.
// The claims are spaced because a pass without a ticket is refused in the
// cycle after a request and a recall were allocated together. Once the
// CompAcks go, each held line must be recalled from its holder and no
// claimer's line snooped, which shows that every miss had claimed a held way.
localparam int CLAIM_HOLDER = 1;
localparam int CLAIM_MISS = CLAIM_HOLDER + WAYS;
localparam int CLAIM_TARGET = CLAIM_MISS + WAYS;
localparam int CLAIM_GAP = 40;
localparam int CLAIM_ROUNDS = 2;

task automatic t_stash_drop_claimed();
  longint held  [WAYS];
  longint claims[WAYS];
  net_delay_min = 0;
  net_delay_max = 0;
  mem_lat       = 30;
  need("victims");
  stash_start();
  for (int round = 0; round < CLAIM_ROUNDS; round++) begin
    int     set;
    int     tag;
    int     retries;
    int     takes;
    int     claim_mark;
    int     plain_latency;
    int     stash_latency;
    int     mark;
    int     s;
    int     found[$];
    longint plain_line;
    longint line;
    set = 1200 + round * 41;
    tag = 1500 + round * 32;
    stash_hold_set(set, tag, CLAIM_HOLDER, held);

    // Claims
    retries    = total_retries();
    takes      = ticket_takes;
    claim_mark = cycle;
    foreach (claims[k]) begin
      claims[k] = stash_fresh(tag + WAYS + k, set);
      watch_line(held[k]);
      watch_line(claims[k]);
      send_cmd(CLAIM_MISS + k, OP_READ_SHARED, claims[k]);
      repeat (CLAIM_GAP) @(negedge clk);
    end
    repeat (100) @(negedge clk);
    foreach (claims[k]) begin
      if (accepted_at(CLAIM_MISS + k, OP_READ_SHARED, claims[k], claim_mark) < 0)
        fail($sformatf("round %0d: the miss of agent %0d was not accepted", round, CLAIM_MISS + k));
      if (agents[CLAIM_MISS + k].idle())
        fail($sformatf("round %0d: the miss of agent %0d ended while every way was held", round,
                       CLAIM_MISS + k));
    end
    if (total_retries() != retries) fail($sformatf("round %0d: a miss was retried", round));
    if (ticket_takes != takes)
      fail($sformatf("round %0d: %0d misses waited for a recall tracker instead of claiming", round,
                     ticket_takes - takes));

    // Ordinary write, then the stash
    plain_line = stash_fresh(tag + 2 * WAYS, set);
    line       = stash_fresh(tag + 2 * WAYS + 1, set);
    mark       = cycle;
    s          = round == 1 ? u_io.write_part(3, plain_line, 16, 8) :
                              u_io.write_line(3, plain_line);
    io_expect(s, IO_OKAY, "ordinary write into a claimed set");
    plain_latency = u_io.done_at[s] - mark;
    repeat (4) @(negedge clk);
    mark = cycle;
    s = round == 1 ? u_io.write_part_stash(3, line, 16, 8, CLAIM_TARGET) :
                     u_io.write_line_stash(3, line, CLAIM_TARGET);
    stash_expect(s, line, CLAIM_TARGET, STASH_DROP, IO_OKAY, mark, "stash into a claimed set");
    stash_latency = u_io.done_at[s] - mark;
    stash_commits(line, mark, found);
    if (found.size() != 0)
      fail($sformatf("round %0d: the dropped stash committed line %0h", round, line));
    $display("tb_top: stash_drop_claimed round %0d: B after %0d cycles, %0d without the stash",
             round, stash_latency, plain_latency);
    if (stash_latency > plain_latency + STASH_B_SLACK)
      fail($sformatf("round %0d: the dropped stash's B took %0d cycles, the ordinary write's %0d",
                     round, stash_latency, plain_latency));
    foreach (claims[k])
      if (agents[CLAIM_MISS + k].idle())
        fail($sformatf("round %0d: the miss of agent %0d ended before the holds", round,
                       CLAIM_MISS + k));

    // Holds end: one recall per held line, none of a claimed line
    unpark_all();
    wait_idle();
    foreach (held[k]) begin
      if (inv_count[held[k]] != 1 || !inv_sent[held[k]][CLAIM_HOLDER+k])
        fail($sformatf("round %0d: held line %0h got %0d SnpInv, expected one to agent %0d", round,
                       held[k], inv_count[held[k]], CLAIM_HOLDER + k));
      if (inv_count[claims[k]] != 0)
        fail($sformatf("round %0d: claimed line %0h was snooped", round, claims[k]));
      if (agents[CLAIM_HOLDER + k].state_of(held[k]) != ST_I)
        fail($sformatf("round %0d: agent %0d still holds line %0h", round, CLAIM_HOLDER + k,
                       held[k]));
    end

    // The written line reads back
    run_cmd(CLAIM_TARGET + 1, OP_READ_SHARED, line);
  end
  stash_finish();
endtask

// Two stashes dropped in one cycle, one at an AW handshake and one at another
// write's lookup. Write B misses in a set whose ways are all held and is
// dropped at its lookup. Write A, a one-beat burst to a line of another
// slice, is answered SLVERR and dropped at its AW handshake. The lookup is
// not seen at the ports, but it lies between B's AW and B handshakes, so A's
// AW is swept over every cycle of that window and a margin on either side.
// STASH_DROPPED must count both drops of every round.
localparam int BOTH_HOLDER = 1;
localparam int BOTH_TARGET = 20;
localparam int BOTH_MARGIN = 4;
localparam int BOTH_LIMIT = 200;

task automatic stash_drop_pair(int round, longint line, int offset, output int aw_offset,
                               output int window);
  longint other;
  int     mark;
  int     seq_b;
  int     seq_a;
  int     b_aw;
  int     a_aw;
  other = stash_fresh(3000 + round, 3) ^ 64'h1;
  mark  = cycle;
  if (offset < 0) begin
    seq_a = u_io.write_part_stash(6, other, 0, 8, BOTH_TARGET);
    repeat (-offset) @(negedge clk);
    seq_b = u_io.write_line_stash(5, line, BOTH_TARGET);
  end else begin
    seq_b = u_io.write_line_stash(5, line, BOTH_TARGET);
    repeat (offset) @(negedge clk);
    seq_a = u_io.write_part_stash(6, other, 0, 8, BOTH_TARGET);
  end
  io_expect(seq_b, IO_OKAY, "stash dropped at its lookup");
  io_expect(seq_a, IO_SLVERR, "stash dropped at its AW handshake");
  stash_want_dropped += 2;
  b_aw = stash_aws[stash_aw_index(line, mark)].cycle;
  a_aw = stash_aws[stash_aw_index(other, mark)].cycle;
  aw_offset = a_aw - b_aw;
  window    = u_io.done_at[seq_b] - b_aw;
endtask

task automatic t_stash_drop_both();
  longint held[WAYS];
  bit     covered[int];
  int     window;
  int     widest;
  int     aw_offset;
  int     round;
  int     mark;
  net_delay_min = 0;
  net_delay_max = 0;
  mem_lat       = 30;
  need("io_refused_bursts");
  stash_start();
  stash_hold_set(1300, 1600, BOTH_HOLDER, held);
  mark = cycle;

  // B alone gives the first window, and the sweep grows with the widest seen
  round = 0;
  stash_line(5, stash_fresh(1620, 1300), BOTH_TARGET, STASH_DROP, "stash into a held set");
  widest = u_io.done_at[u_io.next_seq - 1] - stash_aws[stash_aws.size() - 1].cycle;
  for (int offset = -BOTH_MARGIN; offset <= widest + BOTH_MARGIN; offset++) begin
    stash_drop_pair(round, stash_fresh(1621 + round, 1300), offset, aw_offset, window);
    covered[aw_offset] = 1'b1;
    if (window > widest) widest = window;
    if (verbose >= 1)
      $display("tb_top: stash_drop_both offset %0d: A's AW %0d cycles after B's, B after %0d",
               offset, aw_offset, window);
    if (++round > BOTH_LIMIT) fail("the sweep did not settle on a window");
  end

  // Two AW handshakes never share a cycle
  for (int offset = -BOTH_MARGIN; offset <= widest + BOTH_MARGIN; offset++)
    if (offset != 0 && !covered.exists(offset))
      fail($sformatf("no round put A's AW %0d cycles after B's, within B's window of %0d", offset,
                     widest));
  $display("tb_top: stash_drop_both: %0d rounds over A's AW from %0d to %0d cycles after B's",
           round, -BOTH_MARGIN, widest + BOTH_MARGIN);
  if (stash_datas.size() != 0) fail("StashData sent for a dropped stash");
  foreach (commit_log[i])
    if (int'(line_set(line_t'(commit_log[i].line))) == 1300 && commit_log[i].cycle >= mark)
      fail($sformatf("line %0h of the held set committed", commit_log[i].line));
  stash_counts_check("after the sweep");
  unpark_all();
  stash_finish();
endtask

// A set of eleven idle E lines and one S line V, the preferred victim. The
// stashing write misses in the set while an Evict of V from one of its
// sharers is sent at swept offsets, so that in some round the Evict is
// allocated in the cycle in which the stash's recall tracker is, and the CAM
// search on V hits. A request would replay there; the stash is dropped. In
// other rounds V is busy before the busy-way mask is read (an E victim) or
// recalled first (the Evict finds it gone, or is not sent when the recall's
// SnpInv reaches the sharer first), and the stash is accepted.
localparam int CAM_OFFSETS = 24;

// A snoop for the line to the agent on the link output, delivered at the
// next edge ahead of the agent's own step
function automatic bit snoop_on_link(int agent, longint line);
  flit_hdr_t h;
  if (!lnk_out_valid || lnk_out_ch != CH_SNP) return 1'b0;
  h = flit_hdr_t'(lnk_out_hdr);
  return int'(h.dst) == agent && longint'(addr_line(h.addr)) == line;
endfunction

task automatic t_stash_drop_cam();
  longint lines[WAYS];
  int     dropped;
  int     taken;
  net_delay_min = 0;
  net_delay_max = 0;
  mem_lat       = 30;
  need("victims");
  stash_start();
  dropped = 0;
  taken   = 0;
  for (int round = 0; round < 2 * CAM_OFFSETS; round++) begin
    int     set;
    int     mark;
    int     s;
    int     k;
    longint line;
    set  = 1100 + round * 17;
    line = stash_fresh(1000 + round, set);
    fill_set(set, 1100 + round * 16, 0, lines);
    settle(4);
    mark = cycle;
    s    = u_io.write_line_stash(round % 2, line, 20);
    repeat (round % CAM_OFFSETS) @(negedge clk);

    // An agent sends Evict only for a line it holds, and the recall may have
    // taken V already.
    if (agents[0].state_of(lines[0]) != ST_I && !snoop_on_link(0, lines[0]))
      send_cmd(0, OP_EVICT, lines[0]);
    io_expect(s, IO_OKAY, "stash racing an Evict of its victim");
    wait_idle();
    repeat (STASH_QUIET) @(negedge clk);
    k = stash_data_index(line, mark);
    if (k < 0) begin
      dropped++;
      stash_want_dropped++;
    end else begin
      int ack;
      taken++;
      ack = stash_ack_index(line, mark);
      if (ack < 0 || stash_acks[ack].state != int'(ST_E))
        fail($sformatf("round %0d: the stash of line %0h was not accepted", round, line));
      stash_want_accepted++;
      run_cmd(20, OP_EVICT, line);
    end
    $display("tb_top: stash_drop_cam offset %0d: stash %s", round % CAM_OFFSETS,
             k < 0 ? "dropped" : "accepted");
  end
  $display("tb_top: stash_drop_cam: %0d dropped, %0d accepted", dropped, taken);
  if (dropped == 0) fail("no round met the CAM hit on the victim line");
  if (taken == 0) fail("no round stashed, so the sweep did not span the window");
  stash_finish();
endtask

// ---- Recall trackers busy with tickets waiting ------------------------------------------------
// Review row 27. Built from the ports in four steps:
// 1. Set A holds twelve lines of one agent. Eight ReadUniques of new lines
//    take eight of them as victims, and the answers to their recall SnpInvs
//    are parked, so all eight reserved recall trackers stay busy.
// 2. A line of set A and two lines of set B are held by stale WriteBacks
//    whose WriteData is parked: the owner's WriteBack is held in the network
//    while an ordinary I/O write invalidates it and commits I, a new miss
//    refills the freed way, and the WriteBack then finds no entry. The lines
//    stay out of the filter and busy, and their sets full. A ReadShared waits
//    behind the line of set A, and a stashing and an ordinary I/O write wait
//    behind the lines of set B, each holding a general tracker.
// 3. Agents issue ReadUniques to lines of other sets, their CompAcks parked,
//    until one is retried: the general trackers are full and grants are owed.
// 4. The WriteData of set A goes: the ReadShared looks up, misses in a full
//    set, finds no recall tracker it may take and takes a ticket. Then each
//    write's WriteData goes, and each write misses in set B with a ticket
//    waiting. The stash must be dropped, and its B must follow as soon as the
//    ordinary write's did.
localparam int TICKET_SHARER = 0;
localparam int TICKET_HOLDER = 1;
localparam int TICKET_WAITER = 10;
localparam int TICKET_REFILL = 11;
localparam int TICKET_FILLER = 12;
localparam int TICKET_FILLERS = 12;
localparam int TICKET_OWNER = 24;
localparam int TICKET_LIMIT = 6000;

int ticket_recall_htid[longint];

always @(posedge clk) begin
  if (rst_n && lnk_out_valid) begin
    flit_hdr_t h;
    h = flit_hdr_t'(lnk_out_hdr);
    if (h.opcode == OP_SNP_INV && int'(h.dst) == TICKET_SHARER)
      ticket_recall_htid[longint'(addr_line(h.addr))] = int'(h.htid);
  end
end

task automatic ticket_park(opcode_e op, int agent, string what);
  int waited;
  waited = 0;
  while (park_flits(op, agent) == 0) begin
    @(negedge clk);
    if (++waited > TICKET_LIMIT) fail($sformatf("no %s to park", what));
  end
  // The second beat of a data message may leave a cycle later
  repeat (2) @(negedge clk);
  void'(park_flits(op, agent));
endtask

// Leaves the line out of the filter and busy with a stale WriteBack of the
// owner whose WriteData is parked. The owner already holds the line unique.
task automatic ticket_stale_hold(int owner, longint line, longint refill, int id);
  int s;
  net_extra[OP_WRITE_BACK] = MAX_DELAY;
  send_cmd(owner, OP_WRITE_BACK, line);
  ticket_park(OP_WRITE_BACK, owner, "WriteBack");
  net_extra[OP_WRITE_BACK] = 0;
  s = u_io.write_line(id, line);
  io_expect(s, IO_OKAY, "write invalidating a pending WriteBack");
  run_cmd(TICKET_REFILL, OP_READ_SHARED, refill);
  net_extra[OP_WRITE_DATA] = MAX_DELAY;
  unpark_line(line);
  ticket_park(OP_WRITE_DATA, owner, "stale WriteData");
  net_extra[OP_WRITE_DATA] = 0;
endtask

function automatic int ticket_reserved_busy();
  bit trackers[int];
  foreach (ticket_recall_htid[line])
  if (ticket_recall_htid[line] >= NUM_GEN_TRK) trackers[ticket_recall_htid[line]] = 1'b1;
  return trackers.num();
endfunction

function automatic void ticket_park_acks();
  for (int a = 0; a < TICKET_FILLERS; a++) void'(park_flits(OP_COMP_ACK, TICKET_FILLER + a));
endfunction

task automatic t_stash_drop_tickets();
  longint set_a [WAYS];
  longint set_b [WAYS];
  longint misses[NUM_RECALL_TRK];
  bit     stalled[longint];
  longint waiter;
  longint stash_target_line;
  longint plain_line;
  int     set_1;
  int     set_2;
  int     waited;
  int     filler_tag;
  int     stash_seq;
  int     plain_seq;
  int     stash_latency;
  int     plain_latency;
  int     mark;
  int     stash_mark;
  int     found[$];
  net_delay_min = 0;
  net_delay_max = 0;
  mem_lat       = 30;
  wd_idle       = 20000;
  set_1         = 1700;
  set_2         = 1750;
  need("victims");
  need("writeback_stale");
  stash_start();

  // Step 1: eight recalls stalled on the reserved trackers. The network
  // delivers a flit of zero delay in the cycle it is sent, so the answers
  // are held in it until they are parked.
  foreach (set_a[i]) set_a[i] = stash_fresh(1200 + i, set_1);
  foreach (set_a[i]) run_cmd(TICKET_SHARER, OP_READ_SHARED, set_a[i]);
  net_extra[OP_SNP_RESP]      = MAX_DELAY;
  net_extra[OP_SNP_RESP_DATA] = MAX_DELAY;
  foreach (misses[i]) begin
    misses[i] = stash_fresh(1220 + i, set_1);
    send_cmd(TICKET_HOLDER + i, OP_READ_UNIQUE, misses[i]);
  end
  waited = 0;
  while (stalled.num() < NUM_RECALL_TRK) begin
    @(negedge clk);
    void'(park_answers(set_1, stalled));
    if (++waited > TICKET_LIMIT) fail($sformatf("%0d recall answers parked", stalled.num()));
  end
  net_extra[OP_SNP_RESP]      = 0;
  net_extra[OP_SNP_RESP_DATA] = 0;
  foreach (misses[i]) wait_agent(TICKET_HOLDER + i);
  if (ticket_reserved_busy() != NUM_RECALL_TRK)
    fail($sformatf("%0d reserved recall trackers held by the stalled recalls", ticket_reserved_busy()));

  // Step 2: set B holds the two lines of the writes and ten others, then
  // the three lines are held by stale WriteBacks
  stash_target_line = stash_fresh(1240, set_2);
  plain_line        = stash_fresh(1241, set_2);
  run_cmd(TICKET_OWNER, OP_READ_UNIQUE, stash_target_line);
  run_cmd(TICKET_OWNER + 1, OP_READ_UNIQUE, plain_line);
  foreach (set_b[i]) begin
    set_b[i] = stash_fresh(1250 + i, set_2);
    if (i < WAYS - 2) send_cmd(TICKET_FILLER + i, OP_READ_UNIQUE, set_b[i]);
  end
  wait_idle();
  waiter = stash_fresh(1230, set_1);
  run_cmd(TICKET_OWNER + 2, OP_READ_UNIQUE, waiter);
  ticket_stale_hold(TICKET_OWNER + 2, waiter, stash_fresh(1231, set_1), 6);
  ticket_stale_hold(TICKET_OWNER, stash_target_line, stash_fresh(1260, set_2), 6);
  ticket_stale_hold(TICKET_OWNER + 1, plain_line, stash_fresh(1261, set_2), 6);
  send_cmd(TICKET_WAITER, OP_READ_SHARED, waiter);
  stash_mark = cycle;
  stash_seq  = u_io.write_line_stash(4, stash_target_line, 30);
  plain_seq = u_io.write_line(5, plain_line);
  repeat (60) @(negedge clk);
  if (u_io.done(stash_seq) || u_io.done(plain_seq) || agents[TICKET_WAITER].idle())
    fail("a write or the ReadShared did not wait behind its stale WriteBack");

  // Step 3: general trackers full, grants owed
  filler_tag = 0;
  net_extra[OP_COMP_ACK] = MAX_DELAY;
  waited = 0;
  while (total_retries() == 0) begin
    for (int a = 0; a < TICKET_FILLERS; a++) begin
      if (agents[TICKET_FILLER + a].reqs.size() + agents[TICKET_FILLER + a].cmd_q.size()
          >= MAX_AGENT_REQ)
        continue;
      send_cmd(TICKET_FILLER + a, OP_READ_UNIQUE,
               stash_fresh(2000 + filler_tag, (filler_tag * 7 + 3) % 1600));
      filler_tag++;
    end
    repeat (4) @(negedge clk);
    ticket_park_acks();
    if (++waited > TICKET_LIMIT) fail("the general trackers never filled");
  end
  repeat (50) @(negedge clk);
  ticket_park_acks();

  // Step 4: the ReadShared takes a ticket
  unpark_line(waiter);
  waited = 0;
  while (ticket_live == 0) begin
    @(negedge clk);
    ticket_park_acks();
    if (++waited > TICKET_LIMIT) fail("the ReadShared behind the stale WriteBack took no ticket");
  end
  repeat (50) @(negedge clk);
  ticket_park_acks();

  // The ordinary write, then the stashing one, each measured from the cycle
  // its stale WriteData was let go
  mark = cycle;
  unpark_line(plain_line);
  io_expect(plain_seq, IO_OKAY, "ordinary write with tickets waiting");
  plain_latency = u_io.done_at[plain_seq] - mark;
  repeat (50) @(negedge clk);
  ticket_park_acks();
  if (ticket_live == 0 || ticket_reserved_busy() != NUM_RECALL_TRK)
    fail("no ticket waiting or a reserved recall tracker free before the stashing write");
  mark = cycle;
  unpark_line(stash_target_line);
  stash_expect(stash_seq, stash_target_line, 30, STASH_DROP, IO_OKAY, stash_mark,
               "stash with the recall trackers busy and tickets waiting");
  stash_latency = u_io.done_at[stash_seq] - mark;
  if (ticket_live == 0) fail("the tickets ended before the stashing write's B");
  stash_commits(stash_target_line, mark, found);
  if (found.size() != 0) fail("the dropped stash committed its line");
  $display("tb_top: stash_drop_tickets: %0d tickets live, B after %0d cycles, %0d without the stash",
           ticket_live, stash_latency, plain_latency);
  if (stash_latency > plain_latency + STASH_B_SLACK)
    fail($sformatf("the dropped stash's B took %0d cycles, the ordinary write's %0d",
                   stash_latency, plain_latency));

  net_extra[OP_COMP_ACK] = 0;
  unpark_all();
  wait_idle();
  run_cmd(31, OP_READ_SHARED, stash_target_line);
  stash_finish();
endtask

// A fenced set refuses a stashing miss with SLVERR, and refused bursts (one
// leaving its line, one of another slice) never stash. A hit in the fenced
// set is served normally and stashes.
task automatic t_stash_drop_fenced();
  int     set;
  longint owned;
  longint line;
  int     mark;
  int     s;
  set   = 1500;
  owned = stash_fresh(1300, set);
  line  = stash_fresh(1301, set);
  net_delay_max = 4;
  need("io_fenced_misses");
  need("io_refused_bursts");
  stash_start();
  run_cmd(3, OP_READ_UNIQUE, owned);
  run_store(3, owned);
  settle(4);
  fence_empty_way(set, stash_fresh(1302, set));

  mark = cycle;
  s    = u_io.write_line_stash(1, line, 9);
  stash_expect(s, line, 9, STASH_DROP, IO_SLVERR, mark, "full-line stash missing in a fenced set");
  mark = cycle;
  s    = u_io.write_part_stash(1, line, 16, 8, 9);
  stash_expect(s, line, 9, STASH_DROP, IO_SLVERR, mark, "partial stash missing in a fenced set");
  if (agents[9].state_of(line) != ST_I) fail("the refused stash reached its target");
  stash_part(2, owned, 0, 16, 9, STASH_ACCEPT, "partial stash hitting in a fenced set");

  line = stash_fresh(1303, 1501);
  mark = cycle;
  s    = u_io.write_part_stash(1, line, 48, 32, 9);
  stash_expect(s, line, 9, STASH_DROP, IO_SLVERR, mark, "stash on a burst leaving its line");
  mark = cycle;
  s    = u_io.write_line_stash(1, line ^ 64'h1, 9);
  stash_expect(s, line ^ 64'h1, 9, STASH_DROP, IO_SLVERR, mark, "stash on another slice's line");
  stash_line(1, line, 9, STASH_ACCEPT, "stash after the refusals");
  stash_finish();
endtask

// A partial stashing write that merges into poisoned data: a memory read
// error, a poisoned line in memory and an owner's poisoned dirty copy. B is
// SLVERR, no StashData goes out, and the entry committed E for the target is
// written back to I by the release pass. A full-line write over poison clears
// it and stashes.
task automatic t_stash_drop_poison();
  net_delay_max = 4;
  need("io_poison_errors");
  stash_start();
  for (int round = 0; round < 6; round++) begin
    longint line;
    int     target;
    int     mark;
    int     s;
    int     release_commit;
    int     found[$];
    line   = stash_fresh(1400 + round, (round * 131 + 19) % NUM_SETS);
    target = 14 + round;
    case (round % 3)
      0: mem_err_line[line] = MEM_ERR_SLVERR;
      1: begin
        mem_err_line[line] = MEM_ERR_POISON;
        send_atomic(4, line, ATOM_ADD, 0, 128'd1);
        wait_agent(4);
        settle(400);
        mem_err_line.delete(line);
      end
      default: begin
        mem_err_line[line] = MEM_ERR_POISON;
        run_cmd(5, OP_READ_UNIQUE, line);
        mem_err_line.delete(line);
        run_store(5, line);
      end
    endcase
    mark = cycle;
    s    = u_io.write_part_stash(2, line, 8 * round, 8, target);
    stash_expect(s, line, target, STASH_DROP, IO_SLVERR, mark, "stash merged into poison");
    mem_err_line.delete(line);
    stash_commits(line, mark, found);
    if (found.size() != 2 || commit_log[found[0]].state != int'(DIR_E) ||
        commit_log[found[0]].owner != target || commit_log[found[1]].state != int'(DIR_I))
      fail($sformatf("round %0d: the poisoned stash of line %0h committed %0d entries, expected E then I",
                     round, line, found.size()));
    if (agents[target].state_of(line) != ST_I) fail("the target holds a poisoned line");
    stash_line(3, line, target, STASH_ACCEPT, "full-line stash over poison");
    run_cmd(target, OP_EVICT, line);
  end
  stash_finish();
endtask

// ---- After the stash ---------------------------------------------------------------------------
// The target answers as the owner: forwards to another agent's ReadShared and
// ReadUnique, and SnpCopy for an I/O read, each returning the stashed line or
// the target's later store
task automatic t_stash_after_reads();
  net_delay_max = 6;
  need("readshared_forward");
  need("readunique_forward");
  need("io_snoop_copies");
  stash_start();
  for (int round = 0; round < 9; round++) begin
    longint     line;
    int         target;
    int         reader;
    int         mark;
    int         s;
    line_data_t value;
    line   = stash_fresh(1500 + round, (round * 149 + 23) % NUM_SETS);
    target = (round * 5 + 1) % NUM_AGENTS;
    reader = (target + 7) % NUM_AGENTS;
    stash_line(round % 4, line, target, STASH_ACCEPT, "stash before the reads");
    if (round >= 3) run_store(target, line);
    value = agents[target].cache[line].data;
    stash_snooped.delete(line);
    case (round % 3)
      0: begin
        run_cmd(reader, OP_READ_SHARED, line);
        if (stash_snoop_op[line] != int'(OP_SNP_FWD_SHARED) || !stash_snooped[line][target])
          fail($sformatf("round %0d: ReadShared was not forwarded from the target", round));
        if (agents[reader].cache[line].data != value)
          fail($sformatf("round %0d: the reader did not get the stashed line", round));
      end
      1: begin
        run_cmd(reader, OP_READ_UNIQUE, line);
        if (stash_snoop_op[line] != int'(OP_SNP_FWD_UNIQUE) || !stash_snooped[line][target])
          fail($sformatf("round %0d: ReadUnique was not forwarded from the target", round));
        if (agents[reader].cache[line].data != value || agents[target].state_of(line) != ST_I)
          fail($sformatf("round %0d: ownership did not pass to the reader", round));
      end
      default: begin
        s = u_io.read_line(round % 4, line);
        io_expect(s, IO_OKAY, "I/O read of a stashed line");
        if (stash_snoop_op[line] != int'(OP_SNP_COPY) || !stash_snooped[line][target])
          fail($sformatf("round %0d: the I/O read sent no SnpCopy to the target", round));
        if (u_io.rdata_of[s] != value)
          fail($sformatf("round %0d: the I/O read did not return the target's line", round));
        if (agents[target].state_of(line) != (round >= 3 ? ST_M : ST_E))
          fail($sformatf("round %0d: the target lost its state to SnpCopy", round));
      end
    endcase
  end
  stash_finish();
endtask

// The target drops the stashed line: Evict of the clean copy, WriteBack of
// the clean copy and of a dirty one
task automatic t_stash_after_drops();
  net_delay_max = 6;
  need("evict");
  need("writeback_owner");
  need("writeback_owner_dirty");
  stash_start();
  for (int round = 0; round < 9; round++) begin
    longint line;
    int     target;
    line   = stash_fresh(1600 + round, (round * 157 + 29) % NUM_SETS);
    target = (round * 3 + 2) % NUM_AGENTS;
    stash_line(round % 4, line, target, STASH_ACCEPT, "stash before the drop");
    case (round % 3)
      0: run_cmd(target, OP_EVICT, line);
      1: run_cmd(target, OP_WRITE_BACK, line);
      default: begin
        run_store(target, line);
        run_cmd(target, OP_WRITE_BACK, line);
      end
    endcase
    if (agents[target].state_of(line) != ST_I) fail("the target kept the dropped line");
    // A new reader misses and gets the line from memory
    run_cmd((target + 1) % NUM_AGENTS, OP_READ_SHARED, line);
    stash_line(round % 4, line, target, STASH_ACCEPT, "second stash after the drop");
  end
  stash_finish();
endtask

// ---- Review row 26 ------------------------------------------------------------------------------
// A stream of stashing writes with every StashAck held in the network. An I/O
// write holds its tracker at least until the home takes its StashAck, so at
// each AW handshake the writes accepted earlier whose B or StashAck is still
// to come are a lower bound on the trackers I/O holds, and must leave the
// new write a slot of its 16. Agents keep at most 28 requests open, 12 fewer
// than the general trackers I/O leaves, because a home tracker outlives its
// request at the agent by the CompAck's flight and the release, and the agent
// may reissue meanwhile. None may be retried.
localparam int HELD_WRITES = 96;
localparam int HELD_AGENT_MARGIN = 12;

task automatic t_stash_ack_held();
  int     seqs [HELD_WRITES];
  longint lines[HELD_WRITES];
  int     peak;
  int     waiting_peak;
  int     agent_peak;
  pool_small();
  net_delay_max        = 6;
  issue_pm             = 300;
  global_max_out       = NUM_GEN_TRK - IO_TRK_MAX - HELD_AGENT_MARGIN;
  weight[CORE_AT]      = 0;
  stash_decline_pct    = 30;
  stash_start();
  stash_ack_hold = 300;
  random_on  = 1'b1;
  agent_peak = 0;
  foreach (lines[i]) begin
    lines[i] = stash_fresh(1700 + i / 64, 64 + (i % 64) * 29);
    seqs[i]  = u_io.write_line_stash(i % 8, lines[i], 8 + i % 24);
  end
  while (u_io.busy()) begin
    @(negedge clk);
    if (outstanding > agent_peak) agent_peak = outstanding;
  end
  random_on = 1'b0;
  wait_idle();
  stash_ack_hold = 0;

  // Lower bound on the I/O trackers held at each AW handshake
  peak         = 0;
  waiting_peak = 0;
  foreach (lines[i]) begin
    int aw;
    int held;
    int waiting;
    aw = stash_aws[stash_aw_index(lines[i], 0)].cycle;
    held    = 0;
    waiting = 0;
    foreach (lines[j]) begin
      int other_aw;
      int b;
      int ack;
      if (j == i) continue;
      other_aw = stash_aws[stash_aw_index(lines[j], 0)].cycle;
      if (other_aw >= aw) continue;
      b   = u_io.done_at[seqs[j]];
      ack = stash_ack_index(lines[j], 0);
      if (ack < 0) fail($sformatf("no StashAck for line %0h", lines[j]));
      if (b >= aw || stash_acks[ack].cycle >= aw) held++;
      if (b < aw && stash_acks[ack].cycle >= aw) waiting++;
    end
    if (held >= IO_TRK_MAX)
      fail($sformatf("write %0d accepted on AW in cycle %0d while %0d earlier writes held trackers",
                     i, aw, held));
    if (held > peak) peak = held;
    if (waiting > waiting_peak) waiting_peak = waiting;
  end
  foreach (lines[i]) begin
    int k;
    k = stash_ack_index(lines[i], 0);
    if (stash_acks[k].state == int'(ST_E)) stash_want_accepted++;
    else stash_want_declined++;
  end
  $display("tb_top: stash_ack_held: at most %0d earlier writes held at an AW, %0d %s, %0d %s",
           peak, waiting_peak, "of them after their B", agent_peak, "agent requests open");
  if (total_retries() != 0)
    fail($sformatf("%0d agent requests retried while I/O held stashing writes", total_retries()));
  if (waiting_peak == 0) fail("no write was accepted while a stashing write waited for its StashAck");
  if (peak < IO_TRK_MAX - 1) fail("the stream never filled the I/O slots");
  if (agent_peak < global_max_out) fail("the agents never held their share of the trackers");
  stash_finish();
endtask

// ---- Review row 28 -------------------------------------------------------------------------------
// Same-ID stashing and ordinary writes interleaved, on lines agents also read
// and write. B follows AW order within an ID, and a write after a stashing
// one on another line sends its B before that stash is answered, because it
// waits for visibility and not for the release. Agent 31 always declines, so
// its stashes show both commits.
task automatic t_stash_same_id();
  longint lines[8];
  int     seqs [$];
  longint order[$];
  int     targets[$];
  int     early;
  int     declines;
  foreach (lines[i]) lines[i] = stash_fresh(1800 + i, 300 + i % 3);
  pool.delete();
  foreach (lines[i]) pool.push_back(lines[i]);
  net_delay_max       = 12;
  issue_pm            = 40;
  weight[CORE_AT]     = 0;
  stash_decline_force = 64'(1) << 31;
  need("io_write_invalidations");
  stash_start();
  stash_ack_hold = 150;
  random_on = 1'b1;
  for (int i = 0; i < 48; i++) begin
    int     target;
    longint line;
    line   = lines[(i * 3) % 8];
    target = i % 4 == 2 ? 31 : (i * 5) % 30;
    if (i % 2 == 0) seqs.push_back(i % 6 == 0 ? u_io.write_part_stash(3, line, (i * 8) % 64, 8, target)
                                              : u_io.write_line_stash(3, line, target));
    else seqs.push_back(i % 5 == 0 ? u_io.write_part(3, line, (i * 4) % 64, 4) : u_io.write_line(3, line));
    order.push_back(line);
    targets.push_back(i % 2 == 0 ? target : -1);
    repeat (6) @(negedge clk);
  end
  io_idle();
  random_on = 1'b0;
  wait_idle();
  stash_ack_hold = 0;

  // B order, and the next write's B before the stash's answer
  early    = 0;
  declines = 0;
  for (int i = 1; i < seqs.size(); i++)
    if (u_io.done_at[seqs[i]] <= u_io.done_at[seqs[i-1]])
      fail($sformatf("same-ID write %0d sent B in cycle %0d, not after write %0d's in %0d", i,
                     u_io.done_at[seqs[i]], i - 1, u_io.done_at[seqs[i-1]]));
  // Stashes on one line run one at a time in AW order, and none is dropped
  // because the sets keep empty ways, so the n-th stashing write to a line
  // owns its n-th StashData
  foreach (seqs[i]) begin
    int d;
    int k;
    int n;
    if (targets[i] < 0) continue;
    n = 0;
    for (int j = 0; j < i; j++) if (targets[j] >= 0 && order[j] == order[i]) n++;
    d = -1;
    foreach (stash_datas[m]) begin
      if (stash_datas[m].line != order[i]) continue;
      if (n == 0) begin
        d = m;
        break;
      end
      n--;
    end
    if (d < 0) fail($sformatf("write %0d: no StashData for line %0h", i, order[i]));
    if (stash_datas[d].dst != targets[i])
      fail($sformatf("write %0d: StashData to agent %0d, expected %0d", i, stash_datas[d].dst,
                     targets[i]));
    k = stash_ack_index(order[i], stash_datas[d].cycle);
    if (k < 0) fail($sformatf("write %0d: no StashAck for line %0h", i, order[i]));
    if (stash_acks[k].state == int'(ST_E)) stash_want_accepted++;
    else begin
      int found[$];
      stash_want_declined++;
      declines++;
      stash_commits(order[i], stash_acks[k].cycle, found);
      if (found.size() == 0 || commit_log[found[0]].state != int'(DIR_I))
        fail($sformatf("write %0d: the refused stash of line %0h has no release commit of I", i,
                       order[i]));
    end
    if (i + 1 < seqs.size() && order[i+1] != order[i] &&
        u_io.done_at[seqs[i+1]] < stash_acks[k].cycle)
      early++;
  end
  $display("tb_top: stash_same_id: %0d successors sent B before the stash was answered, %0d refusals",
           early, declines);
  if (early == 0) fail("no same-ID successor became visible while a stash waited for its answer");
  if (declines == 0) fail("no stash was refused, so no release commit was checked");
  foreach (lines[i]) read_back(i, lines[i]);
  stash_finish();
endtask

// ---- Stray answers -------------------------------------------------------------------------------
// A StashAck built by the test, announced to the model as a fault of its sender
task automatic send_stash_ack(int agent, int htid, longint line, cstate_e state);
  tb_flit_t f;
  f = agents[agent].make(OP_STASH_ACK, CH_RSP, HOME, line);
  f.hdr.htid  = tid_t'(htid);
  f.hdr.state = state;
  stash_strays.push_back('{cycle: cycle, line: line, src: agent, htid: htid, state: int'(state)});
  model_add(hkm_expect_agent_fault(cycle, agent));
  agents[agent].send(f);
endtask

task automatic stash_expect_proto(int kind, longint line, int src, string what);
  err_head_t r;
  bit        have;
  log_take(EC_PROTO, '0, 2000, r, have);
  expect_field($sformatf("%s detail", what), r.detail, kind);
  expect_field($sformatf("%s line", what), r.line, line);
  expect_field($sformatf("%s source", what), r.src, src);
endtask

// A StashAck to an idle home, one from the wrong agent and one naming the
// wrong line while a tracker waits, a second StashAck after the answer, and
// one naming the tracker of a ReadUnique that waits for its CompAck. Each is
// logged and dropped with its credit returned, and the transaction waiting at
// the time ends as its own answers say.
localparam int STRAY_HOLD = 1500;

task automatic t_stash_stray_ack();
  longint line;
  longint other;
  int     sent;
  int     mark;
  int     s;
  int     d;
  int     k;
  net_delay_max = 4;
  need("dropped_strays");
  stash_start();

  line = stash_fresh(1900, 700);
  stash_send_and_check_idle(line);

  // Wrong sender and wrong line while the answer is held. The hold applies
  // to every StashAck sent while it is set, so it is cleared once the target
  // has sent its answer and before the strays go.
  line  = stash_fresh(1901, 701);
  other = stash_fresh(1902, 702);
  sent  = stash_acc_sent + stash_dec_sent;
  stash_ack_hold = STRAY_HOLD;
  mark = cycle;
  s    = u_io.write_line_stash(1, line, 6);
  io_wait(s);
  while (stash_data_index(line, mark) < 0 || stash_acc_sent + stash_dec_sent == sent) begin
    @(negedge clk);
    if (cycle - mark > STASH_ANSWER_LIMIT) fail("the target never answered the StashData");
  end
  stash_ack_hold = 0;
  d = stash_data_index(line, mark);
  send_stash_ack(7, stash_datas[d].htid, line, ST_E);
  stash_expect_proto(PK_SENDER, line, 7, "StashAck from another agent");
  send_stash_ack(6, stash_datas[d].htid, other, ST_E);
  stash_expect_proto(PK_SENDER, other, 6, "StashAck naming another line");
  if (stash_ack_index(line, mark) >= 0)
    fail("the true StashAck came before the strays, so no tracker was waiting for them");
  stash_expect(s, line, 6, STASH_ACCEPT, IO_OKAY, mark, "stash answered after two strays");
  if (stray_seen.size() != 4 || stash_acks[stash_ack_index(line, mark)].cycle <= stray_seen[3].cycle)
    fail("the true StashAck came before the strays, so no tracker was waiting for them");

  // A second StashAck once the first was taken
  line = stash_fresh(1903, 703);
  stash_line(2, line, 8, STASH_ACCEPT, "stash before a duplicate answer");
  k = stash_ack_index(line, 0);
  settle(10);
  send_stash_ack(8, stash_acks[k].htid, line, cstate_e'(stash_acks[k].state));
  stash_expect_proto(PK_STRAY, line, 8, "second StashAck");
  settle(5);
  check_credits("after the stray StashAcks");
  if (agents[8].state_of(line) != ST_E) fail("the duplicate StashAck changed the target's line");
  stash_line(2, line, 9, STASH_ACCEPT, "stash after the duplicate");

  // Trackers that hold no stash, with an acceptance and a refusal
  stash_stray_read(0, ST_E);
  stash_stray_read(1, ST_I);
  log_faults_end();
  stash_finish();
endtask

// A ReadUnique's CompAck is parked after its CompData, and its requester then
// sends a StashAck with the tracker and line of the CompData. The tracker waits
// for no StashAck, so the answer is a stray in either state. The read must end
// as usual once the CompAck is let go, with no commit, StashData or log record
// in between and the requester's copy unchanged.
localparam int STRAY_READ_WAIT = 100;

task automatic stash_stray_read(int round, cstate_e state);
  longint  line;
  int      agent;
  int      htid;
  int      mark;
  int      count;
  int      found[$];
  cstate_e held;
  string   what;
  agent = 11 + round;
  line  = stash_fresh(1904 + round, 704 + round);
  what  = $sformatf("StashAck in %s to a ReadUnique tracker", state.name());

  // Read with its CompAck parked
  net_extra[OP_COMP_ACK] = MAX_DELAY;
  run_cmd(agent, OP_READ_UNIQUE, line);
  if (park_flits(OP_COMP_ACK, agent) != 1) fail($sformatf("%s: no CompAck to park", what));
  net_extra[OP_COMP_ACK] = 0;
  if (!stash_comp_htid.exists(line)) fail($sformatf("%s: no CompData for line %0h", what, line));
  htid = stash_comp_htid[line];
  if (int'(parked[parked.size()-1].hdr.htid) != htid)
    fail($sformatf("%s: CompAck htid %0d, CompData htid %0d", what,
                   parked[parked.size()-1].hdr.htid, htid));
  held = agents[agent].state_of(line);
  settle(4);

  // Stray while the tracker is active
  mark = cycle;
  send_stash_ack(agent, htid, line, state);
  stash_expect_proto(PK_STRAY, line, agent, what);
  repeat (STRAY_READ_WAIT) @(negedge clk);
  stash_commits(line, mark, found);
  if (found.size() != 0) fail($sformatf("%s: line %0h committed after the stray", what, line));
  if (stash_data_count(line, 0) != 0 || stash_ack_index(line, 0) >= 0)
    fail($sformatf("%s: StashData or StashAck taken for line %0h", what, line));
  if (agents[agent].state_of(line) != held)
    fail($sformatf("%s: the requester's line changed from %s to %s", what, held.name(),
                   agents[agent].state_of(line).name()));

  // The CompAck ends the read, and the line is served again
  unpark_line(line);
  settle(10);
  log_count(count);
  if (count != 0) fail($sformatf("%s: %0d log records after the CompAck", what, count));
  stash_commits(line, mark, found);
  if (found.size() != 0) fail($sformatf("%s: line %0h committed by the CompAck", what, line));
  check_credits(what);
  if (agents[agent].state_of(line) != held)
    fail($sformatf("%s: the requester's line changed from %s to %s after the CompAck", what,
                   held.name(), agents[agent].state_of(line).name()));
  run_cmd(20 + round, OP_READ_SHARED, line);
  if (agents[20 + round].state_of(line) != ST_S || agents[agent].state_of(line) != ST_S)
    fail($sformatf("%s: a later ReadShared left agents %0d and %0d in %s and %s", what, 20 + round,
                   agent, agents[20 + round].state_of(line).name(),
                   agents[agent].state_of(line).name()));
endtask

// An answer to a home with no stash outstanding, in both states
task automatic stash_send_and_check_idle(longint line);
  settle(5);
  send_stash_ack(3, NUM_TRK - 1, line, ST_E);
  stash_expect_proto(PK_STRAY, line, 3, "StashAck to an idle home");
  send_stash_ack(4, 5, line, ST_I);
  stash_expect_proto(PK_STRAY, line, 4, "refusal to an idle home");
  settle(5);
  check_credits("after StashAcks to an idle home");
endtask

// ---- Reset ---------------------------------------------------------------------------------------
// Reset while StashData and StashAck are in the network, under agent traffic
// and stashing writes. After it the counts and ENABLE read zero. A stashing
// write is presented from the first cycle after the reset with the enable
// written during the initialization, so its AW handshake in cycle 257 is
// after the enable and it stashes. In the second pass the enable is not
// written and the same write is dropped.
task automatic t_stash_reset();
  int edges[2] = '{2, 5};
  pool_small();
  issue_pm      = 60;
  net_delay_max = 8;
  stash_start();
  for (int pass = 0; pass < 2; pass++) begin
    int     waited;
    int     s;
    int     in_data;
    int     in_ack;
    int     aw_at;
    longint line;
    bit [31:0] value;
    bit        err;
    net_extra[OP_STASH_DATA] = 60;
    stash_ack_hold       = 60;
    random_on = 1'b1;
    waited    = 0;
    in_data   = 0;
    in_ack    = 0;
    while (in_data == 0 || in_ack == 0) begin
      void'(u_io.write_line_stash(waited % 4, stash_fresh(2100 + pass * 1000 + waited, (waited * 37) % NUM_SETS),
                                  waited % NUM_AGENTS));
      repeat (10) @(negedge clk);
      in_data = 0;
      in_ack  = 0;
      for (int slot = 0; slot < WHEEL; slot++)
        for (int k = 0; k < net.wheel[slot].size(); k++) begin
          if (net.wheel[slot][k].hdr.opcode == OP_STASH_DATA) in_data++;
          if (net.wheel[slot][k].hdr.opcode == OP_STASH_ACK) in_ack++;
        end
      if (++waited > 200) fail("StashData and StashAck were never in flight together");
    end
    $display("tb_top: stash_reset pass %0d: reset with %0d StashData beats and %0d StashAcks in flight",
             pass, in_data, in_ack);
    net_extra[OP_STASH_DATA] = 0;
    stash_ack_hold       = 0;
    reset_assert(edges[pass]);
    stash_watch_clear();
    commit_log.delete();
    line   = stash_fresh(2900 + pass, 1234);
    s      = u_io.write_line_stash(1, line, 17);
    aw_at  = -2;
    fork
      begin
        // Enable from cycle 0 in the first pass, then the counts and the
        // enable read during the initialization
        if (pass == 0) begin
          apb_transfer(1'b1, R_STASH_CTRL, STASH_ENABLE, 1'b0, value, err);
          if (err) fail("STASH_CTRL write in the first cycle after reset ended with PSLVERR");
        end
        for (int r = R_STASH_ACCEPTED; r <= R_STASH_DROPPED; r += 4)
          reg_expect(r, 32'hFFFF, 32'h0, "stash count after reset");
        reg_expect(R_STASH_CTRL, 32'h3, pass == 0 ? 32'h1 : 32'h0, "STASH_CTRL after reset");
        if (aw_at >= -1) fail("the stashing write was accepted before the registers were read");
      end
      reset_model_start();
      while (aw_at < -1) begin
        @(posedge clk);
        if (io_awvalid && io_awready) aw_at = reset_cycle();
        if (reset_cycle() >= RST_STEADY_CYCLE) fail("the stashing write was never accepted");
      end
    join
    if (aw_at != RST_IO_CYCLE)
      fail($sformatf("stashing write presented at reset accepted in cycle %0d, expected %0d", aw_at,
                     RST_IO_CYCLE));
    stash_base_accepted = 0;
    stash_base_declined = 0;
    stash_base_dropped  = 0;
    stash_want_accepted = 0;
    stash_want_declined = 0;
    stash_want_dropped  = 0;
    stash_base_acc_sent = stash_acc_sent;
    stash_base_dec_sent = stash_dec_sent;
    stash_expect(s, line, 17, pass == 0 ? STASH_ACCEPT : STASH_DROP, IO_OKAY, 0,
                 "stashing write presented at reset");
    // A count follows its StashAck by a few cycles, so it is read only once
    // the block is idle
    wait_idle();
    stash_counts_check("after the write presented at reset");
    stash_enable(1'b1);
    stash_line(2, stash_fresh(2950 + pass, 1235), 18, STASH_ACCEPT, "stash after reset");
    random_on = 1'b1;
    repeat (1500) @(negedge clk);
    random_on = 1'b0;
    wait_idle();
  end
  stash_finish();
endtask

// ---- Upset before the release pass ---------------------------------------------------------------
// A declined stash whose way takes a double-bit upset after the lookup commit
// and before the release pass. The pass finds the error, so it fences the way
// instead of writing it I: no second commit, one UNCORR record, and the
// write's tracker is released. An ordinary miss in another set first fences
// an empty way with the same two bits flipped, which gives the expected
// syndrome and the fence entry word (stamp 0 in both, since FLUSH_DONE is
// never written). StashData is held in the network to open the window.
localparam int UPSET_TARGET = 9;
localparam int UPSET_HOLDER = 3;
localparam int UPSET_READER = 12;
localparam int UPSET_DATA_HOLD = 300;
localparam int UPSET_SETTLE = 200;

function automatic bit upset_fence_entry(logic [ENTRY_RAW_W-1:0] word);
  dir_entry_t want;
  want       = '0;
  want.state = DIR_X;
  return word[ENTRY_RAW_W-1:ECC_W] == want;
endfunction

// A read miss in the fenced set is poisoned with state I and not installed
task automatic upset_fenced_read(int agent, longint line, string what);
  data_watch(agent, line);
  run_cmd(agent, OP_READ_SHARED, line);
  expect_field({what, " CompData beats"}, data_watch_beats, 2);
  expect_field({what, " poisoned beats"}, data_watch_poisoned, 2);
  expect_field({what, " beats with state I"}, data_watch_state_i, 2);
  if (agents[agent].state_of(line) != ST_I)
    fail($sformatf("%s: line %0h was installed at agent %0d", what, line, agent));
endtask

task automatic upset_reference(int set, output int syndrome,
                               output logic [ENTRY_RAW_W-1:0] fence_word);
  logic      [RAM_W-1:0] rows[WAY_GROUPS];
  err_head_t             r;
  bit                    have;
  int                    way;
  read_set(set, rows);
  way = -1;
  for (int w = 0; w < WAYS && way < 0; w++) if (way_word(rows, w) == '0) way = w;
  if (way < 0) fail($sformatf("reference set %0d has no empty way", set));
  inject(set, way, 2);
  model_add(hkm_fence(cycle - 1, stash_fresh(2400, set)));
  upset_fenced_read(UPSET_READER, stash_fresh(2401, set), "reference miss");
  log_take(EC_UNCORR, '0, 2000, r, have);
  expect_field("reference UNCORR set", r.set, set);
  expect_field("reference UNCORR way", r.way, way);
  expect_field("reference UNCORR line", r.line, set_line(set));
  expect_field("reference UNCORR location valid", r.loc_valid, 1);
  if (r.syndrome == 0) log_fault("reference UNCORR record with syndrome 0");
  syndrome = r.syndrome;
  read_set(set, rows);
  fence_word = way_word(rows, way);
  if (!upset_fence_entry(fence_word))
    fail($sformatf("reference way %0d of set %0d holds %h, not a fence entry", way, set,
                   fence_word));
endtask

task automatic t_stash_upset_release();
  logic      [      RAM_W-1:0] rows_before [WAY_GROUPS];
  logic      [      RAM_W-1:0] rows_after  [WAY_GROUPS];
  logic      [ENTRY_RAW_W-1:0] fence_word;
  err_head_t                   r;
  bit                          have;
  int                          syndrome;
  int                          set;
  int                          way;
  int                          mark;
  int                          upset_at;
  int                          commit;
  int                          count;
  int                          s;
  int                          k;
  int                          found     [$];
  longint                      line;
  longint                      neighbour;
  longint                      fresh;
  bit        [           31:0] value;
  int                          uncorr_before;
  net_delay_max       = 4;
  stash_decline_force = 64'(1) << UPSET_TARGET;
  need("fenced_miss");
  stash_start();
  upset_reference(1610, syndrome, fence_word);
  apb_read(R_ERR_COUNT0 + 4 * EC_UNCORR, value);
  uncorr_before = int'(value[15:0]);

  // Stashing write into a set with one other valid entry
  set       = 1620;
  line      = stash_fresh(2410, set);
  neighbour = stash_fresh(2411, set);
  run_cmd(UPSET_HOLDER, OP_READ_SHARED, neighbour);
  settle(4);
  net_extra[OP_STASH_DATA] = UPSET_DATA_HOLD;
  mark = cycle;
  s    = u_io.write_line_stash(2, line, UPSET_TARGET);
  stash_wait_commit(line, mark, 2000, commit);
  if (commit < 0 || commit_log[commit].state != int'(DIR_E) ||
      commit_log[commit].owner != UPSET_TARGET)
    fail($sformatf("the stashing write to line %0h did not commit E for agent %0d", line,
                   UPSET_TARGET));
  repeat (2) @(negedge clk);
  if (stash_data_count(line, mark) != 0) fail("StashData left before the upset");

  // Upset in the committed way
  find_way(set, line, way);
  if (way < 0) fail($sformatf("line %0h not found in set %0d after its commit", line, set));
  read_set(set, rows_before);
  inject(set, way, 2);
  upset_at = cycle;
  model_add(hkm_fence(cycle - 1, line));
  log_count(count);
  if (count != 0) fail($sformatf("%0d log records before the release pass", count));

  // Refusal, then the release pass
  io_expect(s, IO_OKAY, "stashing write with an upset in its way");
  stash_wait_ack(line, mark, "upset before the release", k);
  net_extra[OP_STASH_DATA] = 0;
  if (stash_acks[k].state == int'(ST_E)) fail("the target accepted a stash it always declines");
  stash_want_declined++;
  repeat (UPSET_SETTLE) @(negedge clk);
  stash_commits(line, upset_at, found);
  if (found.size() != 0)
    fail($sformatf("the release pass committed line %0h in state %0d over the fenced way", line,
                   commit_log[found[0]].state));
  read_set(set, rows_after);
  for (int w = 0; w < WAYS; w++) begin
    if (w == way) continue;
    if (way_word(rows_after, w) !== way_word(rows_before, w))
      fail($sformatf("way %0d of set %0d changed from %h to %h", w, set, way_word(rows_before, w),
                     way_word(rows_after, w)));
  end
  if (way_word(rows_after, way) !== fence_word)
    fail($sformatf("way %0d of set %0d holds %h after the release pass, expected the fence entry %h",
                   way, set, way_word(rows_after, way), fence_word));

  // One UNCORR record, with the reference syndrome
  log_take(EC_UNCORR, '0, 2000, r, have);
  expect_field("UNCORR set", r.set, set);
  expect_field("UNCORR way", r.way, way);
  expect_field("UNCORR line", r.line, set_line(set));
  expect_field("UNCORR location valid", r.loc_valid, 1);
  expect_field("UNCORR syndrome", r.syndrome, syndrome);
  log_count(count);
  if (count != 0) fail($sformatf("%0d more log records after the UNCORR record", count));
  apb_read(R_ERR_COUNT0 + 4 * EC_UNCORR, value);
  expect_field("ERR_COUNT1 rise", int'(value[15:0]) - uncorr_before, 1);

  // The set behaves as fenced: misses poisoned, hits served, I/O misses
  // refused, and a stash there dropped
  upset_fenced_read(UPSET_READER + 1, line, "read of the stashed line");
  fresh = stash_fresh(2412, set);
  upset_fenced_read(UPSET_READER + 2, fresh, "read of a new line");
  run_cmd(UPSET_READER + 3, OP_READ_SHARED, neighbour);
  if (agents[UPSET_READER + 3].state_of(neighbour) != ST_S)
    fail("a hit in the fenced set was not served");
  io_expect(u_io.write_line(3, line), IO_SLVERR, "I/O write of the stashed line");
  mark = cycle;
  s    = u_io.write_line_stash(3, fresh, UPSET_TARGET);
  stash_expect(s, fresh, UPSET_TARGET, STASH_DROP, IO_SLVERR, mark, "stash into the fenced set");
  log_faults_end();
  stash_finish();
endtask

// ---- LP64 ---------------------------------------------------------------------------------------------
// Stashing writes on coarse entries with every group set: all 64 agents are
// snooped, the target included whether or not it shares, and the target
// then holds the line in E, so the entry is back in pointer mode
task automatic t_stash_coarse();
  need_lp64();
  net_delay_max = 4;
  need("io_coarse_invalidations");
  stash_start();
  for (int round = 0; round < 6; round++) begin
    longint line;
    int     target;
    line   = stash_fresh(3000 + round, (round * 89 + 41) % NUM_SETS);
    make_coarse(line, 8'hff, round % 8);
    settle(5);
    target = round % 2 == 0 ? 8 * ((round + 2) % 8) + round % 8 : 8 * ((round + 3) % 8) + (round + 4) % 8;
    watch_line(line);
    net_extra[OP_SNP_RESP] = 100;
    if (round % 3 == 2) stash_part(round % 4, line, 16, 16, target, STASH_ACCEPT, "partial stash on a coarse entry");
    else stash_line(round % 4, line, target, STASH_ACCEPT, "full-line stash on a coarse entry");
    net_extra[OP_SNP_RESP] = 0;
    expect_group_snoops(line, 8'hff, "stashing write");
    expect_uncached(line, target, "after a stash on a coarse entry");
    run_cmd((target + 9) % NUM_AGENTS, OP_READ_SHARED, line);
    if (agents[target].state_of(line) != ST_S) fail("the target was not forwarded from after the stash");
  end
  stash_finish();
endtask

// Targets above 31: misses, S and E hits, and the last agent
task automatic t_stash_high_target();
  int targets[6] = '{32, 33, 47, 48, 62, 63};
  need_lp64();
  net_delay_max = 6;
  stash_start();
  foreach (targets[i]) begin
    longint line;
    line = stash_fresh(3100 + i, (i * 211 + 3) % NUM_SETS);
    case (i % 3)
      1: begin
        run_cmd(targets[i] - 30, OP_READ_SHARED, line);
        run_cmd(targets[i] - 1, OP_READ_SHARED, line);
      end
      2: run_cmd(targets[i] - 16, OP_READ_UNIQUE, line);
      default: ;
    endcase
    if (i % 2 == 0) stash_line(i % 4, line, targets[i], STASH_ACCEPT, "stash to a high agent");
    else stash_part(i % 4, line, 8, 8, targets[i], STASH_ACCEPT, "partial stash to a high agent");
    expect_uncached(line, targets[i], "after a stash to a high agent");
    run_cmd(targets[i] - 32, OP_READ_UNIQUE, line);
    if (agents[targets[i]].state_of(line) != ST_I) fail("the high target kept a line taken unique");
  end
  stash_finish();
endtask

// ---- Dispatch ---------------------------------------------------------------------------------
task automatic run_test_stash(string name, output bit found);
  found = 1'b1;
  case (name)
    "stash_miss_empty":        t_stash_miss_empty();
    "stash_miss_victim":       t_stash_miss_victim();
    "stash_hit_shared":        t_stash_hit_shared();
    "stash_hit_dirty_partial": t_stash_hit_dirty_partial();
    "stash_owner_target":      t_stash_owner_target();
    "stash_decline_request":   t_stash_decline_request();
    "stash_decline_drop":      t_stash_decline_drop();
    "stash_decline_random":    t_stash_decline_random();
    "stash_drop_disabled":     t_stash_drop_disabled();
    "stash_drop_busy_ways":    t_stash_drop_busy_ways();
    "stash_drop_claimed":      t_stash_drop_claimed();
    "stash_drop_both":         t_stash_drop_both();
    "stash_drop_tickets":      t_stash_drop_tickets();
    "stash_drop_cam":          t_stash_drop_cam();
    "stash_drop_fenced":       t_stash_drop_fenced();
    "stash_drop_poison":       t_stash_drop_poison();
    "stash_after_reads":       t_stash_after_reads();
    "stash_after_drops":       t_stash_after_drops();
    "stash_ack_held":          t_stash_ack_held();
    "stash_same_id":           t_stash_same_id();
    "stash_stray_ack":         t_stash_stray_ack();
    "stash_upset_release":     t_stash_upset_release();
    "stash_reset":             t_stash_reset();
    "stash_coarse":            t_stash_coarse();
    "stash_high_target":       t_stash_high_target();
    default:                   found = 1'b0;
  endcase
endtask
