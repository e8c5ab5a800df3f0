// ============================================================================
// hk_tb_tests_reset.svh  Reset and port timing tests of tb_top
// ============================================================================

// ---- Reset with the environment ------------------------------------------------------
// rst_n falls at the current falling edge, in cycle -1 of the assertion, and
// is sampled low at the given number of edges. The agents, the network, the
// memory and the I/O master are reset with the block. The task returns at the
// falling edge in cycle -1 of the deassertion, with rst_n high.
task automatic reset_assert(int edges);
  random_on = 1'b0;
  model_on  = 1'b0;
  rst_n     = 1'b0;
  repeat (edges) @(negedge clk);
  net.reset();
  foreach (agents[a]) agents[a].reset();
  outstanding     = 0;
  out_depth_given = 1'b0;
  last_progress   = cycle;
  rst_n           = 1'b1;
endtask

// The units run until edge 2 of the assertion, which can be edge 1 of the
// deassertion, so the model starts in cycle 1 of the deassertion.
task automatic reset_model_start();
  repeat (2) @(negedge clk);
  model_start();
  model_on = 1'b1;
endtask

function automatic bit [31:0] reset_value(int addr);
  reg_t regs[$];
  reg_table(regs);
  foreach (regs[i]) if (regs[i].addr == addr) return regs[i].reset;
  return '0;
endfunction

// Cycle of the deassertion that the reset checker counts, -1 in reset
function automatic int reset_cycle();
  return u_dut.u_tb_reset_chk.rst_cycle;
endfunction

// ---- Live outputs at reset -------------------------------------------------------------
// Review row 25: rst_n falls while the I/O slave holds RVALID, the memory
// master holds AWVALID and an APB access phase is live. The APB access starts
// lead cycles before rst_n falls, so the first access cycle, which has PREADY
// low, or the second, which completes, is in cycle -1 of the assertion. The
// reset checker holds every ready and valid output low from cycle 0.
task automatic t_reset_live();
  int        edges[3] = '{1, 2, 6};
  io_random_setup();
  mem_jitter = 20;
  start();
  for (int pass = 0; pass < 6; pass++) begin
    int lead;
    bit write;
    bit completed;
    int started;
    lead  = pass % 3;
    write = pass < 3;
    random_on = 1'b1;
    repeat (1500) @(negedge clk);

    // Hold R and the memory write address until both are presented
    u_io.r_stall = 1'b1;
    mem_aw_pct   = 0;
    started      = cycle;
    while (!(io_rvalid && mem_awvalid)) begin
      @(negedge clk);
      if (cycle - started > 4000) fail("RVALID and memory AWVALID not live together");
    end

    // APB setup phase, then the access phase up to the falling edge of rst_n
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = 12'(write ? R_SCRUB_INTERVAL : R_ID);
    apb_pwdata  = 32'h0000_0345;
    completed   = 1'b0;
    repeat (lead) begin
      @(posedge clk);
      if (apb_pready) fail("PREADY high in the setup or first access cycle");
      @(negedge clk);
      apb_penable = 1'b1;
    end
    if (!io_rvalid || !mem_awvalid) fail("RVALID or memory AWVALID dropped before its handshake");
    $display("tb_top: reset %0d with RVALID, memory AWVALID and an APB %s %s live, %0d low edges",
             pass, write ? "write" : "read", lead == 0 ? "setup phase" : "access phase",
             edges[pass%3]);

    // rst_n falls in cycle -1 of the assertion; the access is held through the reset
    random_on = 1'b0;
    model_on  = 1'b0;
    rst_n     = 1'b0;
    @(posedge clk);
    completed = apb_psel && apb_penable && apb_pready;
    if (completed != (lead == 2))
      fail($sformatf("APB access with %0d cycles before the reset: completed at edge 0 %0d",
                     lead, completed));
    @(negedge clk);
    apb_penable = 1'b1;
    repeat (edges[pass%3] - 1) @(negedge clk);
    net.reset();
    foreach (agents[a]) agents[a].reset();
    outstanding     = 0;
    out_depth_given = 1'b0;
    last_progress   = cycle;
    u_io.r_stall    = 1'b0;
    mem_aw_pct      = 100;
    apb_idle();
    rst_n = 1'b1;
    reset_model_start();
    wait_ready();

    // A write that completed at edge 0 is undone at edge 2
    reg_expect(R_SCRUB_INTERVAL, 32'hFFFF_FFFF, reset_value(R_SCRUB_INTERVAL),
               "SCRUB_INTERVAL after the reset");
  end
  random_on = 1'b1;
  repeat (2000) @(negedge clk);
  finish_test();
