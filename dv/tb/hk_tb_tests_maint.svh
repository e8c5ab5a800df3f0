// ============================================================================
// hk_tb_tests_maint.svh  Maintenance register, log and walk tests
// ============================================================================

import hk_tb_regs_pkg::*;

import "DPI-C" function int hkm_maint_walk(
  input int cycle,
  input int kind,
  input longint first,
  input longint last,
  input int clear
);
import "DPI-C" function int hkm_maint_walk_done(
  input int cycle,
  input int fence_met,
  input int cleared
);
import "DPI-C" function int hkm_maint_flush(input int cycle);
import "DPI-C" function longint hkm_maint_count(input int id);
import "DPI-C" function int hkm_maint_regs_check();

// Random traffic runs on the lower half of the agents, and directed steps use
// the upper half, whose agents then go idle between commands
localparam int DIRECTED = NUM_AGENTS / 2;
localparam int SENDER_GROUP = NUM_AGENTS / 8;

function automatic int dir_agent(int k);
  return DIRECTED + k;
endfunction

// ---- Port watches ----------------------------------------------------------------------
// IDs of the latest memory error responses, the tracker of the latest SnpInv
// for one watched line, and the CompData beats of one watched line to one agent
int     mem_rd_err_id;
int     mem_wr_err_id;
longint snp_watch_line;
int     snp_watch_htid;
longint data_watch_line;
int     data_watch_agent;
int     data_watch_beats;
int     data_watch_poisoned;
int     data_watch_state_i;

