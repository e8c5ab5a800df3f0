// ============================================================================
// hk_tb_tests.svh  Test sequences of tb_top
// ============================================================================

// ---- Lines and pools -------------------------------------------------------------
function automatic longint mk_line(int tag, int set);
  return longint'(make_line(tag_t'(tag), set_t'(set), slice_t'(slice)));
endfunction

// Eight lines in two sets: every agent meets every other on them
function automatic void pool_small();
  pool.delete();
  for (int i = 0; i < 8; i++) pool.push_back(mk_line(1 + i / 2, 5 + i % 2));
endfunction

function automatic void pool_large(int count);
  pool.delete();
  for (int i = 0; i < count; i++) pool.push_back(mk_line(1 + i / 512, (i * 37) % NUM_SETS));
endfunction

function automatic void pool_one_set(int set, int count);
  pool.delete();
  for (int i = 0; i < count; i++) pool.push_back(mk_line(1 + i, set));
endfunction

// ---- Commands ----------------------------------------------------------------------
task automatic send_cmd(int agent, opcode_e op, longint line);
  tb_cmd_t c;
  c.store   = 1'b0;
  c.op      = op;
  c.line    = line;
  c.word    = '0;
  c.atom_op = ATOM_ADD;
  c.operand = '0;
  agents[agent].cmd_q.push_back(c);
endtask

task automatic send_atomic(int agent, longint line, atom_op_e atom_op, int word,
                           bit [127:0] operand);
  tb_cmd_t c;
  c.store   = 1'b0;
  c.op      = OP_ATOMIC;
  c.line    = line;
  c.word    = 3'(word);
  c.atom_op = atom_op;
  c.operand = operand;
  agents[agent].cmd_q.push_back(c);
endtask

task automatic send_store(int agent, longint line);
  tb_cmd_t c;
  c.store   = 1'b1;
  c.op      = OP_NONE;
  c.line    = line;
  c.word    = '0;
  c.atom_op = ATOM_ADD;
  c.operand = '0;
  agents[agent].cmd_q.push_back(c);
endtask

task automatic wait_agent(int agent);
  while (!agents[agent].idle()) @(negedge clk);
endtask

task automatic run_cmd(int agent, opcode_e op, longint line);
  send_cmd(agent, op, line);
  wait_agent(agent);
endtask

task automatic run_store(int agent, longint line);
  send_store(agent, line);
  wait_agent(agent);
endtask

task automatic wait_idle();
  @(negedge clk);
  while (env_busy()) @(negedge clk);
endtask

task automatic settle(int cycles);
  wait_idle();
  repeat (cycles) @(negedge clk);
endtask

// Filter initialization has ended once every inbound channel has a credit
task automatic wait_ready();
  while (net.in_credit[CH_REQ] == 0 || net.in_credit[CH_RSP] == 0 || net.in_credit[CH_DAT] == 0)
    @(negedge clk);
endtask

// Overrides for triage: +load=N sets the per-agent issue rate in 1/1000,
// +no_atomic removes Atomic from random traffic
task automatic start();
  int value;
  if ($value$plusargs("load=%d", value)) issue_pm = value;
  if ($test$plusargs("no_atomic")) weight[CORE_AT] = 0;
  do_reset(8);
  wait_ready();
endtask

task automatic run_random(int cycles);
  random_on = 1'b1;
  qos_wait(cycles);
  random_on = 1'b0;
endtask

// ---- Random classes ------------------------------------------------------------------
// The _qos variants of the random tests set a random map, random legal
// reserves and limits and a random MEM_QOS before the traffic, and the agents
// and the I/O master draw a QoS value per request. Without qos_mix nothing
// here runs, so the default runs keep their traffic cycle for cycle.
localparam int QOS_LIMIT_MAX = NUM_GEN_TRK;
localparam int QOS_SAMPLE_GAP = 500;
localparam int QOS_COUNT_MAX = 'hFFFF;

bit       qos_mix;
qos_map_t qos_map_now;
int       qos_reserve_now[NUM_CLS];
int       qos_limit_now  [NUM_CLS];
int       qos_faults;

// Class traffic at the link: Retries and CreditGrants sent per class, and
// credited requests taken per class
int       qos_retries     [NUM_CLS];
int       qos_grants      [NUM_CLS];
int       qos_credited    [NUM_CLS];
int       qos_held_peak   [NUM_CLS];

task automatic qos_fault(string msg);
  qos_faults++;
  $display("TB ERROR cycle=%0d %s", cycle, msg);
endtask

function automatic void qos_watch_clear();
  foreach (qos_retries[c]) begin
    qos_retries[c]   = 0;
    qos_grants[c]    = 0;
    qos_credited[c]  = 0;
    qos_held_peak[c] = 0;
  end
endfunction