endtask

// ---- Outbound credits at the deassertion ---------------------------------------------------
// Review row 24: the link model returns every outbound credit in the first
// cycles of the deassertion, from cycle -1, after one return sampled at the
// last low edge that the block must drop. Slow returns then make the block
// spend every credit it holds, so the fewest credits the port checker counts
// must reach zero on each channel.
localparam int EARLY_DEPTH = 3;

task automatic t_reset_credits();
  int edges[3] = '{1, 3, 8};
  pool_small();
  for (int i = 0; i < 32; i++) pool.push_back(mk_line(60 + i, (i * 67) % NUM_SETS));
  out_depth = EARLY_DEPTH;
  issue_pm  = 150;
  start();
  run_random(1000);
  for (int pass = 0; pass < 3; pass++) begin
    int fewest[NUM_CH];
    int stop;
    random_on = 1'b0;

    // One return in cycle -2 of the deassertion, which the block drops, and
    // one in cycle -1, which it counts
    if (edges[pass] == 1) crd_rtn_next = 4'b1110;
    @(negedge clk);
    model_on = 1'b0;
    rst_n    = 1'b0;
    for (int i = 0; i < edges[pass]; i++) begin
      if (i >= edges[pass] - 2) crd_rtn_next = 4'b1110;
      @(negedge clk);
    end
    net.reset();
    foreach (agents[a]) agents[a].reset();
    outstanding   = 0;
    last_progress = cycle;
    for (int ch = CH_RSP; ch < NUM_CH; ch++) net.out_owed[ch] = EARLY_DEPTH - 1;
    out_depth_given = 1'b1;
    out_rtn_pct     = '{100, 100, 100, 100};
    rst_n           = 1'b1;
    reset_model_start();
    @(negedge clk);
    for (int ch = CH_RSP; ch < NUM_CH; ch++)
      if (u_port_chk.out_credit[ch] != EARLY_DEPTH)
        fail($sformatf("pass %0d: %0d %s credits counted after the returns of cycles -1 to 1, expected %0d",
                       pass, u_port_chk.out_credit[ch], chan_e'(ch), EARLY_DEPTH));
    wait_ready();

    // Slow returns with stalls: the block must spend all its credits
    out_rtn_pct   = '{100, 20, 20, 20};
    out_stall_pm  = 10;
    out_stall_len = 40;
    foreach (fewest[ch]) fewest[ch] = EARLY_DEPTH;
    random_on = 1'b1;
    stop      = cycle + 5000;
    while (cycle < stop) begin
      @(negedge clk);
      for (int ch = CH_RSP; ch < NUM_CH; ch++)
        if (int'(u_port_chk.out_credit[ch]) < fewest[ch]) fewest[ch] = int'(u_port_chk.out_credit[ch]);
    end
    $display("tb_top: pass %0d, %0d low edges: fewest credits held RSP %0d DAT %0d SNP %0d",
             pass, edges[pass], fewest[CH_RSP], fewest[CH_DAT], fewest[CH_SNP]);
    for (int ch = CH_RSP; ch < NUM_CH; ch++)
      if (fewest[ch] != 0)
        fail($sformatf("pass %0d: the block never spent more than %0d of its %0d %s credits",
                       pass, EARLY_DEPTH - fewest[ch], EARLY_DEPTH, chan_e'(ch)));

    // Full traffic
    out_rtn_pct  = '{100, 100, 100, 100};
    out_stall_pm = 0;
    repeat (3000) @(negedge clk);
  end
  random_on = 1'b0;
  wait_idle();
  while (net.out_owed[CH_RSP] + net.out_owed[CH_DAT] + net.out_owed[CH_SNP] != 0) @(negedge clk);
  @(negedge clk);
  for (int ch = CH_RSP; ch < NUM_CH; ch++)
    if (u_port_chk.out_credit[ch] != EARLY_DEPTH)
      fail($sformatf("%s: %0d credits with the block at the end, expected %0d", chan_e'(ch),
                     u_port_chk.out_credit[ch], EARLY_DEPTH));
  finish_test();
endtask

// ---- First access after reset ------------------------------------------------------------------
// An access on every port in the first cycle that the specification allows:
// an APB setup phase in cycle 0, AR and AW presented from cycle 0 and accepted
// in cycle 257, and requests waiting at the inbound port, the first of which
// arrives in cycle 259, one cycle after the first credit.
task automatic t_reset_first();
  int edges[3] = '{1, 2, 5};
  pool_small();
  for (int i = 0; i < 32; i++) pool.push_back(mk_line(90 + i, (i * 29) % NUM_SETS));
  issue_pm = 80;
  start();
  run_random(2000);
  for (int pass = 0; pass < 3; pass++) begin
    int        r;
    int        w;
    int        apb_setup;
    int        apb_done;
    int        ar_at;
    int        aw_at;
    int        credit_at;
    int        flit_at;
    bit        write;
    bit [31:0] value;
    bit        err;
    write = pass == 1;
    reset_assert(edges[pass]);
    r         = u_io.read_line(1, pool[8]);
    w         = u_io.write_line(2, pool[9]);
    apb_setup = -2;
    apb_done  = -2;
    ar_at     = -2;
    aw_at     = -2;
    credit_at = -2;
    flit_at   = -2;
    fork
      apb_transfer(write, write ? R_SCRUB_INTERVAL : R_ID, 32'h0000_0789, 1'b0, value, err);
      begin
        // Agent requests wait for the model, which starts in cycle 1
        reset_model_start();
        for (int a = 0; a < 8; a++)
          send_cmd(a, a % 2 != 0 ? OP_READ_UNIQUE : OP_READ_SHARED, pool[a]);
      end
      while (flit_at < -1 || ar_at < -1 || aw_at < -1 || apb_done < -1) begin
        @(posedge clk);
        if (reset_cycle() >= RST_STEADY_CYCLE)
          fail($sformatf("an access was not taken within %0d cycles of reset", RST_STEADY_CYCLE));
        if (apb_setup < -1 && apb_psel && !apb_penable) apb_setup = reset_cycle();
        if (apb_done < -1 && apb_psel && apb_penable && apb_pready) apb_done = reset_cycle();
        if (ar_at < -1 && io_arvalid && io_arready) ar_at = reset_cycle();
        if (aw_at < -1 && io_awvalid && io_awready) aw_at = reset_cycle();
        if (credit_at < -1 && lnk_in_crd_rtn[CH_REQ]) credit_at = reset_cycle();
        if (flit_at < -1 && lnk_in_valid) flit_at = reset_cycle();
      end
    join
    $display("tb_top: pass %0d, %0d low edges: APB setup in cycle %0d ends in %0d, AR in %0d, AW in %0d, first credit in %0d, first request in %0d",
             pass, edges[pass], apb_setup, apb_done, ar_at, aw_at, credit_at, flit_at);
    if (err) fail("the first APB access after reset ended with PSLVERR");
    if (apb_setup != 0 || apb_done != 2)
      fail($sformatf("APB access set up in cycle %0d ended in cycle %0d, expected 0 and 2",
                     apb_setup, apb_done));
    if (!write && value != reset_value(R_ID))
      fail($sformatf("HK_ID read %08h in the first access after reset", value));
    if (ar_at != RST_IO_CYCLE || aw_at != RST_IO_CYCLE)
      fail($sformatf("AR accepted in cycle %0d and AW in cycle %0d, expected %0d", ar_at, aw_at,
                     RST_IO_CYCLE));
    if (credit_at != RST_CRD_CYCLE || flit_at != RST_CRD_CYCLE + 1)
      fail($sformatf("first credit in cycle %0d and first request in cycle %0d, expected %0d and %0d",
                     credit_at, flit_at, RST_CRD_CYCLE, RST_CRD_CYCLE + 1));
    if (write)
      reg_expect(R_SCRUB_INTERVAL, 32'hFFFF_FFFF, 32'h0000_0789, "SCRUB_INTERVAL written at reset");
    io_expect(r, IO_OKAY, "read presented at reset");
    io_expect(w, IO_OKAY, "write presented at reset");
    run_random(2000);
  end
  finish_test();
endtask

// ---- I/O slot turns -----------------------------------------------------------------------
// Every I/O slot is kept in use while AR and AW both hold a request, so each
// freed slot is contested. The slot checker holds both readies to the table
// of the specification and every wait to its second cycle with a free slot.
int turn_line_next;

function automatic longint turn_line();
  turn_line_next++;
  return mk_line(4000 + turn_line_next / NUM_SETS, (turn_line_next * 7) % NUM_SETS);
endfunction

// One phase of steady streams, with the figures of the slot checker over it
task automatic io_turn_phase(string name, int cycles, int rready_pct, int bready_pct,
                             int partial_pct);
  int ar_base;
  int aw_base;
  int contested_base;
  int full_base;
  int ar_count;
  int aw_count;
  int contested;
  int full;
  int stop;
  int issued;
  u_io.rready_pct = rready_pct;
  u_io.bready_pct = bready_pct;
  ar_base         = u_dut.u_tb_io_turn_chk.ar_accepts;
  aw_base         = u_dut.u_tb_io_turn_chk.aw_accepts;
  contested_base  = u_dut.u_tb_io_turn_chk.contested;
  full_base       = u_dut.u_tb_io_turn_chk.full_cycles;
  stop            = cycle + cycles;
  issued          = 0;
  while (cycle < stop) begin
    @(negedge clk);
    while (u_io.ar_q.size() < 2) begin
      void'(u_io.read_line(issued % 8, turn_line()));
      issued++;
    end
    while (u_io.aw_q.size() < 2) begin
      if (u_io.rng.pct(partial_pct))
        void'(u_io.write_part(8 + issued % 8, turn_line(), 8 * u_io.rng.range(0, 7), 8));
      else void'(u_io.write_line(8 + issued % 8, turn_line()));
      issued++;
    end
  end
  ar_count  = u_dut.u_tb_io_turn_chk.ar_accepts - ar_base;
  aw_count  = u_dut.u_tb_io_turn_chk.aw_accepts - aw_base;
  contested = u_dut.u_tb_io_turn_chk.contested - contested_base;
  full      = u_dut.u_tb_io_turn_chk.full_cycles - full_base;
  $display("tb_top: %s: %0d AR and %0d AW accepted in %0d cycles, %0d with every slot in use, %0d contested",
           name, ar_count, aw_count, cycles, full, contested);
  if (full * 2 < cycles)
    fail($sformatf("%s: every slot was in use in only %0d of %0d cycles", name, full, cycles));
  if (contested < 20)
    fail($sformatf("%s: the last free slot was contested in only %0d cycles", name, contested));
  if (ar_count < 20 || aw_count < 20)
    fail($sformatf("%s: a channel stalled, %0d AR and %0d AW accepted", name, ar_count, aw_count));
endtask

// Review row 23: steady AW and AR streams with every slot in use
task automatic t_io_turns();
  need("io_full_writes");
  need("io_partial_writes");
  net_delay_max  = 4;
  turn_line_next = 0;
  start();
  io_turn_phase("both streams", 4000, 100, 100, 0);
  io_turn_phase("partial writes", 3000, 100, 100, 40);
  io_turn_phase("R stalled", 3000, 30, 100, 20);
  io_turn_phase("B stalled", 3000, 100, 30, 20);
  io_idle();
  $display("tb_top: worst AR wait %0d cycles (%0d with a free slot), worst AW wait %0d cycles (%0d with a free slot)",
           u_dut.u_tb_io_turn_chk.ar_wait_worst, u_dut.u_tb_io_turn_chk.ar_free_worst,
           u_dut.u_tb_io_turn_chk.aw_wait_worst, u_dut.u_tb_io_turn_chk.aw_free_worst);
  finish_test();
endtask

// ---- Dispatch --------------------------------------------------------------------------------
task automatic run_test_reset(string name, output bit found);
  found = 1'b1;
  case (name)
    "reset_live":    t_reset_live();
    "reset_credits": t_reset_credits();
    "reset_first":   t_reset_first();
    "io_turns":      t_io_turns();
    default:         found = 1'b0;
  endcase
endtask
