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
  repeat (cycles) @(negedge clk);
  random_on = 1'b0;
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

// Model statistics that must be nonzero at the end, so a test that never
// reached its case fails
string required[$];

task automatic need(string name);
  required.push_back(name);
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
  if (model_errors != 0) fail($sformatf("%0d model errors at the end", model_errors));
  if (tb_errors != 0) fail($sformatf("%0d testbench errors", tb_errors));
  foreach (required[i])
    if (model_stat(required[i]) <= 0)
      fail($sformatf(
           "case not reached: model statistic %s is %0d", required[i], model_stat(required[i])));
  $display("tb_top: %0d requests completed, %0d retried, %0d cycles", total_done(),
           total_retries(), cycle);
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
  run_random(20000);
  finish_test();
endtask

// Many lines at a load the trackers carry, so requests rarely meet and
// owners' WriteBacks and Evicts are not stale
task automatic t_random_large();
  pool_large(2048);
  net_delay_max = 20;
  issue_pm      = 10;
  start();
  run_random(20000);
  finish_test();
endtask

// Many lines offered well past the trackers, so most requests are retried
task automatic t_random_overload();
  pool_large(2048);
  net_delay_max = 20;
  issue_pm      = 150;
  start();
  run_random(15000);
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

// A CompAck and a SnpResp that no tracker expects, sent while every tracker
// is idle. The home drops both and returns their credits.
task automatic t_stray_response();
  longint   line;
  tb_flit_t f;
  net_delay_max = 3;
  start();
  line = mk_line(1150, 42);
  run_cmd(0, OP_READ_UNIQUE, line);
  settle(5);
  f          = agents[2].make(OP_COMP_ACK, CH_RSP, HOME, line);
  f.hdr.txn  = 8'd77;
  f.hdr.htid = tid_t'(NUM_TRK - 1);
  agents[2].send(f);
  f          = agents[3].make(OP_SNP_RESP, CH_RSP, HOME, line);
  f.hdr.htid = tid_t'(NUM_TRK - 2);
  agents[3].send(f);
  settle(5);
  for (int i = 0; i < 2 * IN_RSP_DEPTH; i++) send_cmd(4 + i, OP_READ_SHARED, line);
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
  $display("TARGET latency_mem_read %0d 7 %s", read_lat, verdict(read_lat <= 7));
  $display("TARGET latency_snoop %0d 7 %s", snoop_lat, verdict(snoop_lat <= 7));
  $display("TARGET latency_forward %0d 7 %s", fwd_lat, verdict(fwd_lat <= 7));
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
  $display("TARGET fairness_max_wait %0d 32 %s", hot_wait_max, verdict(hot_wait_max <= 32));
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
  $display("TARGET %s %0d 90 %s", name, percent, verdict(percent >= 90));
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

// ---- Dispatch --------------------------------------------------------------------------------
task automatic run_test(string name);
  case (name)
    "smoke":              t_smoke();
    "req_states":         t_req_states();
    "hard_cases":         t_hard_cases();
    "random_small":       t_random_small();
    "random_large":       t_random_large();
    "random_overload":    t_random_overload();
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
    "atomics":            t_atomics();
    "latency":            t_latency();
    "fairness":           t_fairness();
    "stream":             t_stream();
    default:              fail($sformatf("unknown test %s", name));
  endcase
endtask