// A Retry names the class the map gives the request's QoS value, since the
// map stands still while a _qos test runs its traffic
always @(posedge clk) begin
  if (rst_n && qos_mix && lnk_out_valid) begin
    flit_hdr_t h;
    int        dst;
    int        txn;
    h = flit_hdr_t'(lnk_out_hdr);
    dst = int'(h.dst);
    txn = int'(h.txn);
    if (h.opcode == OP_RETRY && int'(h.cls) < NUM_CLS) begin
      qos_retries[h.cls]++;
      if (dst < NUM_AGENTS && agents[dst].reqs.exists(txn) &&
          h.cls != qos_map_now[agents[dst].reqs[txn].flit.hdr.qos])
        qos_fault($sformatf("Retry to agent %0d txn %0d in class %0d, QoS %0d maps to class %0d",
                            dst, txn, h.cls, agents[dst].reqs[txn].flit.hdr.qos,
                            qos_map_now[agents[dst].reqs[txn].flit.hdr.qos]));
    end
    if (h.opcode == OP_CREDIT_GRANT && int'(h.cls) < NUM_CLS) qos_grants[h.cls]++;
    if ((h.opcode == OP_RETRY || h.opcode == OP_CREDIT_GRANT) && int'(h.cls) >= NUM_CLS)
      qos_fault($sformatf("%s in class %0d", h.opcode.name(), h.cls));
  end
  if (rst_n && qos_mix && lnk_in_valid && lnk_in_ch == CH_REQ) begin
    flit_hdr_t h;
    h = flit_hdr_t'(lnk_in_hdr);
    if (h.credit && int'(h.cls) < NUM_CLS) qos_credited[h.cls]++;
  end
end

localparam bit [31:0] QOS_PART_RESET = 32'(QOS_LIMIT_MAX) << 16;

// Refused writes are counted, so that the traffic still runs and the test
// fails at its end
task automatic qos_write(int addr, bit [31:0] value, string what);
  bit err;
  apb_write_err(addr, value, err);
  if (err) qos_fault($sformatf("%s: write of %08h to 0x%03h refused", what, value, addr));
endtask

task automatic qos_set_map(qos_map_t map);
  part_map_write(32'(map));
  qos_map_now = map;
endtask

task automatic qos_set_part(int c, int limit, int reserve);
  bit refused;
  part_write(c, reserve, limit, refused);
  if (refused) qos_fault($sformatf("QOS_PART%0d: limit %0d reserve %0d refused", c, limit, reserve));
  qos_limit_now[c]   = limit;
  qos_reserve_now[c] = reserve;
endtask

// Random map, reserves with a sum of at most RESERVE_SUM_MAX, each under its
// limit, and a random MEM_QOS. Some classes keep the whole pool as limit.
task automatic qos_random_setup(hk_tb_rng rng);
  qos_map_t map;
  int       left;
  int       order[NUM_CLS];
  foreach (map[v]) map[v] = cls_t'(rng.range(0, NUM_CLS - 1));
  qos_set_map(map);
  // Reserves are drawn in a random class order so that no class is always
  // the one left short by the sum
  foreach (order[c]) order[c] = c;
  for (int c = NUM_CLS - 1; c > 0; c--) begin
    int j;
    int t;
    j        = rng.range(0, c);
    t        = order[c];
    order[c] = order[j];
    order[j] = t;
  end
  left = RESERVE_SUM_MAX;
  foreach (order[k]) begin
    int c;
    int limit;
    int reserve;
    c       = order[k];
    limit   = rng.pct(30) ? QOS_LIMIT_MAX : rng.range(1, QOS_LIMIT_MAX);
    reserve = rng.pct(25) ? 0 : rng.range(0, limit < left ? limit : left);
    left -= reserve;
    qos_set_part(c, limit, reserve);
  end
  qos_write(QOS_CTRL, 32'(rng.range(0, NUM_QOS - 1)), "QOS_CTRL");
  $display("tb_top: QoS map %08h, limits %p, reserves %p", 32'(qos_map_now), qos_limit_now,
           qos_reserve_now);
endtask

// Agents and the I/O master draw a QoS value per request
function automatic void qos_traffic_on(bit on);
  foreach (agents[a]) agents[a].qos_random = on;
  u_io.random_qos = on;
endfunction

// Called by the random tests after start(). The agents and the I/O master
// draw their QoS values only under qos_mix.
task automatic qos_mix_start();
  hk_tb_rng rng;
  if (!qos_mix) return;
  rng = new(seed, 3300);
  qos_faults = 0;
  qos_watch_clear();
  qos_random_setup(rng);
  qos_traffic_on(1'b1);
endtask

// Waits some cycles; under qos_mix QOS_HELD is read every QOS_SAMPLE_GAP
// cycles meanwhile, and no class may hold more than its limit, which is
// never lowered in these runs
task automatic qos_wait(int cycles);
  int stop;
  if (!qos_mix) begin
    repeat (cycles) @(negedge clk);
    return;
  end
  stop = cycle + cycles;
  while (cycle < stop) begin
    int held[NUM_CLS];
    int total;
    repeat (stop - cycle < QOS_SAMPLE_GAP ? stop - cycle : QOS_SAMPLE_GAP) @(negedge clk);
    if (cycle >= stop) break;
    qos_held_read(held);
    total = 0;
    foreach (held[c]) begin
      total += held[c];
      if (held[c] > qos_held_peak[c]) qos_held_peak[c] = held[c];
      if (held[c] > qos_limit_now[c])
        qos_fault($sformatf("QOS_HELD%0d reads %0d over the limit %0d", c, held[c],
                            qos_limit_now[c]));
    end
    if (total > NUM_GEN_TRK) qos_fault($sformatf("QOS_HELD sums to %0d", total));
  end
endtask

// At the end, idle: nothing held, and each Retry count equals the Retries
// of its class seen at the link
task automatic qos_mix_end();
  int        held[NUM_CLS];
  bit [31:0] value;
  if (!qos_mix) return;
  random_on = 1'b0;
  wait_idle();
  repeat (300) @(negedge clk);
  wait_idle();
  qos_held_read(held);
  foreach (held[c]) if (held[c] != 0) qos_fault($sformatf("QOS_HELD%0d reads %0d idle", c, held[c]));
  for (int c = 0; c < NUM_CLS; c++) begin
    int want;
    apb_read(QOS_RETRY(c), value);
    want = qos_retries[c] > QOS_COUNT_MAX ? QOS_COUNT_MAX : qos_retries[c];
    if (int'(value[15:0]) != want)
      qos_fault($sformatf("QOS_RETRY%0d reads %0d, %0d Retries of the class sent", c, value[15:0],
                          want));
    target($sformatf("class%0d_retries %0d none", c, qos_retries[c]), "INFO");
    target($sformatf("class%0d_grants %0d none", c, qos_grants[c]), "INFO");
    target($sformatf("class%0d_held_peak %0d %0d", c, qos_held_peak[c], qos_limit_now[c]), "INFO");
  end
  qos_traffic_on(1'b0);
  if (qos_faults != 0) fail($sformatf("%0d QoS checks failed", qos_faults));
endtask

function automatic int total_retries();
  int sum;
  sum = 0;
  foreach (agents[a]) sum += agents[a].retries;
  return sum;
endfunction

function automatic int total_done();
  int sum;
  sum = 0;
  foreach (agents[a]) sum += agents[a].done;
  return sum;
endfunction

function automatic string verdict(bit pass);
  return pass ? "PASS" : "MISS";
endfunction

// ---- Target lines ------------------------------------------------------------------
// A test records each figure with its verdict, and the lines are printed when
// the run ends. A figure within its bound prints PASS only in a run that
// passes as a whole, and FAIL in one that fails.
string target_text[$];
string target_word[$];
bit    targets_printed;

function automatic void target(string text, string word);
  target_text.push_back(text);
  target_word.push_back(word);
endfunction

function automatic void print_targets(bit run_passed);
  if (targets_printed) return;
  targets_printed = 1'b1;
  foreach (target_text[i])
    $display("TARGET %s %s", target_text[i],
             !run_passed && target_word[i] == "PASS" ? "FAIL" : target_word[i]);
endfunction

// Model statistics that must be nonzero at the end, so a test that never
// reached its case fails
string required[$];

task automatic need(string name);
  required.push_back(name);
endtask

// Stash outcomes of a run that asked for stashes, as the agents saw them
task automatic stash_report();
  if (model_stat("stash_requests") == 0) return;
  target($sformatf("stash_requests %0d none", model_stat("stash_requests")), "INFO");
  target($sformatf("stash_accepted %0d none", model_stat("stash_accepted")), "INFO");
  target($sformatf("stash_declined %0d none", model_stat("stash_declined")), "INFO");
  target($sformatf("stash_dropped %0d none", model_stat("stash_dropped")), "INFO");
endtask

task automatic finish_test();
  random_on = 1'b0;
  hot_on    = 1'b0;
  wait_idle();
  // Posted writes may still sit in the home's write buffer
  repeat (300) @(negedge clk);
  wait_idle();
  model_add(hkm_final(cycle));
  hkm_report();
  check_credits("at the end");
  if (model_errors != 0) fail($sformatf("%0d model errors at the end", model_errors));
  if (tb_errors != 0) fail($sformatf("%0d testbench errors", tb_errors));
  foreach (required[i])
    if (model_stat(required[i]) <= 0)
      fail($sformatf(
           "case not reached: model statistic %s is %0d", required[i], model_stat(required[i])));
  $display("tb_top: %0d requests completed, %0d retried, %0d cycles", total_done(),
           total_retries(), cycle);
  stash_report();
  print_targets(1'b1);
  $display("TEST PASSED tb_top %s seed=%0d", test_name, seed);
  $finish;
endtask

// ---- Filter error injection -------------------------------------------------------
// Way w of a set is slot w % 3 of group w / 3 in the set's row, slot k in
// bits k * ENTRY_RAW_W upward. An empty way reads as all zeros.
task automatic flip_row(int set, int group, logic [RAM_W-1:0] mask);
`ifndef HK_FILTER_ROW
  fail("HK_FILTER_ROW is not defined, so the filter cannot be written");
`endif
  inject_bank  = set % BANKS;
  inject_row   = set / BANKS;
  inject_group = group;
  inject_mask  = mask;
  inject_done  = 1'b0;
  inject_go    = 1'b1;
  @(negedge clk);
  inject_go = 1'b0;
  if (!inject_done) fail("filter injection found no matching RAM");
endtask

task automatic inject(int set, int way, int bits);
  logic [RAM_W-1:0] mask;
  int               slot;
  mask = '0;
  slot = way % WAYS_PER_GROUP;
  for (int k = 0; k < bits; k++) mask[slot*ENTRY_RAW_W+(3+k*29)%ENTRY_RAW_W] = 1'b1;
  flip_row(set, way / WAYS_PER_GROUP, mask);
endtask

task automatic inject_set(int set, int bits);
  for (int way = 0; way < WAYS; way++) inject(set, way, bits);
endtask

function automatic bit slot_empty(int slot);
  return inject_seen[slot*ENTRY_RAW_W+:ENTRY_RAW_W] == '0;
endfunction

// Fence one empty way of a set and tell the model with a line the set
// does not hold
task automatic fence_empty_way(int set, longint unused_line);
  for (int group = 0; group < WAY_GROUPS; group++) begin
    flip_row(set, group, '0);
    for (int slot = 0; slot < WAYS_PER_GROUP; slot++) begin
      if (slot_empty(slot)) begin
        inject(set, group * WAYS_PER_GROUP + slot, 2);
        model_add(hkm_fence(cycle - 1, unused_line));
        return;
      end
    end
  end
  fail($sformatf("set %0d has no empty way to fence", set));
endtask

// ---- Basic -----------------------------------------------------------------------------
task automatic t_smoke();
  longint line[5];
  active_agents = 1;
  foreach (line[i]) line[i] = mk_line(1, 20 + i);
  start();
  run_cmd(0, OP_READ_SHARED, line[0]);
  run_store(0, line[0]);
  run_cmd(0, OP_WRITE_BACK, line[0]);
  run_cmd(0, OP_READ_UNIQUE, line[1]);
  run_cmd(0, OP_EVICT, line[1]);
  send_atomic(0, line[2], ATOM_ADD, 2, 128'd5);
  wait_agent(0);
  // CleanUnique needs a shared copy, which a second agent's read provides
  run_cmd(1, OP_READ_SHARED, line[3]);
  run_cmd(0, OP_READ_SHARED, line[3]);
  run_cmd(0, OP_CLEAN_UNIQUE, line[3]);
  run_cmd(0, OP_WRITE_BACK, line[3]);
  finish_test();
endtask

// Every request type against every entry state: I, S without and with the
// requester, E held by another agent clean or dirty, E held by the requester.
task automatic t_req_states();
  opcode_e ops   [6];
  int      index;
  longint  line;
  ops = '{OP_READ_SHARED, OP_READ_UNIQUE, OP_CLEAN_UNIQUE, OP_WRITE_BACK, OP_EVICT, OP_ATOMIC};
  need("readshared_miss");
  need("readshared_shared");
  need("readshared_forward");
  need("readunique_miss");
  need("readunique_shared");
  need("readunique_forward");
  need("cleanunique_hit");
  need("writeback_owner");
  need("evict");
  need("atomic");
  need("owner_error");
  start();
  index = 0;
  for (int setup = 0; setup < 7; setup++) begin
    foreach (ops[o]) begin
      cstate_e own;
      line = mk_line(200 + index, (index * 13) % NUM_SETS);
      index++;
      case (setup)
        1: begin
          run_cmd(1, OP_READ_SHARED, line);
          run_cmd(2, OP_READ_SHARED, line);
        end
        2: begin
          run_cmd(1, OP_READ_SHARED, line);
          run_cmd(0, OP_READ_SHARED, line);
        end
        3: run_cmd(1, OP_READ_SHARED, line);
        4: begin
          run_cmd(1, OP_READ_UNIQUE, line);
          run_store(1, line);
        end
        5: run_cmd(0, OP_READ_SHARED, line);
        6: begin
          run_cmd(0, OP_READ_UNIQUE, line);
          run_store(0, line);
        end
        default: ;
      endcase
      settle(10);
      own = agents[0].state_of(line);
      // Drops need a copy, Evict a clean one, WriteBack an owned one,
      // CleanUnique a shared one
      if ((ops[o] == OP_WRITE_BACK || ops[o] == OP_EVICT) && own == ST_I) continue;
      if (ops[o] == OP_WRITE_BACK && own == ST_S) continue;
      if (ops[o] == OP_EVICT && own == ST_M) continue;
      if (ops[o] == OP_CLEAN_UNIQUE && own == ST_I) continue;
      if (ops[o] == OP_READ_SHARED && own == ST_S) continue;
      if (ops[o] == OP_ATOMIC)
        send_atomic(0, line, atom_op_e'(index % 7), index % 8, {64'd3, 64'd7});
      else send_cmd(0, ops[o], line);
      settle(10);
    end
  end
  finish_test();
endtask

// Reads reaching an exclusively held line, exclusive requests reaching a
// shared line, several at once
task automatic t_hard_cases();
  hk_tb_rng rng;
  rng = new(seed, 3000);
  net_delay_max = 30;
  need("readshared_forward");
  need("readunique_shared");
  need("readunique_forward");
  need("cleanunique_hit");
  start();
  for (int round = 0; round < 24; round++) begin
    longint line;
    int     owner;
    int     sharers;
    line  = mk_line(300 + round, (round * 7) % NUM_SETS);
    owner = rng.range(0, NUM_AGENTS - 1);
    if (round % 2 == 0) begin
      run_cmd(owner, OP_READ_UNIQUE, line);
      if (round % 4 == 0) run_store(owner, line);
      for (int k = 1; k <= 1 + round % 5; k++)
      send_cmd((owner + k * 3) % NUM_AGENTS, OP_READ_SHARED, line);
      settle(5);
    end else begin
      sharers = 2 + round % 7;
      run_cmd(owner, OP_READ_SHARED, line);
      for (int k = 1; k < sharers; k++) run_cmd((owner + k) % NUM_AGENTS, OP_READ_SHARED, line);
      case (round % 3)
        0: send_cmd((owner + 1) % NUM_AGENTS, OP_CLEAN_UNIQUE, line);
        1: send_cmd((owner + sharers + 2) % NUM_AGENTS, OP_READ_UNIQUE, line);
        default: begin
          send_cmd((owner + 1) % NUM_AGENTS, OP_CLEAN_UNIQUE, line);
          send_cmd(owner, OP_CLEAN_UNIQUE, line);
          send_cmd((owner + sharers + 2) % NUM_AGENTS, OP_READ_UNIQUE, line);
        end
      endcase
      settle(5);
    end
  end
  finish_test();
endtask

// Eight contended lines, the trackers overloaded
task automatic t_random_small();
  pool_small();
  net_delay_max = 40;
  issue_pm      = 60;
  start();
  qos_mix_start();
  run_random(20000);
  qos_mix_end();
  finish_test();
endtask

// Many lines at a load the trackers carry, so requests rarely meet and
// owners' WriteBacks and Evicts are not stale
task automatic t_random_large();
  pool_large(2048);
  net_delay_max = 20;
  issue_pm      = 10;
  start();
  qos_mix_start();
  run_random(20000);
  qos_mix_end();
  finish_test();
endtask

// Many lines offered well past the trackers, so most requests are retried
task automatic t_random_overload();
  pool_large(2048);
  net_delay_max = 20;
  issue_pm      = 150;
  start();
  qos_mix_start();
  run_random(15000);
  qos_mix_end();
  finish_test();
endtask

// Every channel stalled in turn and at random
task automatic t_backpressure();
  pool_small();
  for (int i = 0; i < 24; i++) pool.push_back(mk_line(50 + i, (i * 91) % NUM_SETS));
  issue_pm       = 100;
  in_skip_pct    = '{30, 30, 30};
  in_stall_pm    = 4;
  in_stall_len   = 150;
  out_depth      = 2;
  out_rtn_pct    = '{100, 40, 40, 40};
  out_stall_pm   = 4;
  out_stall_len  = 200;
  mem_ar_pct     = 40;
  mem_aw_pct     = 40;
  mem_w_pct      = 40;
  mem_r_gap_pct  = 40;
  mem_b_gap_pct  = 40;
  mem_jitter     = 80;
  mem_interleave = 1'b1;
  wd_idle        = 8000;
  start();
  run_random(15000);
  finish_test();
endtask

// Read errors and RUSER poison, poison written back through WUSER, and
// write errors, which are only logged
task automatic t_mem_errors();
  pool_small();
  for (int i = 0; i < 16; i++) pool.push_back(mk_line(70 + i, (i * 53) % NUM_SETS));
  mem_err_line[pool[0]]  = MEM_ERR_SLVERR;
  mem_err_line[pool[3]]  = MEM_ERR_POISON;
  mem_err_line[pool[10]] = MEM_ERR_SLVERR | MEM_ERR_POISON;
  mem_err_pct            = 3;
  mem_poison_pct         = 3;
  mem_bresp_err_pct      = 5;
  weight[CORE_AT]        = 20;
  weight[CORE_WB]        = 25;
  issue_pm               = 80;
  need("memory_read_errors");
  need("poisoned_responses");
  start();
  run_random(15000);
  finish_test();
endtask

// Reset in mid-traffic, requests waiting at the port when initialization
// ends, and a second reset inside initialization
task automatic t_reset_mid();
  int first_credit;
  int first_flit;
  int released;
  pool_small();
  for (int i = 0; i < 64; i++) pool.push_back(mk_line(90 + i, (i * 29) % NUM_SETS));
  issue_pm = 120;
  start();
  run_random(3000);

  for (int pass = 0; pass < 2; pass++) begin
    random_on = 1'b0;
    @(negedge clk);
    model_on = 1'b0;
    rst_n    = 1'b0;
    repeat (3 + pass * 4) @(negedge clk);
    net.reset();
    foreach (agents[a]) agents[a].reset();
    outstanding     = 0;
    out_depth_given = 1'b0;
    last_progress   = cycle;
    if (pass == 0) begin
      // Reset again partway through initialization
      rst_n = 1'b1;
      repeat (100) @(negedge clk);
      rst_n = 1'b0;
      repeat (2) @(negedge clk);
      net.reset();
      out_depth_given = 1'b0;
    end
    for (int a = 0; a < 8; a++) send_cmd(a, a % 2 != 0 ? OP_READ_UNIQUE : OP_READ_SHARED, pool[a]);
    model_start();
    model_on     = 1'b1;
    rst_n        = 1'b1;
    first_credit = -1;
    first_flit   = -1;
    released     = cycle;
    while (first_flit < 0) begin
      @(negedge clk);
      if (first_credit < 0 && lnk_in_crd_rtn[CH_REQ]) first_credit = cycle;
      if (lnk_in_valid) first_flit = cycle;
    end
    $display("tb_top: first credit %0d cycles after reset, first request %0d cycles after it",
             first_credit - released, first_flit - first_credit);
    if (first_credit < 0 || first_flit != first_credit + 1)
      fail("the first request did not follow the first credit at once");
    run_random(3000);
  end
  finish_test();
endtask

task automatic t_rand_init();
  pool_small();
  for (int i = 0; i < 32; i++) pool.push_back(mk_line(120 + i, (i * 61) % NUM_SETS));
  issue_pm = 80;
  start();
  run_random(8000);
  finish_test();
endtask

// ---- Corner cases of the requirements -------------------------------------------------
// A forward reaches an owner whose WriteBack or Evict is still in the network
task automatic t_fwd_wb_inflight();
  need("forward_to_pending_drop");
  need("writeback_sharer");
  need("writeback_stale");
  need("evict_stale");
  net_delay_max = 10;
  start();
  for (int round = 0; round < 16; round++) begin
    longint  line;
    int      owner;
    int      requester;
    int      variant;
    opcode_e drop;
    opcode_e request;
    // WriteBack met by SnpFwdShared and by SnpFwdUnique, then Evict met by
    // each, the WriteBacks from M in the first half and from E in the second
    variant   = round % 4;
    drop      = variant < 2 ? OP_WRITE_BACK : OP_EVICT;
    request   = variant == 1 || variant == 2 ? OP_READ_UNIQUE : OP_READ_SHARED;
    line      = mk_line(400 + round, (round * 11) % NUM_SETS);
    owner     = round % 8;
    requester = 16 + round % 16;
    run_cmd(owner, OP_READ_UNIQUE, line);
    if (variant < 2 && round < 8) run_store(owner, line);
    net_extra[OP_WRITE_BACK] = 200;
    net_extra[OP_EVICT]      = 200;
    send_cmd(owner, drop, line);
    repeat (5) @(negedge clk);
    send_cmd(requester, request, line);
    settle(5);
    net_extra[OP_WRITE_BACK] = 0;
    net_extra[OP_EVICT]      = 0;
  end
  finish_test();
endtask

// CleanUnique from a sharer whose copy a crossing ReadUnique invalidates
task automatic t_cu_crossing();
  net_delay_max = 10;
  need("cleanunique_as_readunique");
  start();
  for (int round = 0; round < 12; round++) begin
    longint line;
    int     a;
    int     b;
    int     c;
    line = mk_line(500 + round, (round * 17) % NUM_SETS);
    a    = round % NUM_AGENTS;
    b    = (round + 5) % NUM_AGENTS;
    c    = (round + 9) % NUM_AGENTS;
    run_cmd(a, OP_READ_SHARED, line);
    run_cmd(b, OP_READ_SHARED, line);
    if (round % 3 == 2) run_cmd(c, OP_READ_SHARED, line);
    net_extra[OP_CLEAN_UNIQUE] = 150;
    send_cmd(a, OP_CLEAN_UNIQUE, line);
    repeat (3) @(negedge clk);
    net_extra[OP_CLEAN_UNIQUE] = 0;
    case (round % 3)
      0: send_cmd(b, OP_READ_UNIQUE, line);
      1: send_cmd((round + 20) % NUM_AGENTS, OP_READ_UNIQUE, line);
      default: send_cmd(b, OP_CLEAN_UNIQUE, line);
    endcase
    settle(5);
  end
  finish_test();
endtask

// Twelve ways filled, then misses that need a victim while other requests
// wait on the victim lines
task automatic t_victim_wait();
  int     set;
  longint line[16];
  set = 77;
  foreach (line[i]) line[i] = mk_line(1 + i, set);
  net_delay_max = 8;
  need("victims");
  start();
  for (int i = 0; i < WAYS; i++) run_cmd(i, OP_READ_SHARED, line[i]);
  settle(5);
  send_cmd(12, OP_READ_SHARED, line[12]);
  send_cmd(13, OP_READ_UNIQUE, line[13]);
  send_cmd(14, OP_READ_SHARED, line[14]);
  for (int i = 0; i < WAYS; i++)
    send_cmd(16 + i, i % 2 != 0 ? OP_READ_UNIQUE : OP_READ_SHARED, line[i]);
  settle(10);
  pool_one_set(set, 16);
  net_delay_max = 2;
  mem_lat       = 10;
  issue_pm      = 200;
  active_agents = 16;
  run_random(5000);
  finish_test();
endtask

// Invalidation acks before the memory data, data before the acks, and
// FwdAck and CompAck in both orders
task automatic t_acks_early();
  net_delay_max = 3;
  need("acks_before_response");
  need("compack_before_fwdack");
  start();
  for (int phase = 0; phase < 4; phase++) begin
    mem_lat = phase == 0 ? 300 : 5;
    foreach (net_extra[i]) net_extra[i] = 0;
    case (phase)
      1: net_extra[OP_SNP_RESP] = 200;
      2: net_extra[OP_FWD_DATA] = 200;
      3: net_extra[OP_FWD_ACK] = 200;
      default: ;
    endcase
    for (int round = 0; round < 4; round++) begin
      longint line;
      line = mk_line(600 + phase * 8 + round, (phase * 8 + round) * 5 % NUM_SETS);
      if (phase < 2) begin
        for (int k = 1; k <= 4; k++) run_cmd(k + round, OP_READ_SHARED, line);
        run_cmd(20 + round, OP_READ_UNIQUE, line);
      end else begin
        run_cmd(round, OP_READ_UNIQUE, line);
        if (round % 2 != 0) run_store(round, line);
        run_cmd(20 + round, round < 2 ? OP_READ_SHARED : OP_READ_UNIQUE, line);
      end
      settle(5);
    end
  end
  foreach (net_extra[i]) net_extra[i] = 0;
  finish_test();
endtask

// Single-bit errors are corrected. Double-bit errors over a whole set give
// poisoned answers, write a dirty line with its poison, and never hang.
task automatic t_dir_ecc();
  int     set_single;
  int     set_double;
  longint line       [8];
  net_delay_max = 5;
  set_single = 301;
  set_double = 302;
  need("fenced_miss");
  need("poisoned_responses");
  start();
  for (int i = 0; i < 4; i++) run_cmd(i, OP_READ_SHARED, mk_line(1 + i, set_single));
  settle(5);
  inject_set(set_single, 1);
  for (int i = 0; i < 4; i++)
    run_cmd(8 + i, i % 2 != 0 ? OP_READ_UNIQUE : OP_READ_SHARED, mk_line(1 + i, set_single));
  settle(5);

  foreach (line[i]) line[i] = mk_line(1 + i, set_double);
  run_cmd(0, OP_READ_UNIQUE, line[0]);
  run_store(0, line[0]);
  run_cmd(1, OP_READ_SHARED, line[1]);
  settle(5);
  inject_set(set_double, 2);
  // The two held lines, then one unheld line for each empty way
  for (int way = 0; way < WAYS; way++)
    model_add(hkm_fence(cycle - 1, way < 2 ? line[way] : mk_line(100 + way, set_double)));
  run_cmd(2, OP_READ_SHARED, line[2]);
  run_cmd(3, OP_READ_UNIQUE, line[3]);
  send_atomic(4, line[4], ATOM_ADD, 1, 128'd9);
  wait_agent(4);
  run_cmd(0, OP_WRITE_BACK, line[0]);
  run_cmd(5, OP_READ_SHARED, line[0]);
  run_cmd(1, OP_EVICT, line[1]);
  run_cmd(6, OP_READ_UNIQUE, line[1]);
  finish_test();
endtask

// One fenced way: every miss in the set is poisoned, hits go on
task automatic t_fenced_set();
  int     set;
  longint line[8];
  set = 505;
  net_delay_max = 5;
  need("fenced_miss");
  start();
  foreach (line[i]) line[i] = mk_line(1 + i, set);
  run_cmd(0, OP_READ_SHARED, line[0]);
  run_cmd(1, OP_READ_UNIQUE, line[1]);
  run_store(1, line[1]);
  settle(5);
  fence_empty_way(set, mk_line(100, set));
  run_cmd(2, OP_READ_SHARED, line[2]);
  run_cmd(3, OP_READ_UNIQUE, line[3]);
  send_atomic(5, line[5], ATOM_SWAP, 0, 128'd1);
  wait_agent(5);
  run_cmd(6, OP_READ_SHARED, line[0]);
  run_cmd(7, OP_READ_SHARED, line[1]);
  run_cmd(0, OP_EVICT, line[0]);
  run_cmd(8, OP_READ_UNIQUE, line[0]);
  finish_test();
endtask

// ---- Design review cases --------------------------------------------------------------
// Only a few requests beyond the trackers, so the grant queue stays short
// and each grant overtakes its delayed Retry
task automatic t_grant_before_retry();
  mem_lat             = 50;
  net_delay_max       = 5;
  net_extra[OP_RETRY] = 400;
  stream_mode         = 1;
  global_max_out      = NUM_GEN_TRK + 6;
  issue_pm            = 500;
  need("grant_before_retry");
  start();
  run_random(4000);
  finish_test_retried();
endtask

task automatic t_grant_order();
  pool_large(1024);
  mem_lat         = 200;
  mem_jitter      = 50;
  net_delay_max   = 60;
  issue_pm        = 500;
  weight[CORE_ST] = 5;
  need("credited_requests");
  start();
  run_random(6000);
  finish_test_retried();
endtask

task automatic finish_test_retried();
  if (total_retries() == 0) fail("no request was retried, so the case was not reached");
  finish_test();
endtask

// Misses that pick a victim while a request for the victim line is
// allocated and has not looked up
task automatic t_victim_unlooked();
  pool_one_set(123, 14);
  net_delay_max   = 2;
  mem_lat         = 5;
  issue_pm        = 300;
  weight[CORE_RS] = 40;
  weight[CORE_RU] = 30;
  weight[CORE_EV] = 25;
  weight[CORE_WB] = 10;
  need("victims");
  start();
  run_random(10000);
  finish_test();
endtask

task automatic t_wb_owner();
  pool_small();
  weight[CORE_WB] = 40;
  weight[CORE_ST] = 40;
  net_delay_max   = 15;
  issue_pm        = 100;
  need("writeback_owner");
  need("writeback_owner_dirty");
  start();
  for (int round = 0; round < 8; round++) begin
    longint line;
    line = mk_line(700 + round, round * 3);
    run_cmd(round, OP_READ_UNIQUE, line);
    if (round % 2 != 0) run_store(round, line);
    send_cmd(round, OP_WRITE_BACK, line);
    send_cmd(round + 8, OP_READ_SHARED, line);
    send_cmd(round + 16, OP_READ_UNIQUE, line);
    settle(5);
  end
  run_random(8000);
  finish_test();
endtask

// A and C share a line, A's Evict completes but its Comp is late, then B
// takes the line unique
task automatic t_evict_comp();
  net_delay_max = 5;
  need("evict");
  start();
  for (int round = 0; round < 8; round++) begin
    longint line;
    line = mk_line(800 + round, round * 19);
    run_cmd(0, OP_READ_SHARED, line);
    run_cmd(2, OP_READ_SHARED, line);
    net_extra[OP_COMP] = 200;
    send_cmd(0, OP_EVICT, line);
    repeat (30) @(negedge clk);
    net_extra[OP_COMP] = 0;
    run_cmd(1, OP_READ_UNIQUE, line);
    run_store(1, line);
    settle(5);
  end
  finish_test();
endtask

// Dirty data to memory followed at once by a read of the same line
task automatic t_release_write();
  net_delay_min = 0;
  net_delay_max = 0;
  mem_lat       = 30;
  need("dirty_snoop_data");
  need("memory_writes");
  start();
  for (int round = 0; round < 16; round++) begin
    longint line;
    line = mk_line(900 + round, round * 23);
    run_cmd(1, OP_READ_UNIQUE, line);
    run_store(1, line);
    case (round % 3)
      0: begin
        send_cmd(2, OP_READ_SHARED, line);
        send_cmd(3, OP_READ_UNIQUE, line);
      end
      1: begin
        send_cmd(1, OP_WRITE_BACK, line);
        send_cmd(2, OP_READ_SHARED, line);
      end
      default: begin
        send_atomic(2, line, ATOM_ADD, round % 8, 128'd1);
        send_cmd(3, OP_READ_SHARED, line);
      end
    endcase
    settle(2);
  end
  finish_test();
endtask

// Twelve contended lines fill a set while other agents stream misses into it
task automatic t_set_full();
  int set;
  int worst;
  set = 640;
  pool_one_set(set, WAYS);
  // Few enough requests that the trackers never fill, so the wait measured
  // is the set's and not a Retry's
  stream_mode     = 2;
  stream_from     = 16;
  cold_set        = set;
  agent_max_out   = 1;
  net_delay_max   = 4;
  mem_lat         = 20;
  issue_pm        = 300;
  weight[CORE_EV] = 2;
  weight[CORE_WB] = 2;
  need("victims");
  start();
  run_random(10000);
  worst = 0;
  for (int a = 16; a < NUM_AGENTS; a++) if (agents[a].max_wait > worst) worst = agents[a].max_wait;
  $display("tb_top: set_full worst miss latency %0d cycles", worst);
  finish_test();
endtask

task automatic t_dirty_stream();
  int cycles;
  stream_mode    = 3;
  global_max_out = 48;
  net_delay_max  = 2;
  issue_pm       = 1000;
  start();
  random_on = 1'b1;
  repeat (2000) @(negedge clk);
  meas_aw = 0;
  meas_on = 1'b1;
  cycles  = cycle;
  repeat (6000) @(negedge clk);
  meas_on   = 1'b0;
  random_on = 1'b0;
  $display("tb_top: dirty stream %0d line writes in %0d cycles", meas_aw, cycle - cycles);
  finish_test();
endtask

// ---- Decisions cases ------------------------------------------------------------------
// Dirty data replaces the line's poison in both directions
task automatic t_dirty_poison();
  longint line;
  net_delay_max = 5;
  need("dirty_snoop_data");
  need("poisoned_responses");
  start();
  for (int round = 0; round < 4; round++) begin
    line = mk_line(1000 + round, round * 31);
    run_cmd(0, OP_READ_UNIQUE, line);
    run_store(0, line);
    mem_err_line[line] = MEM_ERR_POISON;
    if (round % 2 != 0) send_atomic(1, line, ATOM_ADD, 0, 128'd1);
    else run_cmd(1, OP_READ_SHARED, line);
    settle(5);
    run_cmd(2, OP_READ_UNIQUE, line);
    if (agents[2].state_of(line) != ST_I) run_store(2, line);
    mem_err_line.delete(line);
    send_atomic(3, line, ATOM_SWAP, 1, 128'd2);
    settle(5);
    run_cmd(4, OP_READ_SHARED, line);
  end
  finish_test();
endtask

// Requests the home must refuse: bad opcode, wrong slice and reads from the
// recorded owner
task automatic t_req_errors();
  longint line;
  net_delay_max = 3;
  need("owner_error");
  need("bad_request");
  start();
  line = mk_line(1100, 40);
  run_cmd(0, opcode_e'(5'h07), line);
  run_cmd(0, OP_READ_SHARED, longint'(make_line(tag_t'(1100), set_t'(41), slice_t'(slice + 1))));
  run_cmd(1, OP_READ_UNIQUE, line);
  run_cmd(1, OP_READ_SHARED, line);
  run_cmd(1, OP_READ_UNIQUE, line);
  run_cmd(1, OP_CLEAN_UNIQUE, line);
  run_store(1, line);
  run_cmd(1, OP_READ_SHARED, line);
  settle(5);
  run_cmd(2, OP_READ_SHARED, line);
  finish_test();
endtask

task automatic t_atomics();
  longint line;
  net_delay_max = 5;
  need("atomic");
  start();
  for (int op = 0; op < 7; op++) begin
    for (int holder = 0; holder < 4; holder++) begin
      line = mk_line(1200 + op * 4 + holder, op * 4 + holder);
      case (holder)
        1: begin
          run_cmd(1, OP_READ_SHARED, line);
          run_cmd(2, OP_READ_SHARED, line);
        end
        2: run_cmd(1, OP_READ_SHARED, line);
        3: begin
          run_cmd(1, OP_READ_UNIQUE, line);
          run_store(1, line);
        end
        default: ;
      endcase
      // CAS succeeds in holder cases 0 and 2, which compare with the unchanged
      // word, and fails in cases 1 and 3
      send_atomic(holder == 1 ? 2 : 0, line, atom_op_e'(op), holder * 2, {
                  64'h8000_0000_0000_0001,
                  holder % 2 != 0 ? 64'h5 : 64'(mem_init_value(line) >> (holder * 128))
                  });
      settle(5);
    end
  end
  finish_test();
endtask

// ---- Stray responses ---------------------------------------------------------------------
// Every inbound channel holds its full depth of credits once the link is idle
task automatic check_credits(string when);
  int depth[3];
  depth = '{IN_REQ_DEPTH, IN_RSP_DEPTH, IN_DAT_DEPTH};
  for (int ch = 0; ch < 3; ch++)
    if (net.in_credit[ch] != depth[ch])
      tb_error(
          $sformatf(
          "%s: %s credits expected %0d seen %0d", when, chan_e'(ch), depth[ch], net.in_credit[ch]));
endtask

// A response or data message no tracker expects, announced to the model so
// it checks that the home drops it
task automatic send_stray(int agent, opcode_e op, int htid, int txn, longint line, bit [63:0] fill);
  tb_flit_t f;
  bit       data_msg;
  data_msg = op == OP_SNP_RESP_DATA || op == OP_FWD_ACK_DATA || op == OP_WRITE_DATA;
  f = agents[agent].make(op, data_msg ? CH_DAT : CH_RSP, HOME, line);
  f.hdr.htid = tid_t'(htid);
  if (op == OP_COMP_ACK || op == OP_WRITE_DATA) f.hdr.txn = txn_t'(txn);
  if (op == OP_WRITE_DATA) f.hdr.state = ST_M;
  model_add(hkm_expect_agent_fault(cycle, agent));
  if (data_msg) agents[agent].send_line(f, {8{fill}}, fill[0]);
  else agents[agent].send(f);
endtask

function automatic opcode_e stray_op(int index);
  opcode_e ops[6];
  ops = '{OP_COMP_ACK, OP_SNP_RESP, OP_FWD_ACK, OP_SNP_RESP_DATA, OP_FWD_ACK_DATA, OP_WRITE_DATA};
  return ops[index%6];
endfunction

// Strays of every kind while no tracker is busy, then a burst deeper than the
// inbound buffers. The home drops each one and returns its credit, and the
// line they name is served as before.
task automatic t_stray_response();
  longint line;
  net_delay_max = 3;
  need("dropped_strays");
  start();
  line = mk_line(1150, 42);
  run_cmd(0, OP_READ_UNIQUE, line);
  run_store(0, line);
  settle(5);

  for (int i = 0; i < 6; i++)
    send_stray(2 + i, stray_op(i), NUM_TRK - 1 - i, 77 + i, line, 64'hdead_0000 + 64'(i));
  settle(5);
  check_credits("after strays to an idle home");

  for (int i = 0; i < 2 * IN_RSP_DEPTH; i++)
    send_stray(8 + i % 8, stray_op(i), i * 5 % NUM_TRK, i, mk_line(1151 + i % 3, 42), 64'(i));
  settle(5);
  check_credits("after a burst of strays");

  for (int i = 0; i < 2 * IN_RSP_DEPTH; i++) send_cmd(4 + i, OP_READ_SHARED, line);
  finish_test();
endtask

// Strays from agents that take no part in the traffic, so no tracker expects
// anything from them, with any tracker index, while trackers are busy. Only
// the kinds selected by +stray_kinds (a bit per kind, all by default) are sent.
task automatic t_stray_live();
  hk_tb_rng rng;
  int       sent;
  int       kinds;
  int       kind;
  rng = new(seed, 3100);
  if (!$value$plusargs("stray_kinds=%d", kinds)) kinds = 63;
  net_delay_max = 3;
  pool_small();
  active_agents = 16;
  issue_pm      = 80;
  need("dropped_strays");
  start();
  random_on = 1'b1;
  sent      = 0;
  repeat (4000) begin
    @(negedge clk);
    kind = rng.range(0, 5);
    if (rng.pct(5) && kinds[kind]) begin
      send_stray(24 + rng.range(0, 7), stray_op(kind), rng.range(0, NUM_TRK - 1), rng.range(0, 255),
                 pool[rng.range(0, pool.size()-1)], rng.next64());
      sent++;
    end
  end
  random_on = 1'b0;
  $display("tb_top: %0d strays under traffic", sent);
  settle(5);
  check_credits("after strays under traffic");
  finish_test();
endtask

// ---- Claims, victim window and write buffer bypass ---------------------------------------
// The first request for a line from an agent accepted at or after a cycle, -1
// when there is none
function automatic int accepted_at(int agent, opcode_e op, longint line, int after);
  foreach (accept_log[i])
  if (accept_log[i].cycle >= after && accept_log[i].src == agent && accept_log[i].op == op &&
        accept_log[i].line == line)
    return accept_log[i].cycle;
  return -1;
endfunction

// The first commit of a line to E with this owner at or after a cycle
function automatic int commit_index(longint line, int owner, int after);
  foreach (commit_log[i])
  if (commit_log[i].cycle >= after && commit_log[i].line == line &&
        commit_log[i].state == int'(DIR_E) && commit_log[i].owner == owner)
    return i;
  return -1;
endfunction

// Twelve lines in one set: line shared_index in S (agents 0 and 1), the others
// in E, owned by agents 2 to 12
task automatic fill_set(int set, int tag, int shared_index, output longint lines[WAYS]);
  int owner;
  foreach (lines[i]) lines[i] = mk_line(tag + i, set);
  run_cmd(0, OP_READ_SHARED, lines[shared_index]);
  run_cmd(1, OP_READ_SHARED, lines[shared_index]);
  owner = 2;
  foreach (lines[i]) begin
    if (i == shared_index) continue;
    send_cmd(owner, OP_READ_UNIQUE, lines[i]);
    owner++;
  end
  settle(5);
endtask

// Every way of a set is held by a long transaction and one holds an S entry.
// Two misses to new lines of the set arrive one cycle apart: one claims the S
// way, the other another way, or it waits. Acks are slow, so the set stays full.
task automatic t_claim_two();
  longint lines        [WAYS];
  longint miss         [   2];
  int     agent        [   2];
  int     hold;
  int     shared_index;
  int     accepted     [   2];
  int     index        [   2];
  int     last;
  int     first_ack;
  int     on_shared;
  int     looked;
  string  way_kind;
  need("victims");
  net_delay_max = 3;
  mem_lat       = 20;
  start();
  log_on = 1'b1;
  for (int round = 0; round < 4; round++) begin
    int set;
    set          = 700 + round * 37;
    shared_index = (round * 5) % WAYS;
    fill_set(set, 10, shared_index, lines);

    // Holders: a ReadShared keeps the S entry, forwarding ReadUniques keep E
    net_extra[OP_COMP_ACK]     = 800;
    net_extra[OP_FWD_ACK]      = 800;
    net_extra[OP_FWD_ACK_DATA] = 800;
    hold                       = cycle;
    foreach (lines[i])
    send_cmd(20 + i, i == shared_index ? OP_READ_SHARED : OP_READ_UNIQUE, lines[i]);
    looked = 0;
    for (int wait_cycles = 0; wait_cycles < 300 && looked < WAYS; wait_cycles++) begin
      @(negedge clk);
      looked = 0;
      foreach (lines[i])
      if (commit_index(lines[i], i == shared_index ? -1 : 20 + i, hold) >= 0) looked++;
      foreach (commit_log[k])
      if (commit_log[k].cycle >= hold && commit_log[k].line == lines[shared_index] &&
            commit_log[k].state == int'(DIR_S))
        looked++;
    end
    if (looked != WAYS)
      fail($sformatf("round %0d: %0d of %0d holders committed", round, looked, WAYS));
    repeat (10) @(negedge clk);

    // The two misses reach the port together and are accepted one after the other
    agent[0]      = 14 + round % 2;
    agent[1]      = 15 - round % 2;
    miss[0]       = mk_line(10 + WAYS, set);
    miss[1]       = mk_line(11 + WAYS, set);
    net_delay_min = 1;
    net_delay_max = 1;
    send_cmd(agent[0], OP_READ_SHARED, miss[0]);
    send_cmd(agent[1], round < 2 ? OP_READ_SHARED : OP_READ_UNIQUE, miss[1]);
    repeat (4) @(negedge clk);
    net_delay_min = 0;
    net_delay_max = 3;
    wait_idle();
    foreach (net_extra[i]) net_extra[i] = 0;

    // The case: both misses accepted one cycle apart while every holder waited
    // for its acks
    foreach (miss[m])
    accepted[m] = accepted_at(agent[m], m == 1 && round >= 2 ? OP_READ_UNIQUE : OP_READ_SHARED,
                              miss[m], hold);
    if (accepted[0] < 0 || accepted[1] < 0 || (accepted[0] - accepted[1] != 1 &&
                                               accepted[1] - accepted[0] != 1))
      fail($sformatf(
           "round %0d: misses accepted in cycles %0d and %0d, expected one cycle apart",
           round,
           accepted[0],
           accepted[1]
           ));
    last = accepted[0] > accepted[1] ? accepted[0] : accepted[1];
    first_ack = -1;
    foreach (accept_log[k])
    if (accept_log[k].cycle >= hold && first_ack < 0 &&
          (accept_log[k].op == OP_COMP_ACK || accept_log[k].op == OP_FWD_ACK ||
           accept_log[k].op == OP_FWD_ACK_DATA)) begin
      foreach (lines[i]) if (accept_log[k].line == lines[i]) first_ack = accept_log[k].cycle;
    end
    if (first_ack >= 0 && first_ack <= last + 8)
      fail($sformatf(
           "round %0d: a holder ack arrived in cycle %0d, before the misses looked up (cycle %0d)",
           round,
           first_ack,
           last
           ));

    // Each miss installed in place of a held line, after that line's holder
    // ended, and exactly one of them took the S way
    on_shared = 0;
    foreach (miss[m]) begin
      int slot;
      index[m] = commit_index(miss[m], agent[m], accepted[m]);
      if (index[m] < 0) fail($sformatf("round %0d: no commit of miss %0d", round, m));
      if (!commit_log[index[m]].victim)
        fail($sformatf("round %0d: miss %0d installed without a victim", round, m));
      slot = -1;
      foreach (lines[i]) if (lines[i] == commit_log[index[m]].victim_line) slot = i;
      if (slot < 0)
        fail($sformatf(
             "round %0d: miss %0d took the way of line %0h, expected a held line of the set",
             round,
             m,
             commit_log[index[m]].victim_line
             ));
      if (commit_log[index[m]].cycle <= first_ack)
        fail($sformatf(
             "round %0d: miss %0d installed in cycle %0d while every way was held (first ack %0d)",
             round,
             m,
             commit_log[index[m]].cycle,
             first_ack
             ));
      if (slot == shared_index) on_shared++;
      way_kind = slot == shared_index ? "the S" : "an E";
      $display("tb_top: claim_two round %0d miss %0d accepted %0d installed %0d over %s line %0h",
               round, m, accepted[m], commit_log[index[m]].cycle, way_kind,
               commit_log[index[m]].victim_line);
    end
    if (commit_log[index[0]].victim_line == commit_log[index[1]].victim_line)
      fail(
          $sformatf(
          "round %0d: both misses took the way of line %0h", round, commit_log[index[0]].victim_line
          ));
    if (on_shared != 1)
      fail($sformatf("round %0d: %0d misses took the S way, expected exactly one", round, on_shared
           ));
    settle(5);
  end
  finish_test();
endtask

// A miss whose victim, the only S line of a full set, gets a new request
// accepted a few cycles before or after the miss: the victim choice must
// notice the request (busy mask, or the CAM check and a replay) or the
// request must wait behind the recall.
task automatic t_victim_window();
  longint  lines         [WAYS];
  longint  miss;
  int      accepted_miss;
  int      accepted_late;
  int      index;
  int      offset;
  int      seen          [int];
  int      redirected;
  opcode_e late_op;
  int      late_agent;
  string   victim_kind;
  net_delay_max = 3;
  mem_lat       = 30;
  need("victims");
  start();
  log_on     = 1'b1;
  redirected = 0;
  for (int round = 0; round < 2 * 11; round++) begin
    int set;
    int start_cycle;
    offset = -3 + round % 11;
    set    = 1200 + round * 29;
    fill_set(set, 20, 0, lines);
    miss = mk_line(20 + WAYS, set);
    case (round % 3)
      0: begin
        late_op    = OP_READ_SHARED;
        late_agent = 15;
      end
      1: begin
        late_op    = OP_READ_UNIQUE;
        late_agent = 15;
      end
      default: begin
        late_op    = OP_EVICT;
        late_agent = 1;
      end
    endcase

    // Zero network delay: a command is accepted one cycle after its issue
    net_delay_max = 0;
    start_cycle   = cycle;
    if (offset < 0) begin
      send_cmd(late_agent, late_op, lines[0]);
      repeat (-offset) @(negedge clk);
      send_cmd(14, OP_READ_SHARED, miss);
    end else begin
      send_cmd(14, OP_READ_SHARED, miss);
      repeat (offset) @(negedge clk);
      send_cmd(late_agent, late_op, lines[0]);
    end
    wait_idle();
    net_delay_max = 3;

    accepted_miss = accepted_at(14, OP_READ_SHARED, miss, start_cycle);
    accepted_late = accepted_at(late_agent, late_op, lines[0], start_cycle);
    index         = commit_index(miss, 14, start_cycle);
    if (accepted_miss < 0 || accepted_late < 0 || index < 0 || !commit_log[index].victim)
      fail($sformatf(
           "round %0d: miss accepted %0d, late request accepted %0d, install %0d",
           round,
           accepted_miss,
           accepted_late,
           index
           ));
    seen[accepted_late-accepted_miss] = 1;
    if (accepted_late > accepted_miss && commit_log[index].victim_line != lines[0]) redirected++;
    victim_kind = commit_log[index].victim_line == lines[0] ? "the S line" : "an E line";
    $display(
        "tb_top: victim_window offset %0d: %s accepted %0d, miss accepted %0d, installed %0d over %s",
        accepted_late - accepted_miss, late_op.name(), accepted_late, accepted_miss,
        commit_log[index].cycle, victim_kind);
    settle(5);
  end
  for (int o = -3; o <= 3; o++)
    if (o != 0 && !seen.exists(o)) fail($sformatf("no request was accepted at offset %0d", o));
  if (redirected == 0)
    fail(
        "no later request turned the miss away from the S line, so the victim check was not reached");
  finish_test();
endtask

// ---- Parked flits -------------------------------------------------------------------
// Flits taken out of the network so that the transaction waiting for them
// keeps its line until the test lets them go
tb_flit_t parked[$];

function automatic int park_flits(opcode_e op, int src);
  int found;
  found = 0;
  for (int slot = 0; slot < WHEEL; slot++) begin
    for (int k = net.wheel[slot].size() - 1; k >= 0; k--) begin
      if (net.wheel[slot][k].hdr.opcode == op && net.wheel[slot][k].src == src) begin
        parked.push_back(net.wheel[slot][k]);
        net.wheel[slot].delete(k);
        net.in_flight--;
        found++;
      end
    end
  end
  return found;
endfunction

// Called at the falling edge: the flits reach the home port at the next
// rising edge, as a command issued now would
function automatic void unpark_line(longint line);
  for (int k = parked.size() - 1; k >= 0; k--) begin
    if (longint'(addr_line(parked[k].hdr.addr)) == line) begin
      net.wheel[cycle%WHEEL].push_back(parked[k]);
      net.in_flight++;
      parked.delete(k);
    end
  end
endfunction

function automatic void unpark_all();
  foreach (parked[k]) begin
    net.wheel[cycle%WHEEL].push_back(parked[k]);
    net.in_flight++;
  end
  parked.delete();
endfunction

// Eleven ways of a set are held by ReadUniques whose CompAck is parked, and
// the twelfth by a ReadShared of line Y, the only S entry, whose CompAck is
// parked too. A miss in the set then claims Y's way. Y's CompAck and an
// Evict of Y from its other sharer are sent at swept offsets from the miss,
// so that in some round Y's head ends in the claim's P5 cycle while the Evict
// is allocated. The claim must then replay, else the Evict and the claim's
// recall both become heads of Y. The request is an Evict because it needs no
// way: a read that missed after the recall would find every way of the set
// in E and held, and could claim a way whose head never ends.
localparam int CLAIM_ACK_STEPS = 9;
localparam int CLAIM_REQ_STEPS = 8;

task automatic t_claim_release();
  localparam int OWNER = WAYS;
  localparam int HOLDER = WAYS + 1;
  localparam int MISSER = WAYS + 2;
  longint held       [WAYS-1];
  int     set;
  int     request_first;
  int     recall_first;
  int     pairs      [int];
  set = 1500;
  net_delay_min = 0;
  net_delay_max = 0;
  mem_lat       = 20;
  need("victims");
  need("readshared_forward");
  need("evict");
  start();
  log_on = 1'b1;

  // Held ways for the whole test
  net_extra[OP_COMP_ACK] = MAX_DELAY;
  foreach (held[i]) begin
    held[i] = mk_line(40 + i, set);
    send_cmd(1 + i, OP_READ_UNIQUE, held[i]);
  end
  foreach (held[i]) wait_agent(1 + i);
  foreach (held[i])
  if (park_flits(OP_COMP_ACK, 1 + i) != 1)
    fail($sformatf("no CompAck of agent %0d to park", 1 + i));
  net_extra[OP_COMP_ACK] = 0;

  request_first = 0;
  recall_first  = 0;
  for (int round = 0; round < CLAIM_ACK_STEPS * CLAIM_REQ_STEPS; round++) begin
    longint line_y;
    longint miss;
    int     ack_at;
    int     request_at;
    int     mark;
    int     miss_seen;
    int     ack_seen;
    int     request_seen;
    int     request_commit;
    int     install;
    string  order;
    ack_at     = round % CLAIM_ACK_STEPS;
    request_at = 1 + round / CLAIM_ACK_STEPS;
    line_y     = mk_line(100 + round, set);
    miss       = mk_line(400 + round, set);

    // Y in S with its head waiting for the parked CompAck
    run_cmd(OWNER, OP_READ_SHARED, line_y);
    net_extra[OP_COMP_ACK] = MAX_DELAY;
    run_cmd(HOLDER, OP_READ_SHARED, line_y);
    if (park_flits(OP_COMP_ACK, HOLDER) != 1)
      fail($sformatf("round %0d: no CompAck of line %0h to park", round, line_y));
    net_extra[OP_COMP_ACK] = 0;
    settle(4);

    // The miss, the end of Y's head and the Evict of Y
    mark = cycle;
    for (int step = 0; step <= CLAIM_REQ_STEPS; step++) begin
      if (step == 0) send_cmd(MISSER, OP_READ_SHARED, miss);
      if (step == ack_at) unpark_line(line_y);
      if (step == request_at) send_cmd(OWNER, OP_EVICT, line_y);
      @(negedge clk);
    end
    wait_idle();

    // Acceptance offsets at the port, and whether the Evict committed on Y
    // before the miss installed over it. After the recall it finds Y gone and
    // commits nothing.
    miss_seen    = accepted_at(MISSER, OP_READ_SHARED, miss, mark);
    ack_seen     = accepted_at(HOLDER, OP_COMP_ACK, line_y, mark);
    request_seen = accepted_at(OWNER, OP_EVICT, line_y, mark);
    if (miss_seen < 0 || ack_seen < 0 || request_seen < 0)
      fail($sformatf(
           "round %0d: miss accepted %0d, CompAck %0d, request %0d",
           round,
           miss_seen,
           ack_seen,
           request_seen
           ));
    request_commit = -1;
    install        = -1;
    foreach (commit_log[k]) begin
      if (commit_log[k].cycle < mark) continue;
      if (request_commit < 0 && commit_log[k].line == line_y) request_commit = commit_log[k].cycle;
      if (install < 0 && commit_log[k].line == miss && commit_log[k].victim &&
          commit_log[k].victim_line == line_y)
        install = commit_log[k].cycle;
    end
    if (install < 0) fail($sformatf("round %0d: the miss did not install over Y", round));
    if (request_commit >= 0 && request_commit < install) begin
      request_first++;
      order = "the Evict";
    end else begin
      recall_first++;
      order = "the recall";
    end
    pairs[(ack_seen-miss_seen)*100+request_seen-miss_seen] = 1;
    $display("tb_top: claim_release round %0d: CompAck at %0d, Evict at %0d from the miss, %s%s",
             round, ack_seen - miss_seen, request_seen - miss_seen, order, " first on Y");
    settle(2);
  end

  $display("tb_top: claim_release: Evict first %0d, recall first %0d, %0d offset pairs",
           request_first, recall_first, pairs.num());
  if (request_first == 0 || recall_first == 0)
    fail("the sweep did not span the claim's decision: one order never occurred");
  unpark_all();
  finish_test();
endtask

// WriteBack of a dirty line followed at once by ReadShared of the line from
// another agent, over many lines and several passes, with memory slow to take
// writes: the read must see the write still in the write buffer.
task automatic t_wb_stream_bypass();
  localparam int LINES = 48;
  localparam int PASSES = 4;
  longint   lines       [LINES];
  int       holder;
  int       reader;
  int       pairs;
  int       tight;
  int       start_cycle;
  hk_tb_rng rng;
  rng = new(seed, 3200);
  need("writeback_owner_dirty");
  net_delay_min = 0;
  net_delay_max = 0;
  mem_lat       = 40;
  mem_aw_pct    = 8;
  mem_w_pct     = 8;
  start();
  log_on = 1'b1;
  foreach (lines[i]) begin
    lines[i] = mk_line(1400 + i / 16, (i * 53 + 7) % NUM_SETS);
    bypass_watch[lines[i]] = 1'b1;
    send_cmd(i % NUM_AGENTS, OP_READ_UNIQUE, lines[i]);
  end
  wait_idle();
  pairs = 0;
  tight = 0;
  for (int pass = 0; pass < PASSES; pass++) begin
    // A read that overtook its WriteBack was forwarded and left the next
    // holder in S, which must take the line unique before its store
    foreach (lines[i]) begin
      holder = (i + pass * 7) % NUM_AGENTS;
      if (agents[holder].state_of(lines[i]) == ST_S) send_cmd(holder, OP_READ_UNIQUE, lines[i]);
    end
    wait_idle();
    foreach (lines[i]) send_store((i + pass * 7) % NUM_AGENTS, lines[i]);
    wait_idle();
    start_cycle = cycle;
    foreach (lines[i]) begin
      holder = (i + pass * 7) % NUM_AGENTS;
      reader = (i + pass * 7 + 7) % NUM_AGENTS;
      send_cmd(holder, OP_WRITE_BACK, lines[i]);
      @(negedge clk);
      send_cmd(reader, OP_READ_SHARED, lines[i]);
      // Gaps long enough that the link is seldom busy when the pair arrives
      repeat (rng.range(6, 12)) @(negedge clk);
    end
    wait_idle();
    foreach (lines[i]) begin
      int wb;
      int rs;
      holder = (i + pass * 7) % NUM_AGENTS;
      reader = (i + pass * 7 + 7) % NUM_AGENTS;
      wb = accepted_at(holder, OP_WRITE_BACK, lines[i], start_cycle);
      rs = accepted_at(reader, OP_READ_SHARED, lines[i], start_cycle);
      if (wb < 0 || rs < 0)
        fail($sformatf("pass %0d line %0d: a request was never accepted", pass, i));
      pairs++;
      if (rs == wb + 1) tight++;
    end
  end
  $display(
      "tb_top: wb_stream_bypass %0d pairs, %0d read the cycle after the WriteBack, %0d of %0d reads served ahead of memory",
      pairs, tight, bypass_served, bypass_checked);
  if (tight < pairs / 2)
    fail($sformatf("only %0d of %0d reads followed their WriteBack at once", tight, pairs));
  if (bypass_served < pairs / 4)
    fail($sformatf(
         "only %0d reads were served while memory held older data, so the bypass was not reached",
         bypass_served
         ));
  finish_test();
endtask

// ---- Targets ------------------------------------------------------------------------------
task automatic t_latency();
  longint line      [3];
  int     read_lat;
  int     snoop_lat;
  int     fwd_lat;
  foreach (line[i]) line[i] = mk_line(1300 + i, 400 + i);
  net_delay_max = 0;
  start();
  repeat (20) @(negedge clk);

  probe_req = -1;
  probe_ar  = -1;
  probe_snp = -1;
  probe_on  = 1'b1;
  run_cmd(0, OP_READ_SHARED, line[0]);
  probe_on = 1'b0;
  read_lat = probe_ar - probe_req;

  run_cmd(1, OP_READ_SHARED, line[1]);
  run_cmd(2, OP_READ_SHARED, line[1]);
  run_cmd(3, OP_READ_SHARED, line[2]);
  settle(20);

  probe_req = -1;
  probe_ar  = -1;
  probe_snp = -1;
  probe_on  = 1'b1;
  run_cmd(4, OP_READ_UNIQUE, line[1]);
  probe_on  = 1'b0;
  snoop_lat = probe_snp - probe_req;
  settle(20);

  probe_req = -1;
  probe_ar  = -1;
  probe_snp = -1;
  probe_on  = 1'b1;
  run_cmd(5, OP_READ_SHARED, line[2]);
  probe_on = 1'b0;
  fwd_lat  = probe_snp - probe_req;

  if (probe_req < 0 || read_lat < 0 || snoop_lat < 0 || fwd_lat < 0)
    fail($sformatf(
         "latency probes incomplete: read %0d snoop %0d forward %0d", read_lat, snoop_lat, fwd_lat
         ));
  target($sformatf("latency_mem_read %0d 7", read_lat), verdict(read_lat <= 7));
  target($sformatf("latency_snoop %0d 7", snoop_lat), verdict(snoop_lat <= 7));
  target($sformatf("latency_forward %0d 7", fwd_lat), verdict(fwd_lat <= 7));
  finish_test();
endtask

// All agents take one line unique while traffic to other lines keeps the
// trackers full
task automatic t_fairness();
  pool_large(4096);
  hot_line        = mk_line(1, 1);
  hot_on          = 1'b1;
  agent_max_out   = MAX_AGENT_REQ;
  issue_pm        = 600;
  net_delay_max   = 10;
  weight[CORE_CU] = 5;
  weight[CORE_AT] = 0;
  start();
  run_random(20000);
  hot_on = 1'b0;
  $display("tb_top: fairness %0d hot completions, %0d hot retries, %0d retries in all", hot_done,
           hot_retries, total_retries());
  $display("tb_top: fairness figure of the model %0d", hkm_max_retry_wait());
  if (hot_retries == 0) fail("no request on the hot line was retried");
  target($sformatf("fairness_max_wait %0d 32", hot_wait_max), verdict(hot_wait_max <= 32));
  finish_test();
endtask

// Read data busy over a window, cold, warm and overloaded
task automatic stream_phase(string name, int mode, int limit);
  int start_cycle;
  int percent;
  stream_mode    = mode;
  global_max_out = limit;
  random_on      = 1'b1;
  repeat (1500) @(negedge clk);
  meas_rbusy  = 0;
  meas_on     = 1'b1;
  start_cycle = cycle;
  repeat (6000) @(negedge clk);
  meas_on   = 1'b0;
  random_on = 1'b0;
  percent   = meas_rbusy * 100 / (cycle - start_cycle);
  target($sformatf("%s %0d 90", name, percent), verdict(percent >= 90));
  wait_idle();
endtask

task automatic t_stream();
  net_delay_max = 2;
  issue_pm      = 1000;
  start();
  stream_phase("stream_cold_rdata_busy", 1, 48);
  stream_phase("stream_warm_rdata_busy", 2, 48);
  stream_phase("stream_overload_rdata_busy", 1, NUM_AGENTS * MAX_AGENT_REQ);
  finish_test();
endtask

// ---- LP64 sharer field -------------------------------------------------------------
task automatic need_lp64();
  if (!LP64) fail("an LP64 case run on a build of fewer agents");
endtask

// ReadShared from each agent in turn, the first a miss
task automatic share_line(longint line, int agents_in[$]);
  foreach (agents_in[i]) run_cmd(agents_in[i], OP_READ_SHARED, line);
endtask

// A coarse S entry with the group bits of mask set, at least five, from one
// sharer per group (the agent at offset within the group)
task automatic make_coarse(longint line, bit [7:0] mask, int offset);
  int sharers[$];
  for (int g = 0; g < 8; g++) if (mask[g]) sharers.push_back(g * 8 + offset);
  if (sharers.size() < 5) fail($sformatf("make_coarse: %0d groups do not overflow the slots", sharers.size()));
  share_line(line, sharers);
endtask

// Pointer slots filled, freed and refilled, the fifth sharer turning the entry
// coarse, and every request that can meet a coarse entry: ReadShared from a
// new group, Evict, CleanUnique, ReadUnique from inside and outside the set
// groups and Atomic, each of the last four returning the entry to pointer mode.
task automatic t_coarse_modes();
  need_lp64();
  net_delay_max = 6;
  need("coarse_conversions");
  need("pointer_returns");
  need("coarse_invalidations");
  need("cleanunique_coarse");
  need("evict_coarse");
  need("coarse_atomics");
  start();
  for (int round = 0; round < 10; round++) begin
    longint line;
    int     base;
    line = mk_line(1500 + round, (round * 41 + 3) % NUM_SETS);
    base = (round * 3) % 8;

    // Slots 0 to 3, slot 1 freed by an Evict and taken again
    share_line(line, {base, base + 9, base + 18, base + 27});
    run_cmd(base + 9, OP_EVICT, line);
    run_cmd(base + 36, OP_READ_SHARED, line);
    // Fifth sharer, then a ReadShared from a group not yet set
    run_cmd(base + 45, OP_READ_SHARED, line);
    run_cmd((base + 54) % NUM_AGENTS, OP_READ_SHARED, line);
    settle(5);

    case (round % 5)
      0: begin
        run_cmd(base + 18, OP_EVICT, line);
        run_cmd(base + 27, OP_CLEAN_UNIQUE, line);
      end
      1: run_cmd(base + 36, OP_CLEAN_UNIQUE, line);
      2: run_cmd((base + 63) % NUM_AGENTS, OP_READ_UNIQUE, line);
      3: run_cmd(base + 1, OP_READ_UNIQUE, line);
      default: begin
        send_atomic(base + 2, line, atom_op_e'(round % 7), round % 8, {64'd5, 64'd11});
        wait_agent(base + 2);
      end
    endcase
    settle(5);

    // Pointer mode again: a forward, then more sharers in slots
    run_cmd((base + 50) % NUM_AGENTS, OP_READ_SHARED, line);
    run_cmd((base + 13) % NUM_AGENTS, OP_READ_SHARED, line);
    run_cmd((base + 22) % NUM_AGENTS, OP_READ_UNIQUE, line);
    settle(5);
  end
  finish_test();
endtask

// Acks of a coarse invalidation before the requester's memory data, and the
// data before the acks
task automatic t_coarse_acks_early();
  need_lp64();
  net_delay_max = 3;
  need("coarse_invalidations");
  need("coarse_acks_before_data");
  start();
  for (int phase = 0; phase < 2; phase++) begin
    mem_lat = phase == 0 ? 400 : 5;
    net_extra[OP_SNP_RESP] = phase == 0 ? 0 : 300;
    for (int round = 0; round < 4; round++) begin
      longint line;
      line = mk_line(1600 + phase * 8 + round, (phase * 8 + round) * 13 % NUM_SETS);
      make_coarse(line, 8'hff >> round, round);
      settle(5);
      if (round % 2 == 0) run_cmd(63 - round, OP_READ_UNIQUE, line);
      else run_cmd(round, OP_CLEAN_UNIQUE, line);
      settle(5);
    end
  end
  foreach (net_extra[i]) net_extra[i] = 0;
  finish_test();
endtask

// An invalidation that needs 64 acks: every group set, then an Atomic or a
// victim recall, with slow acks and a request on the line right behind it. A
// count that wraps releases the line early, and the request then commits
// beside live copies.
task automatic t_coarse_all_acks();
  longint lines[WAYS];
  longint miss;
  int     set;
  need_lp64();
  net_delay_max = 4;
  need("coarse_atomics");
  need("coarse_recalls");
  start();
  for (int round = 0; round < 4; round++) begin
    longint line;
    line = mk_line(1700 + round, 900 + round);
    make_coarse(line, 8'hff, round);
    settle(5);
    net_extra[OP_SNP_RESP] = 150;
    send_atomic(3 + round, line, ATOM_ADD, round, 128'd1);
    repeat (20) @(negedge clk);
    send_cmd(40 + round, OP_READ_UNIQUE, line);
    settle(5);
    net_extra[OP_SNP_RESP] = 0;
    if (model_stat("max_acks") != NUM_AGENTS)
      fail($sformatf("round %0d: largest ack count %0d, expected %0d", round,
                     model_stat("max_acks"), NUM_AGENTS));
  end

  // Victim recall: the only S entry of a full set has every group set
  for (int round = 0; round < 2; round++) begin
    set = 950 + round;
    foreach (lines[i]) lines[i] = mk_line(1800 + i, set);
    make_coarse(lines[0], 8'hff, 4 + round);
    for (int i = 1; i < WAYS; i++) run_cmd(i, OP_READ_UNIQUE, lines[i]);
    settle(5);
    miss = mk_line(1800 + WAYS, set);
    net_extra[OP_SNP_RESP] = 150;
    send_cmd(20, OP_READ_SHARED, miss);
    repeat (20) @(negedge clk);
    send_cmd(30 + round, OP_READ_UNIQUE, lines[0]);
    settle(5);
    net_extra[OP_SNP_RESP] = 0;
  end
  finish_test();
endtask

// Agent 1's WriteBack crosses a forward and keeps S, four more sharers of
// group 0 make the entry coarse, and the WriteBack then finds a coarse entry
// that lists its group: the group bit must stay, so a later ReadUnique still
// invalidates the live copies.
task automatic t_wb_coarse_cross();
  need_lp64();
  net_delay_max = 3;
  need("forward_to_pending_drop");
  need("writeback_coarse");
  start();
  for (int round = 0; round < 4; round++) begin
    longint line;
    int     owner;
    line  = mk_line(1900 + round, (round * 29 + 11) % NUM_SETS);
    owner = 1 + round % 2;
    run_cmd(owner, OP_READ_UNIQUE, line);
    if (round < 2) run_store(owner, line);
    net_extra[OP_WRITE_BACK] = 1200;
    send_cmd(owner, OP_WRITE_BACK, line);
    repeat (5) @(negedge clk);
    net_extra[OP_WRITE_BACK] = 0;
    for (int a = 3; a <= 6; a++) run_cmd(a, OP_READ_SHARED, line);
    settle(5);
    run_cmd(9 + round * 8, OP_READ_UNIQUE, line);
    settle(5);
  end
  finish_test();
endtask

// ---- Dispatch --------------------------------------------------------------------------------
task automatic run_test(string name);
  case (name)
    "smoke":              t_smoke();
    "req_states":         t_req_states();
    "hard_cases":         t_hard_cases();
    "random_small":       t_random_small();
    "random_large":       t_random_large();
    "random_overload":    t_random_overload();
    "random_small_qos":   begin
      qos_mix = 1'b1;
      t_random_small();
    end
    "random_large_qos":   begin
      qos_mix = 1'b1;
      t_random_large();
    end
    "random_overload_qos": begin
      qos_mix = 1'b1;
      t_random_overload();
    end
    "backpressure":       t_backpressure();
    "mem_errors":         t_mem_errors();
    "reset_mid":          t_reset_mid();
    "rand_init":          t_rand_init();
    "fwd_wb_inflight":    t_fwd_wb_inflight();
    "cu_crossing":        t_cu_crossing();
    "victim_wait":        t_victim_wait();
    "acks_early":         t_acks_early();
    "dir_ecc":            t_dir_ecc();
    "fenced_set":         t_fenced_set();
    "grant_before_retry": t_grant_before_retry();
    "grant_order":        t_grant_order();
    "victim_unlooked":    t_victim_unlooked();
    "wb_owner":           t_wb_owner();
    "evict_comp":         t_evict_comp();
    "release_write":      t_release_write();
    "set_full":           t_set_full();
    "dirty_stream":       t_dirty_stream();
    "dirty_poison":       t_dirty_poison();
    "req_errors":         t_req_errors();
    "stray_response":     t_stray_response();
    "stray_live":         t_stray_live();
    "claim_two":          t_claim_two();
    "victim_window":      t_victim_window();
    "claim_release":      t_claim_release();
    "wb_stream_bypass":   t_wb_stream_bypass();
    "atomics":            t_atomics();
    "latency":            t_latency();
    "fairness":           t_fairness();
    "stream":             t_stream();
    "coarse_modes":       t_coarse_modes();
    "coarse_acks_early":  t_coarse_acks_early();
    "coarse_all_acks":    t_coarse_all_acks();
    "wb_coarse_cross":    t_wb_coarse_cross();
    "victim_storm":       t_victim_storm();
    "walk_beside_scrub":  t_walk_beside_scrub();
    "walk_during_init":   t_walk_during_init();
    default:              fail($sformatf("unknown test %s", name));
  endcase
endtask