always @(posedge clk) begin
  if (rst_n) begin
    if (mem_rvalid && mem_rready && mem_rresp[1]) mem_rd_err_id = int'(mem_rid);
    if (mem_bvalid && mem_bready && mem_bresp[1]) mem_wr_err_id = int'(mem_bid);
    if (lnk_out_valid && lnk_out_ch == CH_SNP) begin
      flit_hdr_t h;
      h = flit_hdr_t'(lnk_out_hdr);
      if (h.opcode == OP_SNP_INV && longint'(addr_line(h.addr)) == snp_watch_line)
        snp_watch_htid = int'(h.htid);
    end
    if (lnk_out_valid && lnk_out_ch == CH_DAT) begin
      flit_hdr_t h;
      h = flit_hdr_t'(lnk_out_hdr);
      if (h.opcode == OP_COMP_DATA && int'(h.dst) == data_watch_agent &&
          longint'(addr_line(h.addr)) == data_watch_line) begin
        data_watch_beats++;
        if (h.poison) data_watch_poisoned++;
        if (h.state == ST_I) data_watch_state_i++;
      end
    end
  end
end

task automatic data_watch(int agent, longint line);
  data_watch_agent    = agent;
  data_watch_line     = line;
  data_watch_beats    = 0;
  data_watch_poisoned = 0;
  data_watch_state_i  = 0;
endtask

function automatic bit maint_test(string name);
  return name.len() > 6 && name.substr(0, 5) == "maint_";
endfunction

// ---- Register access ----------------------------------------------------------------------
task automatic reg_expect(int addr, bit [31:0] mask, bit [31:0] want, string what);
  bit [31:0] value;
  apb_read(addr, value);
  if ((value & mask) != (want & mask))
    fail($sformatf(
         "%s: register 0x%03h reads %08h, expected %08h under mask %08h",
         what,
         addr,
         value,
         want,
         mask
         ));
endtask

// ---- Walks -----------------------------------------------------------------------------------
// Lines first to last, both included, by their line addresses
task automatic walk_range_regs(longint first, longint last);
  addr_t lo;
  addr_t hi;
  lo = line_addr(line_t'(first));
  hi = line_addr(line_t'(last));
  apb_write(R_WALK_START_LO, lo[31:0]);
  apb_write(R_WALK_START_HI, 32'(lo[47:32]));
  apb_write(R_WALK_END_LO, hi[31:0]);
  apb_write(R_WALK_END_HI, 32'(hi[47:32]));
endtask

// The model takes its snapshot from the events of the cycle in which the
// command was written
task automatic walk_command(bit [31:0] cmd, longint first, longint last);
  int kind;
  kind = cmd[0] ? WALK_OP_RANGE : WALK_OP_SWEEP;
  apb_write(R_WALK_CMD, cmd);
  model_add(hkm_maint_walk(cycle - 1, kind, first, last, int'(cmd[2])));
endtask

task automatic walk_start(bit [31:0] cmd, longint first, longint last);
  if (cmd[0]) walk_range_regs(first, last);
  walk_command(cmd, first, last);
endtask

task automatic walk_finish(int limit, output bit [31:0] status);
  int            started;
  bit     [31:0] recalls;
  longint        committed;
  started = cycle;
  forever begin
    apb_read(R_WALK_STATUS, status);
    if (status[1]) break;
    if (!status[0]) fail($sformatf("walk neither busy nor done, status %08h", status));
    if (cycle - started > limit) fail($sformatf("walk not done after %0d cycles", limit));
    repeat (20) @(negedge clk);
  end
  if (status[0]) fail($sformatf("walk status %08h has BUSY and DONE", status));
  model_add(hkm_maint_walk_done(cycle - 1, int'(status[2]), int'(status[3])));

  // Every recall the model saw was started or queued by the walk, but for
  // those that a waiting Atomic's own commit explains as well
  apb_read(R_WALK_RECALLS, recalls);
  committed = hkm_maint_count(1) - hkm_maint_count(4);
  if (longint'(recalls[23:0]) < committed)
    log_fault($sformatf(
              "WALK_RECALLS %0d below the %0d walk recalls committed", recalls[23:0], committed));
  $display(
      "tb_top: walk op %0d done in %0d cycles, status %08h, %0d walk recalls, WALK_RECALLS %0d",
      status[5:4], cycle - started, status, hkm_maint_count(1), recalls[23:0]);
endtask

// ---- Error log ---------------------------------------------------------------------------------
task automatic log_pop(output err_head_t r);
  bit [31:0] info;
  bit [31:0] lo;
  bit [31:0] hi;
  bit [31:0] code;
  apb_read(R_ERR_HEAD_INFO, info);
  apb_read(R_ERR_HEAD_ADDR_LO, lo);
  apb_read(R_ERR_HEAD_ADDR_HI, hi);
  apb_read(R_ERR_HEAD_CODE, code);
  r = head_decode(info, lo, hi, code);
  apb_write(R_ERR_POP, 32'h1);
  $display("tb_top: log record class %0d detail %0d line %0h set %0d way %0d src %0d syndrome %02h",
           r.cls, r.detail, r.line, r.set, r.way, r.src, r.syndrome);
endtask

task automatic log_count(output int count);
  bit [31:0] value;
  apb_read(R_ERR_QUEUE, value);
  count = int'(value[3:0]);
endtask

// Waits for a record and pops every record in the queue. The first of class
// cls is returned; records of other classes fail unless allowed.
task automatic log_take(int cls, bit [ERR_CLASSES-1:0] allowed, int limit, output err_head_t found,
                        output bit have);
  int        count;
  int        started;
  err_head_t r;
  started = cycle;
  have    = 1'b0;
  found   = '{default: 0};
  while (!have) begin
    log_count(count);
    while (count > 0) begin
      log_pop(r);
      if (!r.valid) log_fault("head record read without VALID while the queue was not empty");
      if (r.cls == cls && !have) begin
        found = r;
        have  = 1'b1;
      end else if (r.cls != cls && !allowed[r.cls]) begin
        log_fault($sformatf("log record of class %0d while waiting for class %0d", r.cls, cls));
      end
      count--;
    end
    if (!have) begin
      if (cycle - started > limit) begin
        log_fault($sformatf("no log record of class %0d in %0d cycles", cls, limit));
        return;
      end
      repeat (10) @(negedge clk);
    end
  end
  expect_unnamed($sformatf("record of class %0d", cls), found);
endtask

// Record checks are counted and the test fails at its end, so one wrong
// field does not hide the steps after it
int log_faults;

task automatic log_fault(string msg);
  log_faults++;
  $display("TB ERROR cycle=%0d %s", cycle, msg);
endtask

task automatic expect_field(string what, longint seen, longint want);
  if (seen != want) log_fault($sformatf("%s: expected %0h seen %0h", what, want, seen));
endtask

// Fields that the error classes table does not name for a class read as 0
task automatic expect_unnamed(string what, err_head_t r);
  bit location;
  bit source;
  location = r.cls == EC_CORR || r.cls == EC_UNCORR || r.cls == EC_FENCE;
  source   = r.cls == EC_MEM_RD || r.cls == EC_MEM_WR || r.cls == EC_POISON || r.cls == EC_PROTO;
  if (!location && (r.loc_valid || r.set != 0 || r.way != 0))
    log_fault($sformatf(
              "%s: LOC_VALID %0d SET %0d WAY %0d, expected 0 for class %0d",
              what,
              r.loc_valid,
              r.set,
              r.way,
              r.cls
              ));
  if ((r.cls == EC_FENCE || !location) && r.syndrome != 0)
    log_fault($sformatf("%s: SYNDROME %02h, expected 0 for class %0d", what, r.syndrome, r.cls));
  if (!source && (r.src_valid || r.src != 0))
    log_fault($sformatf(
              "%s: SRC_VALID %0d SRC %0d, expected 0 for class %0d", what, r.src_valid, r.src, r.cls
              ));
  if (r.cls != EC_PROTO && r.detail != 0)
    log_fault($sformatf("%s: DETAIL %0d, expected 0 for class %0d", what, r.detail, r.cls));
endtask

task automatic log_faults_end();
  if (log_faults != 0) fail($sformatf("%0d wrong log records or fields", log_faults));
endtask

// The class bit is sticky and raises irq while enabled. Clearing it lowers
// irq one cycle later unless the class is reported again.
task automatic irq_check(int cls, string what);
  bit [31:0] status;
  apb_read(R_ERR_STATUS, status);
  if (!status[cls]) fail($sformatf("%s: ERR_STATUS %08h lacks class %0d", what, status, cls));
  if (!irq) fail($sformatf("%s: irq low with class %0d set and enabled", what, cls));
  apb_write(R_ERR_STATUS, 32'(1) << cls);
  apb_read(R_ERR_STATUS, status);
  if (status[cls]) fail($sformatf("%s: ERR_STATUS %08h after its clear", what, status));
  if (status == 0 && irq) fail($sformatf("%s: irq high with ERR_STATUS clear", what));
endtask

// ---- Filter rows --------------------------------------------------------------------------------
// The way of a set that holds a line, -1 when none does
task automatic find_way(int set, longint line, output int way);
  entry_raw_t raw;
  dir_entry_t e;
  way = -1;
  for (int group = 0; group < WAY_GROUPS; group++) begin
    flip_row(set, group, '0);
    for (int slot = 0; slot < WAYS_PER_GROUP; slot++) begin
      raw = inject_seen[slot*ENTRY_RAW_W+:ENTRY_RAW_W];
      e   = dir_entry_t'(raw[ENTRY_RAW_W-1:ECC_W]);
      if (e.state != DIR_I && e.tag == line_tag(line_t'(line))) way = group * WAYS_PER_GROUP + slot;
    end
  end
endtask

task automatic read_set(int set, output logic [RAM_W-1:0] rows[WAY_GROUPS]);
  for (int group = 0; group < WAY_GROUPS; group++) begin
    flip_row(set, group, '0);
    rows[group] = inject_seen;
  end
endtask

function automatic longint set_line(int set);
  return mk_line(0, set);
endfunction

// Background traffic from the lower half of the agents that never writes
// memory, so every error record of a step comes from the step itself
task automatic quiet_background(int first_set);
  pool.delete();
  for (int i = 0; i < 64; i++) pool.push_back(mk_line(3000 + i / 16, first_set + (i % 16) * 3));
  weight[CORE_WB] = 0;
  weight[CORE_AT] = 0;
  weight[CORE_ST] = 0;
  issue_pm        = 40;
  active_agents   = DIRECTED;
endtask


// ---- Register test ----------------------------------------------------------------------------
task automatic check_reset_values(string when, int skip = -1);
  reg_t regs[$];
  reg_table(regs);
  foreach (regs[i]) begin
    bit [31:0] want;
    if (regs[i].addr == skip) continue;
    want = regs[i].acc == ACC_WO ? 32'h0 : regs[i].reset;
    reg_expect(regs[i].addr, 32'hFFFF_FFFF, want, $sformatf("%s %s", when, regs[i].name));
  end
endtask

// Reset with an access held on the bus, which must not complete, and an access
// whose setup phase is in the first cycle after reset
task automatic reset_with_access(bit write, int addr, bit [31:0] data, output bit [31:0] rdata);
  bit err;
  @(negedge clk);
  model_on    = 1'b0;
  rst_n       = 1'b0;
  apb_psel    = 1'b1;
  apb_penable = 1'b0;
  apb_pwrite  = 1'b0;
  apb_paddr   = 12'(R_ID);
  @(negedge clk);
  apb_penable = 1'b1;
  repeat (6) begin
    @(posedge clk);
    if (apb_pready) fail("PREADY high during reset");
  end
  @(negedge clk);
  apb_idle();
  repeat (2) @(negedge clk);
  net.reset();
  foreach (agents[a]) agents[a].reset();
  outstanding     = 0;
  out_depth_given = 1'b0;
  last_progress   = cycle;
  model_start();
  model_on = 1'b1;
  rst_n    = 1'b1;
  // The setup phase goes to the next falling edge, in the first cycle after
  // the edge that samples rst_n high
  apb_transfer(write, addr, data, 1'b0, rdata, err);
  if (err)
    fail($sformatf("access to 0x%03h in the first cycle after reset ended with PSLVERR", addr));
  if (apb_last_wait != 1)
    fail($sformatf("access in the first cycle after reset took %0d wait states", apb_last_wait));
endtask

task automatic t_maint_regs();
  reg_t        regs   [$];
  bit   [31:0] value;
  bit          err;
  int          holes  [$];
  int          header;
  start();
  header = hkm_maint_regs_check();
  if (header != 0)
    fail($sformatf("software register header differs from the specification (%0d)", header));

  // Reset values, read in the first cycles after reset and initialization
  check_reset_values("after reset");
  reg_table(regs);

  // Access types, with the wait states of each kind of access
  foreach (regs[i]) begin
    bit [31:0] back;
    case (regs[i].acc)
      ACC_RO: begin
        apb_write_err(regs[i].addr, ~regs[i].reset, err);
        if (!err || apb_last_wait != 1)
          fail($sformatf(
               "write to read-only %s: PSLVERR %0d after %0d wait states",
               regs[i].name,
               err,
               apb_last_wait
               ));
        reg_expect(regs[i].addr, 32'hFFFF_FFFF, regs[i].reset, {regs[i].name, " after a write"});
        if (apb_last_wait != 1)
          fail($sformatf("read of %s took %0d wait states", regs[i].name, apb_last_wait));
      end
      ACC_RW: begin
        apb_write(regs[i].addr, 32'hFFFF_FFFF);
        if (apb_last_wait != 1)
          fail($sformatf("write of %s took %0d wait states", regs[i].name, apb_last_wait));
        reg_expect(regs[i].addr, 32'hFFFF_FFFF, regs[i].mask, {regs[i].name, " all ones"});
        apb_write(regs[i].addr, 32'h0);
        reg_expect(regs[i].addr, 32'hFFFF_FFFF, 32'h0, {regs[i].name, " all zeros"});
        apb_write(regs[i].addr, 32'h5A5A_A5A5);
        reg_expect(regs[i].addr, 32'hFFFF_FFFF, 32'h5A5A_A5A5 & regs[i].mask, {
                   regs[i].name, " pattern"});
        apb_write(regs[i].addr, regs[i].reset);
      end
      ACC_W1C: begin
        apb_write(regs[i].addr, 32'hFFFF_FFFF);
        reg_expect(regs[i].addr, 32'hFFFF_FFFF, 32'h0, {regs[i].name, " after writing ones"});
      end
      default: begin
        // Write-only registers read as 0; their writes are tried below
        apb_read_err(regs[i].addr, back, err);
        if (err || back != 0)
          fail($sformatf("read of write-only %s: PSLVERR %0d data %08h", regs[i].name, err, back));
      end
    endcase
  end

  // Unmapped and unaligned addresses
  holes = '{
      'h008,
      'h00C,
      'h01C,
      'h048,
      'h07C,
      'h094,
      'h09C,
      'h0B0,
      'h0BC,
      'h0C0 + 4 * ERR_CLASSES,
      'h104,
      'h140,
      'h200,
      'h800,
      'hFFC,
      'h001,
      'h002,
      'h003,
      'h035,
      'h0A2
  };
  foreach (holes[i]) begin
    apb_read_err(holes[i], value, err);
    if (!err || value != 0)
      fail($sformatf("read of unmapped 0x%03h: PSLVERR %0d data %08h", holes[i], err, value));
    apb_write_err(holes[i], 32'hFFFF_FFFF, err);
    if (!err) fail($sformatf("write to unmapped 0x%03h completed without PSLVERR", holes[i]));
  end
  // SCRUB_CTRL.ENABLE was set for a few cycles, which may have moved the scrub
  check_reset_values("after the access sweep", R_SCRUB_STATUS);

  // Write-only registers and their effects
  apb_write(R_ERR_POP, 32'h1);
  apb_write(R_ERR_CLEAR, 32'h0001_007F);
  apb_write(R_FLUSH_DONE, 32'h0);
  model_add(hkm_maint_flush(cycle - 1));
  reg_expect(R_FENCE_SEQ, 32'hFFFF_FFFF, 32'h0000_0001, "FENCE_SEQ after one FLUSH_DONE");
  apb_write(R_FLUSH_DONE, 32'hFFFF_FFFF);
  model_add(hkm_maint_flush(cycle - 1));
  reg_expect(R_FENCE_SEQ, 32'hFFFF_FFFF, 32'h0001_0002, "FENCE_SEQ after two FLUSH_DONE");
  apb_write(R_WALK_CMD, WALK_CMD_CLEAR);
  reg_expect(R_WALK_STATUS, 32'hFFFF_FFFF, 32'h0, "WALK_STATUS after CLEAR alone");
  apb_write_err(R_WALK_CMD, WALK_CMD_RANGE | WALK_CMD_SWEEP, err);
  if (!err) fail("WALK_CMD with RANGE and SWEEP completed without PSLVERR");
  reg_expect(R_WALK_STATUS, 32'hFFFF_FFFF, 32'h0, "WALK_STATUS after a refused command");

  // An empty range ends at once; a busy walk refuses a second command
  walk_start(WALK_CMD_RANGE, mk_line(5, 9), mk_line(5, 8));
  walk_finish(200, value);
  if (value[5:4] != 2'(WALK_OP_RANGE)) fail($sformatf("empty range status %08h", value));
  walk_start(WALK_CMD_SWEEP, 0, 0);
  apb_read(R_WALK_STATUS, value);
  if (!value[0]) fail($sformatf("sweep not busy after its command, status %08h", value));
  apb_write_err(R_WALK_CMD, WALK_CMD_RANGE, err);
  if (!err) fail("WALK_CMD while BUSY completed without PSLVERR");
  walk_finish(200000, value);
  if (value[5:4] != 2'(WALK_OP_SWEEP) || value[6]) fail($sformatf("sweep status %08h", value));

  // Reset in the middle of a range walk over every set
  pool_large(512);
  issue_pm  = 60;
  random_on = 1'b1;
  repeat (1500) @(negedge clk);
  walk_start(WALK_CMD_RANGE, mk_line(1, 0), mk_line(3, 0));
  repeat (200) @(negedge clk);
  apb_read(R_WALK_STATUS, value);
  if (!value[0] || value[6]) fail($sformatf("range over every set: status %08h", value));
  random_on = 1'b0;
  reset_with_access(1'b0, R_ID, 32'h0, value);
  if (value != regs[0].reset)
    fail($sformatf("HK_ID read %08h in the first cycle after reset", value));
  check_reset_values("after a reset in mid-walk");
  wait_ready();
  reg_expect(R_WALK_STATUS, 32'hFFFF_FFFF, 32'h0, "WALK_STATUS once initialized");
  random_on = 1'b1;
  repeat (1500) @(negedge clk);
  random_on = 1'b0;
  walk_start(WALK_CMD_RANGE, mk_line(1, 0), mk_line(1, NUM_SETS - 1));
  walk_finish(200000, value);

  // A write in the first cycle after a second reset
  wait_idle();
  reset_with_access(1'b1, R_SCRUB_INTERVAL, 32'h0000_1234, value);
  reg_expect(R_SCRUB_INTERVAL, 32'hFFFF_FFFF, 32'h0000_1234, "SCRUB_INTERVAL written at reset end");
  wait_ready();
  $display("tb_top: %0d APB reads, %0d writes, %0d PSLVERR", apb_reads, apb_writes, apb_errors);
  log_faults_end();
  finish_test();
endtask

// ---- Error classes under traffic ----------------------------------------------------------------
task automatic t_maint_errors();
  bit               have;
  longint           line;
  int               way;
  err_head_t        r;
  int               counts[ERR_CLASSES];
  bit        [31:0] value;
  longint           wrong;
  int               stray;
  quiet_background(1500);
  net_delay_max = 6;
  need("fenced_miss");
  need("memory_read_errors");
  need("dropped_strays");
  need("owner_error");
  start();
  apb_write(R_ERR_ENABLE, 32'h7F);
  if (irq) fail("irq high with nothing reported");
  random_on = 1'b1;

  // Corrected error in a held way
  line = mk_line(10, 301);
  run_cmd(dir_agent(0), OP_READ_SHARED, line);
  find_way(301, line, way);
  if (way < 0) fail("line of the correction step not found in its set");
  inject(301, way, 1);
  run_cmd(dir_agent(1), OP_READ_SHARED, line);
  log_take(EC_CORR, '0, 2000, r, have);
  expect_field("CORR set", r.set, 301);
  expect_field("CORR way", r.way, way);
  expect_field("CORR line", r.line, line);
  expect_field("CORR location valid", r.loc_valid, 1);
  if (r.syndrome == 0) fail("CORR record with syndrome 0");
  irq_check(EC_CORR, "CORR");

  // Uncorrectable error in a dirty way: poisoned answer, fence, no hang
  line = mk_line(11, 302);
  run_cmd(dir_agent(2), OP_READ_UNIQUE, line);
  run_store(dir_agent(2), line);
  find_way(302, line, way);
  if (way < 0) fail("line of the double-bit step not found in its set");
  inject(302, way, 2);
  model_add(hkm_fence(cycle - 1, line));
  run_cmd(dir_agent(3), OP_READ_SHARED, line);
  log_take(EC_UNCORR, '0, 2000, r, have);
  expect_field("UNCORR set", r.set, 302);
  expect_field("UNCORR way", r.way, way);
  expect_field("UNCORR line", r.line, set_line(302));
  expect_field("UNCORR location valid", r.loc_valid, 1);
  if (r.syndrome == 0) fail("UNCORR record with syndrome 0");
  irq_check(EC_UNCORR, "UNCORR");
  run_cmd(dir_agent(2), OP_WRITE_BACK, line);

  // Memory read error
  line = mk_line(12, 303);
  mem_err_line[line] = MEM_ERR_SLVERR;
  mem_rd_err_id = -1;
  run_cmd(dir_agent(4), OP_READ_SHARED, line);
  mem_err_line.delete(line);
  log_take(EC_MEM_RD, '0, 2000, r, have);
  expect_field("MEM_RD line", r.line, line);
  expect_field("MEM_RD source valid", r.src_valid, 1);
  expect_field("MEM_RD source", r.src, mem_rd_err_id);
  irq_check(EC_MEM_RD, "MEM_RD");
  run_cmd(dir_agent(4), OP_EVICT, line);

  // Memory write error: the background traffic writes no memory
  line = mk_line(13, 304);
  run_cmd(dir_agent(5), OP_READ_UNIQUE, line);
  run_store(dir_agent(5), line);
  mem_bresp_err_pct = 100;
  mem_wr_err_id     = -1;
  run_cmd(dir_agent(5), OP_WRITE_BACK, line);
  log_take(EC_MEM_WR, '0, 2000, r, have);
  mem_bresp_err_pct = 0;
  expect_field("MEM_WR line", r.line, line);
  expect_field("MEM_WR source valid", r.src_valid, 1);
  expect_field("MEM_WR source", r.src, mem_wr_err_id);
  irq_check(EC_MEM_WR, "MEM_WR");

  // Poisoned data from an agent: a poisoned line stored and written back
  line = mk_line(14, 305);
  mem_err_line[line] = MEM_ERR_POISON;
  run_cmd(dir_agent(6), OP_READ_UNIQUE, line);
  mem_err_line.delete(line);
  run_store(dir_agent(6), line);
  run_cmd(dir_agent(6), OP_WRITE_BACK, line);
  log_take(EC_POISON, '0, 2000, r, have);
  expect_field("POISON line", r.line, line);
  expect_field("POISON source valid", r.src_valid, 1);
  expect_field("POISON source", r.src, dir_agent(6));
  irq_check(EC_POISON, "POISON");

  // Protocol errors: bad opcode, wrong slice and a read from the owner
  line = mk_line(15, 306);
  run_cmd(dir_agent(7), opcode_e'(5'h07), line);
  log_take(EC_PROTO, '0, 2000, r, have);
  expect_field("PROTO OPCODE detail", r.detail, PK_OPCODE);
  expect_field("PROTO OPCODE line", r.line, line);
  expect_field("PROTO OPCODE source", r.src, dir_agent(7));
  wrong = longint'(make_line(tag_t'(15), set_t'(307), slice_t'(slice + 1)));
  run_cmd(dir_agent(7), OP_READ_SHARED, wrong);
  log_take(EC_PROTO, '0, 2000, r, have);
  expect_field("PROTO SLICE detail", r.detail, PK_SLICE);
  expect_field("PROTO SLICE line", r.line, wrong);
  expect_field("PROTO SLICE source", r.src, dir_agent(7));
  run_cmd(dir_agent(8), OP_READ_UNIQUE, line);
  run_cmd(dir_agent(8), OP_READ_SHARED, line);
  log_take(EC_PROTO, '0, 2000, r, have);
  expect_field("PROTO OWNER detail", r.detail, PK_OWNER);
  expect_field("PROTO OWNER line", r.line, line);
  expect_field("PROTO OWNER source", r.src, dir_agent(8));
  expect_field("PROTO OWNER source valid", r.src_valid, 1);
  run_cmd(dir_agent(8), OP_EVICT, line);

  // A stray answer while no tracker is live
  random_on = 1'b0;
  settle(5);
  line = mk_line(16, 308);
  send_stray(dir_agent(9), OP_COMP_ACK, NUM_TRK - 1, 5, line, 64'h0);
  log_take(EC_PROTO, '0, 2000, r, have);
  expect_field("PROTO STRAY detail", r.detail, PK_STRAY);
  expect_field("PROTO STRAY line", r.line, line);
  expect_field("PROTO STRAY source", r.src, dir_agent(9));
  random_on = 1'b1;

  // A snoop answer from an agent the live tracker did not snoop. The sender
  // check of an invalidation of several sharers knows only their groups of
  // four agents (eight in LP64), so the stray comes from the next group.
  stray = (dir_agent(10) / SENDER_GROUP + 1) * SENDER_GROUP + 1;
  line  = mk_line(16, 308);
  run_cmd(dir_agent(10), OP_READ_SHARED, line);
  run_cmd(dir_agent(11), OP_READ_SHARED, line);
  snp_watch_line = line;
  snp_watch_htid = -1;
  // Only the snooped agents are slowed, so the stray answer arrives first
  net_extra_src[dir_agent(10)] = 300;
  net_extra_src[dir_agent(11)] = 300;
  send_cmd(dir_agent(12), OP_READ_UNIQUE, line);
  while (snp_watch_htid < 0) @(negedge clk);
  repeat (5) @(negedge clk);
  send_stray(stray, OP_SNP_RESP, snp_watch_htid, 0, line, 64'h0);
  log_take(EC_PROTO, '0, 2000, r, have);
  net_extra_src[dir_agent(10)] = 0;
  net_extra_src[dir_agent(11)] = 0;
  expect_field("PROTO SENDER detail", r.detail, PK_SENDER);
  expect_field("PROTO SENDER line", r.line, line);
  expect_field("PROTO SENDER source", r.src, stray);
  wait_agent(dir_agent(12));

  irq_check(EC_PROTO, "PROTO");

  // Counters: one report per step at least, none lost from the queue
  for (int c = 0; c < ERR_CLASSES; c++) begin
    apb_read(R_ERR_COUNT0 + 4 * c, value);
    counts[c] = int'(value[15:0]);
  end
  $display("tb_top: error counts %p, %0d irq rises", counts, irq_rises);
  for (int c = 0; c <= EC_PROTO; c++)
    if (counts[c] == 0) fail($sformatf("ERR_COUNT%0d is 0 after its step", c));
  if (counts[EC_PROTO] < 5)
    fail($sformatf("ERR_COUNT5 is %0d after five protocol errors", counts[EC_PROTO]));
  if (counts[EC_FENCE] != 0) fail("FENCE reported without a walk");
  reg_expect(R_ERR_QUEUE, 32'hFFFF_000F, 32'h0, "ERR_QUEUE at the end");
  apb_write(R_ERR_STATUS, 32'h7F);
  repeat (2) @(negedge clk);
  if (irq) fail("irq high after every status bit was cleared");
  if (irq_rises < 6) fail($sformatf("irq rose %0d times over six classes", irq_rises));
  apb_write(R_ERR_CLEAR, 32'h7F);
  random_on = 1'b0;
  for (int c = 0; c < ERR_CLASSES; c++)
    reg_expect(R_ERR_COUNT0 + 4 * c, 32'hFFFF, 0, "ERR_COUNT cleared");
  log_faults_end();
  finish_test();
endtask

// ---- SECDED errors in each way group -------------------------------------------------------------
// Lines of a set are installed one by one until one lands in the way group
// asked for. Every line stays held, so each later line takes another way.
task automatic place_in_group(int set, int group, int tag, output longint line, output int way);
  for (int k = 0; k < WAYS; k++) begin
    line = mk_line(tag + k, set);
    run_cmd(dir_agent(k), OP_READ_SHARED, line);
    find_way(set, line, way);
    if (way < 0) fail($sformatf("line %0h not found in set %0d after its install", line, set));
    if (way / WAYS_PER_GROUP == group) return;
  end
  fail($sformatf("no line of set %0d landed in way group %0d", set, group));
endtask

function automatic logic [ENTRY_RAW_W-1:0] way_word(logic [RAM_W-1:0] rows[WAY_GROUPS], int way);
  return rows[way/WAYS_PER_GROUP][(way%WAYS_PER_GROUP)*ENTRY_RAW_W+:ENTRY_RAW_W];
endfunction

// For each way group, a single-bit and then a double-bit error in one held way
// of the group, with no error in a lower way of the set. The single-bit step
// adds an error in the top way when it is in a higher group, which the pass
// corrects without naming it.
task automatic t_maint_ecc_groups();
  bit                    have;
  longint                line;
  int                    set;
  int                    way;
  int                    top;
  err_head_t             r;
  logic      [RAM_W-1:0] clean           [WAY_GROUPS];
  logic      [RAM_W-1:0] now_rows        [WAY_GROUPS];
  bit        [     31:0] value;
  longint                poisoned_before;
  longint                fenced_before;
  string                 step;
  quiet_background(1500);
  net_delay_max = 6;
  need("fenced_miss");
  need("poisoned_responses");
  start();
  apb_write(R_ERR_ENABLE, 32'h7F);
  random_on = 1'b1;
  top       = WAYS - 1;

  for (int group = 0; group < WAY_GROUPS; group++) begin
    set = 420 + 16 * group;
    place_in_group(set, group, 20, line, way);
    $display("tb_top: way group %0d: line %0h in set %0d way %0d", group, line, set, way);

    // Single-bit error, read by another agent. The background traffic keeps
    // the testbench busy, so the steps wait fixed cycles instead of settling.
    step = $sformatf("group %0d CORR", group);
    repeat (5) @(negedge clk);
    read_set(set, clean);
    inject(set, way, 1);
    if (top / WAYS_PER_GROUP > group) inject(set, top, 1);
    run_cmd(dir_agent(12), OP_READ_SHARED, line);
    log_take(EC_CORR, '0, 2000, r, have);
    expect_field({step, " set"}, r.set, set);
    expect_field({step, " way"}, r.way, way);
    expect_field({step, " line"}, r.line, line);
    expect_field({step, " location valid"}, r.loc_valid, 1);
    if (r.syndrome == 0) log_fault({step, " record with syndrome 0"});
    if (agents[dir_agent(12)].state_of(line) == ST_I)
      fail($sformatf("%s: the read of the corrected line was not installed", step));
    read_set(set, now_rows);
    if (top / WAYS_PER_GROUP > group && way_word(now_rows, top) !== way_word(clean, top))
      fail($sformatf("%s: way %0d not corrected by the pass", step, top));
    irq_check(EC_CORR, step);

    // Double-bit error in the same way, now dirty
    step = $sformatf("group %0d UNCORR", group);
    run_cmd(dir_agent(13), OP_READ_UNIQUE, line);
    run_store(dir_agent(13), line);
    find_way(set, line, way);
    if (way / WAYS_PER_GROUP != group)
      fail($sformatf("%s: line moved to way %0d on a hit", step, way));
    poisoned_before = model_stat("poisoned_responses");
    fenced_before   = model_stat("fenced_miss");
    inject(set, way, 2);
    model_add(hkm_fence(cycle - 1, line));
    data_watch(dir_agent(14), line);
    run_cmd(dir_agent(14), OP_READ_SHARED, line);
    log_take(EC_UNCORR, '0, 2000, r, have);
    expect_field({step, " set"}, r.set, set);
    expect_field({step, " way"}, r.way, way);
    expect_field({step, " line"}, r.line, set_line(set));
    expect_field({step, " location valid"}, r.loc_valid, 1);
    if (r.syndrome == 0) log_fault({step, " record with syndrome 0"});
    irq_check(EC_UNCORR, step);

    // The answer to the read and to a new line of the set is poisoned with
    // state I, and neither is installed
    expect_field({step, " CompData beats"}, data_watch_beats, 2);
    expect_field({step, " poisoned beats"}, data_watch_poisoned, 2);
    expect_field({step, " beats with state I"}, data_watch_state_i, 2);
    if (agents[dir_agent(14)].state_of(line) != ST_I)
      fail($sformatf("%s: the read of the fenced line was installed", step));
    data_watch(dir_agent(15), mk_line(90, set));
    run_cmd(dir_agent(15), OP_READ_SHARED, mk_line(90, set));
    expect_field({step, " new line poisoned beats"}, data_watch_poisoned, 2);
    expect_field({step, " new line beats with state I"}, data_watch_state_i, 2);
    if (agents[dir_agent(15)].state_of(mk_line(90, set)) != ST_I)
      fail($sformatf("%s: a miss in the fenced set was installed", step));
    repeat (20) @(negedge clk);
    if (model_stat("fenced_miss") != fenced_before + 2)
      log_fault($sformatf(
                "%s: %0d fenced misses in the model, expected 2",
                step,
                model_stat("fenced_miss") - fenced_before
                ));
    if (model_stat("poisoned_responses") <= poisoned_before)
      log_fault({step, ": no poisoned response in the model"});
    run_cmd(dir_agent(13), OP_WRITE_BACK, line);
  end

  // One report of each kind per group, none of the other classes
  for (int c = 0; c < ERR_CLASSES; c++) begin
    apb_read(R_ERR_COUNT0 + 4 * c, value);
    expect_field($sformatf("ERR_COUNT%0d", c), value[15:0],
                 c == EC_CORR || c == EC_UNCORR ? WAY_GROUPS : 0);
  end
  reg_expect(R_ERR_QUEUE, 32'hFFFF_000F, 32'h0, "ERR_QUEUE at the end");
  random_on = 1'b0;
  log_faults_end();
  finish_test();
endtask

// ---- Range clean and sweep under traffic ---------------------------------------------------------
// Lines of tags tag - 1 to tag + 1 over sets first - 8 to last + 8, so the
// range (tag, sets first to last) has neighbours on every side
function automatic void pool_around(int tag, int first, int last);
  pool.delete();
  for (int t = tag - 1; t <= tag + 1; t++)
  for (int s = first - 8; s <= last + 8; s++) pool.push_back(mk_line(t, s));
endfunction

task automatic t_maint_range();
  bit [31:0] status;
  pool_around(20, 100, 163);
  net_delay_max = 20;
  issue_pm      = 40;
  start();
  random_on = 1'b1;
  repeat (3000) @(negedge clk);

  // A range of 64 lines of this slice visits their sets only
  walk_start(WALK_CMD_RANGE, mk_line(20, 100), mk_line(20, 163));
  walk_finish(100000, status);
  if (!status[6]) fail($sformatf("range of 64 lines not in line mode, status %08h", status));
  if (hkm_maint_count(2) == 0) fail("the range walk recalled no line held at its command");
  repeat (2000) @(negedge clk);

  // A range of more than 2,048 lines of this slice visits every set
  walk_start(WALK_CMD_RANGE, mk_line(19, 120), mk_line(20, 130));
  walk_finish(200000, status);
  if (status[6]) fail($sformatf("range over every set in line mode, status %08h", status));
  repeat (2000) @(negedge clk);
  log_faults_end();
  finish_test();
endtask

task automatic t_maint_sweep();
  bit [31:0] status;
  pool_large(1536);
  net_delay_max = 20;
  issue_pm      = 60;
  start();
  random_on = 1'b1;
  repeat (4000) @(negedge clk);
  walk_start(WALK_CMD_SWEEP, 0, 0);
  walk_finish(300000, status);
  if (hkm_maint_count(2) == 0) fail("the sweep recalled no line held at its command");
  repeat (2000) @(negedge clk);
  log_faults_end();
  finish_test();
endtask

// Full sets under traffic: every way held, many dirty, agents still asking
task automatic t_maint_sweep_full();
  bit     [31:0] status;
  longint        lines  [WAYS];
  int            sets   [   8];
  net_delay_max = 6;
  need("victims");
  start();
  pool.delete();
  foreach (sets[i]) begin
    sets[i] = 400 + i * 173;
    fill_set(sets[i], 40, i % WAYS, lines);
    foreach (lines[k]) pool.push_back(lines[k]);
    for (int k = 0; k < 4; k++) pool.push_back(mk_line(60 + k, sets[i]));
  end
  foreach (agents[a]) begin
    foreach (pool[k]) if (agents[a].state_of(pool[k]) == ST_E && k % 2 == 0) send_store(a, pool[k]);
  end
  settle(5);
  issue_pm        = 150;
  weight[CORE_ST] = 40;
  random_on       = 1'b1;
  repeat (500) @(negedge clk);
  walk_start(WALK_CMD_SWEEP, 0, 0);
  walk_finish(400000, status);
  $display("tb_top: sweep over full sets: %0d held at the command, %0d recalled by the walk",
           hkm_maint_count(0), hkm_maint_count(2));
  if (hkm_maint_count(0) < 8 * WAYS / 2) fail("the sets were not full at the command");
  log_faults_end();
  finish_test();
endtask

// A range whose line every agent requests continuously
task automatic t_maint_range_hot();
  bit [31:0] status;
  pool_around(30, 50, 57);
  hot_line        = mk_line(30, 53);
  hot_on          = 1'b1;
  net_delay_max   = 10;
  issue_pm        = 100;
  weight[CORE_AT] = 0;
  start();
  random_on = 1'b1;
  repeat (2000) @(negedge clk);
  for (int round = 0; round < 3; round++) begin
    walk_start(WALK_CMD_RANGE, mk_line(30, 50), mk_line(30, 57));
    walk_finish(100000, status);
    repeat (500) @(negedge clk);
  end
  hot_on = 1'b0;
  log_faults_end();
  finish_test();
endtask

// ---- Fences -------------------------------------------------------------------------------------
// Every line the agents hold is dropped, as software does before FLUSH_DONE
task automatic flush_agents();
  random_on = 1'b0;
  wait_idle();
  foreach (agents[a]) begin
    longint held[$];
    foreach (agents[a].cache[l]) held.push_back(l);
    foreach (held[k]) begin
      cstate_e st;
      st = agents[a].state_of(held[k]);
      if (st == ST_M || st == ST_E) send_cmd(a, OP_WRITE_BACK, held[k]);
      else if (st == ST_S) send_cmd(a, OP_EVICT, held[k]);
    end
  end
  wait_idle();
endtask

// A fence made before FLUSH_DONE is cleared by the sweep; one made after it,
// before the sweep reaches its set, stays
task automatic t_maint_fence_flush();
  bit               have;
  bit        [31:0] status;
  bit        [31:0] progress;
  longint           line;
  int               way;
  int               old_set;
  int               new_set;
  int               fence_seen;
  err_head_t        r;
  int               count;
  old_set = 64;
  new_set = 1900;
  pool_around(40, 1000, 1010);
  active_agents = DIRECTED;
  net_delay_max = 6;
  issue_pm      = 40;
  need("fenced_miss");
  start();
  random_on = 1'b1;
  repeat (1500) @(negedge clk);
  fence_empty_way(old_set, mk_line(900, old_set));
  run_cmd(dir_agent(0), OP_READ_SHARED, mk_line(41, old_set));
  log_take(EC_UNCORR, '0, 2000, r, have);
  expect_field("old fence set", r.set, old_set);

  flush_agents();
  apb_write(R_FLUSH_DONE, 32'h1);
  model_add(hkm_maint_flush(cycle - 1));
  reg_expect(R_FENCE_SEQ, 32'hFFFF_FFFF, 32'h0000_0001, "FENCE_SEQ after the flush");

  // Traffic again, a dirty line in the new set, then the sweep and the upset
  random_on = 1'b1;
  line = mk_line(42, new_set);
  run_cmd(dir_agent(1), OP_READ_UNIQUE, line);
  run_store(dir_agent(1), line);
  find_way(new_set, line, way);
  if (way < 0) fail("line of the new fence not found in its set");
  walk_start(WALK_CMD_SWEEP | WALK_CMD_CLEAR, 0, 0);
  apb_read(R_WALK_PROGRESS, progress);
  if (int'(progress[10:0]) >= new_set) fail("the sweep reached the new set before the upset");
  inject(new_set, way, 2);
  model_add(hkm_fence(cycle - 1, line));
  apb_read(R_WALK_PROGRESS, progress);
  if (int'(progress[10:0]) >= new_set) fail("the sweep reached the new set during the upset");
  walk_finish(400000, status);
  if (!status[3])
    fail($sformatf("clearing sweep did not clear the old fence, status %08h", status));
  if (!status[2])
    fail($sformatf("clearing sweep did not report the new fence, status %08h", status));

  // Records: UNCORR of the new fence and FENCE for its set only
  fence_seen = 0;
  log_count(count);
  while (count > 0) begin
    log_pop(r);
    if (r.cls == EC_FENCE) begin
      if (r.set != new_set) fail($sformatf("FENCE record for set %0d", r.set));
      expect_field("FENCE way", r.way, way);
      expect_field("FENCE line", r.line, set_line(new_set));
      fence_seen++;
    end else if (r.cls != EC_UNCORR) begin
      fail($sformatf("record of class %0d after the sweep", r.cls));
    end
    count--;
  end
  if (fence_seen != 1) fail($sformatf("%0d FENCE records for the new set, expected 1", fence_seen));
  random_on = 1'b0;
  wait_idle();

  // The old set installs again, the new set still answers poisoned
  run_cmd(dir_agent(2), OP_READ_SHARED, mk_line(43, old_set));
  if (agents[dir_agent(2)].state_of(mk_line(43, old_set)) == ST_I)
    fail("miss in the cleared set not installed");
  run_cmd(dir_agent(3), OP_READ_SHARED, mk_line(43, new_set));
  if (agents[dir_agent(3)].state_of(mk_line(43, new_set)) != ST_I)
    fail("miss in the fenced set was installed");
  run_cmd(dir_agent(1), OP_WRITE_BACK, line);
  log_faults_end();
  finish_test();
endtask

// A range walk over a fenced set reports the fence, one beside it does not
task automatic t_maint_range_fenced();
  bit               have;
  bit        [31:0] status;
  int               set;
  int               way;
  err_head_t        r;
  set = 210;
  pool_around(50, 200, 220);
  active_agents = DIRECTED;
  net_delay_max = 6;
  issue_pm      = 40;
  need("fenced_miss");
  start();
  random_on = 1'b1;
  repeat (1500) @(negedge clk);
  fence_empty_way(set, mk_line(900, set));
  run_cmd(dir_agent(0), OP_READ_SHARED, mk_line(51, set));
  log_take(EC_UNCORR, '0, 2000, r, have);
  way = r.way;

  walk_start(WALK_CMD_RANGE, mk_line(50, 200), mk_line(50, 209));
  walk_finish(100000, status);
  if (status[2])
    fail($sformatf("range beside the fenced set reported a fence, status %08h", status));

  walk_start(WALK_CMD_RANGE, mk_line(50, 205), mk_line(50, 215));
  walk_finish(100000, status);
  if (!status[2])
    fail($sformatf("range over the fenced set did not report it, status %08h", status));
  log_take(EC_FENCE, 7'b0000_010, 2000, r, have);
  expect_field("FENCE set", r.set, set);
  expect_field("FENCE way", r.way, way);
  expect_field("FENCE line", r.line, set_line(set));
  expect_field("FENCE location valid", r.loc_valid, 1);
  random_on = 1'b0;
  log_faults_end();
  finish_test();
endtask

// ---- Scrub ----------------------------------------------------------------------------------------
// Single-bit errors in held and empty ways of sets that traffic does not
// touch are corrected and reported once each; traffic elsewhere goes on
task automatic t_maint_scrub();
  int                    sets        [         4];

  logic      [RAM_W-1:0] now_rows    [WAY_GROUPS];
  logic      [RAM_W-1:0] clean       [         4] [WAY_GROUPS];
  bit        [     31:0] value;
  int                    found       [         4];
  err_head_t             r;
  int                    count;
  int                    done_before;
  int                    started;
  sets = '{3, 40, 77, 120};
  pool_around(60, 600, 640);
  active_agents = DIRECTED;
  net_delay_max = 10;
  issue_pm      = 60;
  start();
  foreach (sets[i]) begin
    run_cmd(dir_agent(i), OP_READ_UNIQUE, mk_line(61, sets[i]));
    run_store(dir_agent(i), mk_line(61, sets[i]));
    run_cmd(dir_agent(i + 4), OP_READ_SHARED, mk_line(62, sets[i]));
  end
  settle(5);
  foreach (sets[i]) read_set(sets[i], clean[i]);
  foreach (sets[i]) inject(sets[i], (i * 5) % WAYS, 1);
  foreach (sets[i]) inject(sets[i], (i * 5 + 7) % WAYS, 1);

  random_on   = 1'b1;
  done_before = total_done();
  apb_write(R_SCRUB_INTERVAL, 32'd4);
  reg_expect(R_SCRUB_INTERVAL, 32'hFFFF_FFFF, 32'd4, "SCRUB_INTERVAL");
  apb_write(R_SCRUB_CTRL, 32'h1);
  started = cycle;
  do begin
    repeat (50) @(negedge clk);
    apb_read(R_SCRUB_STATUS, value);
    if (cycle - started > 20000) fail("scrub did not reach set 130 in 20,000 cycles");
  end while (int'(value[10:0]) <= 130 && value[31:16] == 0);
  $display("tb_top: scrub at set %0d after %0d cycles", value[10:0], cycle - started);
  if (cycle - started < 130 * 16) fail("scrub passes closer than 16 cycles apart");
  apb_write(R_SCRUB_CTRL, 32'h0);
  apb_read(R_SCRUB_STATUS, value);
  repeat (200) @(negedge clk);
  reg_expect(R_SCRUB_STATUS, 32'hFFFF_FFFF, value, "SCRUB_STATUS after ENABLE cleared");

  // Rows are clean again and each set gave one CORR record
  foreach (sets[i]) begin
    read_set(sets[i], now_rows);
    foreach (now_rows[g])
    if (now_rows[g] !== clean[i][g])
      fail($sformatf("set %0d group %0d not corrected: %h", sets[i], g, now_rows[g] ^ clean[i][g]));
  end
  foreach (found[i]) found[i] = 0;
  log_count(count);
  while (count > 0) begin
    log_pop(r);
    if (r.cls != EC_CORR) fail($sformatf("record of class %0d during the scrub", r.cls));
    foreach (sets[i]) if (r.set == sets[i]) found[i]++;
    count--;
  end
  foreach (sets[i]) begin
    if (found[i] != 1)
      fail($sformatf("%0d CORR records for set %0d, expected 1", found[i], sets[i]));
  end
  random_on = 1'b0;
  $display("tb_top: %0d requests completed during the scrub", total_done() - done_before);
  if (total_done() == done_before) fail("no request completed during the scrub");
  log_faults_end();
  finish_test();
endtask

// ---- Queue overflow ---------------------------------------------------------------------------
// More reports than the queue holds, none popped. Each stray drains from its
// holding register before the next, so only the queue-full drops count.
localparam int OVERFLOW_REPORTS = 12;

function automatic longint overflow_line(int index);
  return mk_line(70 + index, 310 + 7 * index);
endfunction

task automatic t_maint_overflow();
  bit        [31:0] value;
  err_head_t        r;
  int               dropped;
  net_delay_max = 3;
  need("dropped_strays");
  start();
  settle(5);
  reg_expect(R_ERR_QUEUE, 32'hFFFF_000F, 32'h0, "ERR_QUEUE before the strays");

  // Stray CompAcks while no tracker is live, well apart
  for (int i = 0; i < OVERFLOW_REPORTS; i++) begin
    send_stray(dir_agent(i), OP_COMP_ACK, NUM_TRK - 1 - i, 9 + i, overflow_line(i), 64'h0);
    settle(20);
  end

  // Queue full, the rest counted as overflow, every report counted by class
  dropped = OVERFLOW_REPORTS - LOG_DEPTH;
  apb_read(R_ERR_QUEUE, value);
  $display("tb_top: ERR_QUEUE %08h after %0d reports", value, OVERFLOW_REPORTS);
  expect_field("ERR_QUEUE.COUNT after the strays", value[3:0], LOG_DEPTH);
  expect_field("ERR_QUEUE.OVERFLOW after the strays", value[31:16], dropped);
  reg_expect(R_ERR_COUNT0 + 4 * EC_PROTO, 32'hFFFF, 32'(OVERFLOW_REPORTS), "ERR_COUNT5");
  for (int c = 0; c < ERR_CLASSES; c++)
    if (c != EC_PROTO)
      reg_expect(R_ERR_COUNT0 + 4 * c, 32'hFFFF, 32'h0, "ERR_COUNT of other classes");
  reg_expect(R_ERR_STATUS, 32'hFFFF_FFFF, 32'(1) << EC_PROTO, "ERR_STATUS after the strays");
  if (irq) fail("irq high with ERR_ENABLE clear");

  // Head record is the first stray, read without popping
  apb_read(R_ERR_HEAD_INFO, value);
  expect_field("head VALID before the clear", value[31], 1);
  expect_field("head DETAIL before the clear", value[6:4], PK_STRAY);
  expect_field("head CLASS before the clear", value[2:0], EC_PROTO);

  // Clearing OVERFLOW leaves the records and the counters
  apb_write(R_ERR_CLEAR, ERR_CLEAR_OVERFLOW);
  apb_read(R_ERR_QUEUE, value);
  expect_field("ERR_QUEUE.OVERFLOW after ERR_CLEAR", value[31:16], 0);
  expect_field("ERR_QUEUE.COUNT after ERR_CLEAR", value[3:0], LOG_DEPTH);
  reg_expect(R_ERR_COUNT0 + 4 * EC_PROTO, 32'hFFFF, 32'(OVERFLOW_REPORTS),
             "ERR_COUNT5 after clearing OVERFLOW");

  // Records in report order, the first eight strays
  for (int i = 0; i < LOG_DEPTH; i++) begin
    string what;
    what = $sformatf("record %0d", i);
    log_pop(r);
    expect_field({what, " VALID"}, r.valid, 1);
    expect_field({what, " class"}, r.cls, EC_PROTO);
    expect_field({what, " detail"}, r.detail, PK_STRAY);
    expect_field({what, " line"}, r.line, overflow_line(i));
    expect_field({what, " source valid"}, r.src_valid, 1);
    expect_field({what, " source"}, r.src, dir_agent(i));
    expect_unnamed(what, r);
    apb_read(R_ERR_QUEUE, value);
    expect_field({what, " COUNT after its pop"}, value[3:0], LOG_DEPTH - 1 - i);
    expect_field({what, " OVERFLOW after its pop"}, value[31:16], 0);
  end

  // Empty queue: head fields read as 0
  reg_expect(R_ERR_QUEUE, 32'hFFFF_FFFF, 32'h0, "ERR_QUEUE once emptied");
  reg_expect(R_ERR_HEAD_INFO, 32'hFFFF_FFFF, 32'h0, "ERR_HEAD_INFO once emptied");
  reg_expect(R_ERR_HEAD_ADDR_LO, 32'hFFFF_FFFF, 32'h0, "ERR_HEAD_ADDR_LO once emptied");
  reg_expect(R_ERR_HEAD_ADDR_HI, 32'hFFFF_FFFF, 32'h0, "ERR_HEAD_ADDR_HI once emptied");
  reg_expect(R_ERR_HEAD_CODE, 32'hFFFF_FFFF, 32'h0, "ERR_HEAD_CODE once emptied");
  log_faults_end();
  finish_test();
endtask

// ---- Walk pass bound ----------------------------------------------------------------------------
// The wait of a walk pass, from one change of WALK_RECALLS.COUNT to the next
// while WALK_PROGRESS.SET stays on one set, is at most 81 + k / 8 rounded up
// rounds of A + L + 40 cycles, with k the position of the walk's ticket. The
// registers are sampled, so each wait is known only within the sample
// interval, and the verdict takes its lower end. k is the largest position
// of a wait of the walk's ticket that overlaps the interval, or 1 without
// one. The scrub runs at its shortest interval (16 cycles) through the
// sweep, so walk and scrub passes take turns for the pipeline slot.
localparam int WALK_WAIT_BASE = 81;
localparam int WALK_SCRUB_INTERVAL = 16;

int walk_lo [$];
int walk_hi [$];
int walk_low[$];

function automatic int walk_position(int lo, int hi);
  int position;
  position = 1;
  foreach (ticket_waits[i]) begin
    tb_ticket_wait_t w;
    int              finish;
    w      = ticket_waits[i];
    finish = w.finish >= 0 ? w.finish : cycle;
    if (w.ticket != NUM_GEN_TRK || w.start > hi || finish < lo) continue;
    if (w.position > position) position = w.position;
  end
  return position;
endfunction

// A sweep while agents stream misses into one full set, which keeps every
// recall tracker busy with victims, and overload keeps the general trackers
// full. Every ticket's wait, the walk's among them, is checked against the
// recall queue bound as well.
task automatic t_maint_walk_bound();
  bit     [31:0] status;
  bit     [31:0] count;
  bit     [31:0] set_now;
  bit     [31:0] last_count;
  bit     [31:0] last_set;
  bit     [31:0] scrub_before;
  bit     [31:0] scrub_after;
  longint        lines          [WAYS];
  int            sets           [   4];
  int            hot_set;
  int            sample_lo;
  int            sample_hi;
  int            previous_lo;
  int            change_lo;
  int            change_hi;
  int            have_change;
  int            wait_low;
  int            samples;
  int            started;
  int            walk_victims;
  int            round;
  int            position;
  bit            met;
  int            bound;
  int            worst_low;
  int            worst_bound;
  int            worst_position;
  int            checked;
  int            late;
  int            least_slack;
  hot_set = 900;
  net_delay_max = 10;
  need("victims");
  start();

  // Four full sets for the sweep, half of their owned lines dirty
  foreach (sets[i]) begin
    sets[i] = 1000 + i * 97;
    fill_set(sets[i], 80, i % WAYS, lines);
    for (int k = 0; k < WAYS; k += 2)
    foreach (agents[a]) if (agents[a].state_of(lines[k]) == ST_E) send_store(a, lines[k]);
  end
  settle(5);

  // Sixteen agents keep the general trackers full and credit grants owed,
  // so recalls have only the reserved trackers, and eight stream fresh
  // ReadShared misses into one full set, which keeps those busy with victims
  pool_large(1024);
  active_agents   = 24;
  stream_mode     = 1;
  stream_from     = 16;
  cold_set        = hot_set;
  issue_pm        = 300;
  wd_idle         = 8000;
  weight[CORE_AT] = 0;
  life_start();
  random_on = 1'b1;
  repeat (1000) @(negedge clk);
  if (victims_seen == 0) fail("the misses made no victim recall before the sweep");

  apb_read(R_SCRUB_STATUS, scrub_before);
  apb_write(R_SCRUB_INTERVAL, WALK_SCRUB_INTERVAL);
  apb_write(R_SCRUB_CTRL, 32'h1);
  walk_start(WALK_CMD_SWEEP, 0, 0);
  started      = cycle;
  walk_victims = victims_seen;
  apb_read(R_WALK_RECALLS, last_count);
  last_set    = '1;
  sample_lo   = cycle;
  change_lo   = 0;
  change_hi   = 0;
  have_change = 0;
  samples     = 0;
  walk_lo.delete();
  walk_hi.delete();
  walk_low.delete();
  forever begin
    previous_lo = sample_lo;
    sample_lo   = cycle;
    apb_read(R_WALK_PROGRESS, set_now);
    apb_read(R_WALK_RECALLS, count);
    sample_hi = cycle;
    samples++;
    if (count[23:0] != last_count[23:0]) begin
      // The change fell between the start of the previous sample and the end
      // of this one
      if (have_change && set_now[10:0] == last_set[10:0]) begin
        walk_lo.push_back(change_lo);
        walk_hi.push_back(sample_hi);
        walk_low.push_back(previous_lo - change_hi);
      end
      change_lo   = previous_lo;
      change_hi   = sample_hi;
      have_change = 1;
      last_count  = count;
      last_set    = set_now;
    end
    if (samples % 16 == 0) begin
      apb_read(R_WALK_STATUS, status);
      if (status[1]) break;
    end
    if (cycle - started > 600000) fail("sweep not done after 600000 cycles");
  end
  walk_victims = victims_seen - walk_victims;
  random_on    = 1'b0;
  apb_write(R_SCRUB_CTRL, 32'h0);
  apb_read(R_SCRUB_STATUS, scrub_after);
  walk_finish(1000, status);
  wait_idle();
  life_stop();

  // Walk pass waits against the bound of their own interval
  round          = ticket_round();
  worst_low      = -1;
  least_slack    = 1 << 30;
  worst_bound    = 0;
  worst_position = 0;
  checked        = 0;
  late           = 0;
  foreach (walk_low[i]) begin
    position = walk_position(walk_lo[i], walk_hi[i]);
    checked++;
    bound = WALK_WAIT_BASE + ticket_bound(position, round);
    if (bound - walk_low[i] < least_slack) least_slack = bound - walk_low[i];
    if (walk_low[i] > worst_low) begin
      worst_low      = walk_low[i];
      worst_bound    = bound;
      worst_position = position;
    end
    if (walk_low[i] > bound) begin
      late++;
      report_case($sformatf(
                  "cycle %0d, walk pass wait of at least %0d cycles, position %0d, bound %0d",
                  walk_hi[i],
                  walk_low[i],
                  position,
                  bound
                  ));
    end
  end
  $display("tb_top: %0d walk pass waits measured, %0d victim recalls in the sweep", checked,
           walk_victims);
  $display("tb_top: scrub status %08h before the sweep, %08h after it", scrub_before,
           scrub_after);
  $display("tb_top: worst walk pass wait at least %0d cycles, position %0d, least slack %0d",
           worst_low, worst_position, least_slack);
  met = late == 0 && checked > 0;
  target($sformatf("walk_pass_wait %0d %0d", worst_low, worst_bound), verdict(met));
  if (checked == 0) fail("no walk pass wait was measured on one set");
  if (walk_victims == 0) fail("no victim recall was made while the sweep ran");
  if (scrub_after == scrub_before) fail("the scrub made no pass during the sweep");
  if (late != 0) fail($sformatf("%0d walk pass waits above the bound", late));
  if (!walk_ticket_seen()) fail("the walk's ticket was never given a tracker");
  ticket_verdict("walk_ticket_wait", life_started, 1'b1);
  ticket_verdict("recall_ticket_wait", life_started, 1'b0);
  if (ticket_live != 0) fail($sformatf("%0d tickets still in the queue at the end", ticket_live));
  log_faults_end();
  finish_test();
endtask

// ---- Walk pass results at the port -----------------------------------------------------------------
// Each walk pass takes at most 40 cycles from the result of the previous one.
// WALK_PROGRESS.SET names the set that the walk is on, and a pass that finds
// nothing to recall finishes that set and moves the walk to its next set. On
// a walk that recalls nothing, each change of the register after the walk
// has reached its first set is therefore the result of one pass per set
// passed. The register is read back to back, each read giving its value in
// its first access cycle, so a change is known only to lie between two
// reads, and the verdict takes the shortest gap that the reads allow.
localparam int WALK_PASS_MAX = 40;

// The filter initialization ends in the cycle in which the I/O slave is first
// ready
localparam int INIT_END = RST_IO_CYCLE;

int pass_results;
int pass_late;
int pass_worst;

function automatic void pass_results_clear();
  pass_results = 0;
  pass_late    = 0;
  pass_worst   = 0;
endfunction

// A read with its setup phase at once, and the cycle of the value it returns
task automatic walk_sample(int addr, output bit [31:0] value, output int at);
  bit err;
  apb_transfer(1'b0, addr, '0, 1'b1, value, err);
  if (err) fail($sformatf("APB read of 0x%03h ended with PSLVERR", addr));
  at = cycle - 1 - apb_last_wait;
endtask

// Follows WALK_PROGRESS while the walk visits the sets first upward, from
// cycle from, in which it may offer its first pass, until the register reads
// stop. progress is the set the register showed at the command, and until
// the walk reaches set first the register may still show it, or 0. No result
// can be seen in cycle from or earlier. first_at is the read that showed the
// first result.
task automatic walk_follow(string what, int from, int progress, int first, int stop, int limit,
                           output int first_at);
  bit [31:0] value;
  int        at;
  int        set;
  int        index;
  int        old_at;
  int        changed_at;
  int        started;
  bit        reached;
  index      = 0;
  first_at   = -1;
  reached    = progress == first;
  old_at     = from - 1;
  changed_at = from;
  started    = cycle;
  while (!reached || index < stop - first) begin
    walk_sample(R_WALK_PROGRESS, value, at);
    set = int'(value[10:0]);
    if (!reached && set != first && (set == progress || set == 0)) begin
      if (at > old_at) old_at = at;
    end else if (set < first + index || set > stop) begin
      fail($sformatf("%s: WALK_PROGRESS moved from set %0d to set %0d", what, first + index, set));
    end else if (set == first + index) begin
      reached = 1'b1;
      if (at > old_at) old_at = at;
    end else begin
      int passes;
      int gap;
      if (at <= from)
        fail($sformatf(
             "%s: WALK_PROGRESS reads set %0d in cycle %0d, before the first pass could be offered in cycle %0d",
             what,
             set,
             at,
             from
             ));
      passes = set - first - index;
      gap    = old_at + 1 - changed_at;
      if (first_at < 0) first_at = at;
      pass_results += passes;
      if (passes == 1 && gap > pass_worst) pass_worst = gap;
      if (gap > WALK_PASS_MAX * passes) begin
        pass_late++;
        report_case($sformatf(
                    "%s: WALK_PROGRESS reached set %0d at least %0d cycles after cycle %0d, %0d passes of at most %0d cycles",
                    what,
                    set,
                    gap,
                    changed_at,
                    passes,
                    WALK_PASS_MAX
                    ));
      end
      reached    = 1'b1;
      index      = set - first;
      changed_at = at;
      old_at     = at;
    end
    if (cycle - started > limit)
      fail($sformatf("%s: WALK_PROGRESS did not reach set %0d in %0d cycles", what, stop, limit));
  end
endtask

// A walk that recalls nothing and finds the write buffer empty ends within
// 40 cycles per set visited
task automatic walk_done_timed(string what, int from, int sets);
  bit [31:0] status;
  int        at;
  int        old_at;
  int        gap;
  old_at = from - 1;
  forever begin
    walk_sample(R_WALK_STATUS, status, at);
    if (status[1]) break;
    if (!status[0]) fail($sformatf("%s: walk neither busy nor done, status %08h", what, status));
    old_at = at;
    if (at - from > WALK_PASS_MAX * sets + 2000)
      fail($sformatf("%s: walk not done %0d cycles after cycle %0d", what, at - from, from));
  end
  gap = old_at + 1 - from;
  if (gap > WALK_PASS_MAX * sets) begin
    pass_late++;
    report_case($sformatf("%s: DONE at least %0d cycles after cycle %0d, %0d sets of at most %0d cycles",
                          what, gap, from, sets, WALK_PASS_MAX));
  end
endtask

task automatic walk_results_end(string name);
  $display("tb_top: %0d walk pass results timed, longest single pass at least %0d cycles, %0d late",
           pass_results, pass_worst, pass_late);
  target($sformatf("%s %0d %0d", name, pass_worst, WALK_PASS_MAX), verdict(pass_late == 0));
  if (pass_results == 0) fail("no walk pass result was timed");
  if (pass_late != 0) fail($sformatf("%0d walk pass results later than their bound", pass_late));
endtask

// ---- Walk beside scrub passes -------------------------------------------------------------------
// Every agent keeps requesting 18 lines of one set, so the set stays full and
// its lookups keep it in the pipeline most of the time, while the scrub runs
// at every interval from 16 to 115 cycles. At each interval a range walk over
// the hot set and its two neighbours, on a tag no agent requests, recalls
// nothing, and the results of its passes on the set below the hot set and on
// the hot set are timed. A second walk over the same sets recalls one hot
// line.
localparam int HOT_LINES = 18;
localparam int COLD_TAG = 900;
localparam int SCRUB_INTERVAL_FIRST = 16;
localparam int SCRUB_INTERVAL_LAST = 115;

task automatic t_walk_beside_scrub();
  bit     [31:0] status;
  bit     [31:0] progress;
  bit     [31:0] scrub_before;
  bit     [31:0] scrub_after;
  int            hot_set;
  int            hot_tag;
  int            first_at;
  longint        hot_recalls;
  string         what;
  hot_set = 700;
  pool_one_set(hot_set, HOT_LINES);
  net_delay_max   = 6;
  mem_lat         = 20;
  issue_pm        = 250;
  weight[CORE_AT] = 0;
  need("victims");
  start();
  random_on = 1'b1;
  repeat (1000) @(negedge clk);
  pass_results_clear();
  hot_recalls = 0;
  apb_read(R_SCRUB_STATUS, scrub_before);
  apb_write(R_SCRUB_INTERVAL, SCRUB_INTERVAL_FIRST);
  apb_write(R_SCRUB_CTRL, 32'h1);

  for (int interval = SCRUB_INTERVAL_FIRST; interval <= SCRUB_INTERVAL_LAST; interval++) begin
    what = $sformatf("scrub interval %0d", interval);
    apb_write(R_SCRUB_INTERVAL, 32'(interval));

    // Nothing to recall, two passes timed
    apb_read(R_WALK_PROGRESS, progress);
    walk_start(WALK_CMD_RANGE, mk_line(COLD_TAG, hot_set - 1), mk_line(COLD_TAG, hot_set + 1));
    walk_follow(what, cycle, int'(progress[10:0]), hot_set - 1, hot_set + 1, 5000, first_at);
    walk_finish(20000, status);
    if (status[6:4] != {1'b1, 2'(WALK_OP_RANGE)} || status[2])
      fail($sformatf("%s: walk over the hot set ended with status %08h", what, status));

    // One hot line
    hot_tag = 1 + interval % HOT_LINES;
    walk_start(WALK_CMD_RANGE, mk_line(hot_tag, hot_set - 1), mk_line(hot_tag, hot_set + 1));
    walk_finish(20000, status);
    hot_recalls += hkm_maint_count(1);
  end

  apb_write(R_SCRUB_CTRL, 32'h0);
  apb_read(R_SCRUB_STATUS, scrub_after);
  random_on = 1'b0;
  $display("tb_top: scrub status %08h before the walks, %08h after them, %0d hot lines recalled",
           scrub_before, scrub_after, hot_recalls);
  if (scrub_after == scrub_before) fail("the scrub made no pass during the walks");
  if (hot_recalls == 0) fail("no walk recalled a hot line");
  walk_results_end("walk_pass_beside_scrub");
  log_faults_end();
  finish_test();
endtask

// ---- Walk written during the initialization -----------------------------------------------------
// A walk command written during the filter initialization is accepted, and its
// passes start when the initialization ends, so the first result comes within
// 40 cycles of that end and never before it. After a reset in mid-traffic the
// command is written 5 to 205 cycles into the initialization, which starts at
// edge 2 of the deassertion, and the agents stay idle until the timed part of
// the walk is over. Range walks visit four empty sets, so each of their pass
// results is timed and the walk ends within 40 cycles per set of the end of
// the initialization. Sweeps are timed over their first sets and then run to
// DONE beside traffic. Some passes also enable the scrub during the
// initialization.
localparam int INIT_WALKS = 9;
localparam int INIT_RANGE_SETS = 4;
localparam int SWEEP_TIMED_SETS = 32;

task automatic t_walk_during_init();
  int offsets[INIT_WALKS] = '{5, 30, 55, 80, 105, 130, 155, 180, 205};
  pool_large(1024);
  net_delay_max   = 10;
  issue_pm        = 40;
  weight[CORE_AT] = 0;
  start();
  pass_results_clear();

  for (int pass = 0; pass < INIT_WALKS; pass++) begin
    int            offset;
    bit            sweep;
    bit            scrub;
    int            first;
    int            stop;
    int            base;
    int            from;
    int            first_at;
    longint        first_line;
    longint        last_line;
    bit     [31:0] cmd;
    bit     [31:0] status;
    bit     [31:0] value;
    string         what;
    offset     = offsets[pass];
    sweep      = pass % 4 == 0;
    scrub      = pass % 3 == 1;
    first      = sweep ? 0 : 300 + 8 * pass;
    stop       = sweep ? SWEEP_TIMED_SETS : first + INIT_RANGE_SETS - 1;
    first_line = mk_line(9, first);
    last_line  = mk_line(9, first + INIT_RANGE_SETS - 1);
    cmd        = sweep ? WALK_CMD_SWEEP : WALK_CMD_RANGE;
    what       = $sformatf("%s written %0d cycles into the initialization", sweep ? "sweep" : "range",
                           offset);
    if (scrub) what = {what, " beside the scrub"};
    random_on  = 1'b1;
    repeat (1500) @(negedge clk);

    // Reset, then the registers and the command from cycle 0 of the deassertion
    reset_assert(1 + pass % 3);
    base = cycle + 1;
    fork
      reset_model_start();
      begin
        if (scrub) begin
          apb_write(R_SCRUB_INTERVAL, WALK_SCRUB_INTERVAL);
          apb_write(R_SCRUB_CTRL, 32'h1);
        end
        if (!sweep) walk_range_regs(first_line, last_line);
        while (cycle - base < offset - 2) @(negedge clk);
        if (cycle - base != offset - 2)
          fail($sformatf("%s: the command could not be set up in cycle %0d", what, offset - 1));
        walk_command(cmd, first_line, last_line);
      end
    join
    if (reset_cycle() != cycle - base)
      fail($sformatf("%s: deassertion cycle %0d, the reset checker counts %0d", what, cycle - base,
                     reset_cycle()));
    $display("tb_top: %s, its access ending in cycle %0d of the deassertion", what, offset + 1);

    // Accepted and busy during the initialization
    apb_read(R_WALK_STATUS, status);
    if (cycle - base >= INIT_END) fail($sformatf("%s: status read after the initialization", what));
    if (status[5:0] != {sweep ? 2'(WALK_OP_SWEEP) : 2'(WALK_OP_RANGE), 4'b0001})
      fail($sformatf("%s: WALK_STATUS %08h during the initialization", what, status));

    // Pass results from the end of the initialization
    from = base + INIT_END;
    walk_follow(what, from, 0, first, stop, 5000, first_at);
    $display("tb_top: %s: first pass result seen by cycle %0d of the deassertion", what,
             first_at - base);
    if (!sweep) walk_done_timed(what, from, INIT_RANGE_SETS);
    random_on = 1'b1;
    walk_finish(sweep ? 300000 : 2000, status);
    if (status[6] != !sweep || status[2] || status[3])
      fail($sformatf("%s: walk ended with status %08h", what, status));
    if (scrub) begin
      apb_read(R_SCRUB_STATUS, value);
      if (value[10:0] == 0 && value[31:16] == 0)
        fail($sformatf("%s: the scrub made no pass, SCRUB_STATUS %08h", what, value));
    end
  end

  repeat (2000) @(negedge clk);
  random_on = 1'b0;
  walk_results_end("walk_pass_after_init");
  log_faults_end();
  finish_test();
endtask

// ---- Dispatch ---------------------------------------------------------------------------------------
task automatic run_maint_test(string name);
  case (name)
    "maint_regs":         t_maint_regs();
    "maint_errors":       t_maint_errors();
    "maint_ecc_groups":   t_maint_ecc_groups();
    "maint_range":        t_maint_range();
    "maint_sweep":        t_maint_sweep();
    "maint_sweep_full":   t_maint_sweep_full();
    "maint_range_hot":    t_maint_range_hot();
    "maint_fence_flush":  t_maint_fence_flush();
    "maint_range_fenced": t_maint_range_fenced();
    "maint_scrub":        t_maint_scrub();
    "maint_overflow":     t_maint_overflow();
    "maint_walk_bound":   t_maint_walk_bound();
    "maint_coarse_walk":  t_maint_coarse_walk();
    default:              fail($sformatf("unknown test %s", name));
  endcase
endtask
