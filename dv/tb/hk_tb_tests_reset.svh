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
// master holds AWVALID and WVALID, a flit leaves on the outbound link and an
// APB access is live. reset_live_stall also holds BVALID of the I/O slave. The
// test raises the readies of some held channels in cycle -1 of the assertion,
// so those transfers complete at edge 0, and the others are lost with the
// reset. The reset checker holds every ready and valid output low from cycle 0.
localparam int LIVE_IO_R = 0;
localparam int LIVE_IO_B = 1;
localparam int LIVE_MEM_AW = 2;
localparam int LIVE_MEM_W = 3;
localparam int NUM_LIVE = 4;

typedef logic [511:0] live_payload_t;

// Channels that the test holds, the others run freely
bit [NUM_LIVE-1:0] live_mask;

function automatic string live_name(int ch);
  case (ch)
    LIVE_IO_R:   return "I/O R";
    LIVE_IO_B:   return "I/O B";
    LIVE_MEM_AW: return "memory AW";
    default:     return "memory W";
  endcase
endfunction

function automatic bit live_valid(int ch);
  case (ch)
    LIVE_IO_R:   return io_rvalid;
    LIVE_IO_B:   return io_bvalid;
    LIVE_MEM_AW: return mem_awvalid;
    default:     return mem_wvalid;
  endcase
endfunction

function automatic bit live_ready(int ch);
  case (ch)
    LIVE_IO_R:   return io_rready;
    LIVE_IO_B:   return io_bready;
    LIVE_MEM_AW: return mem_awready;
    default:     return mem_wready;
  endcase
endfunction

function automatic live_payload_t live_payload(int ch);
  case (ch)
    LIVE_IO_R:   return live_payload_t'({io_rid, io_rdata, io_rresp, io_rlast});
    LIVE_IO_B:   return live_payload_t'({io_bid, io_bresp});
    LIVE_MEM_AW: return live_payload_t'({mem_awid, mem_awaddr, mem_awlen, mem_awsize, mem_awburst});
    default:     return live_payload_t'({mem_wdata, mem_wstrb, mem_wlast, mem_wuser});
  endcase
endfunction

// Ready setting of a held channel, which the models register at each rising
// edge
function automatic bit live_stalled(int ch);
  case (ch)
    LIVE_IO_R:   return u_io.r_stall;
    LIVE_IO_B:   return u_io.bready_pct == 0;
    LIVE_MEM_AW: return mem_aw_pct == 0;
    default:     return mem_w_pct == 0;
  endcase
endfunction

// A ready seen low at a falling edge only rules out a handshake at the next
// rising edge, so a channel counts as held once its ready setting is off as
// well, and no handshake can happen at the edge after that either.
function automatic bit live_held(int ch);
  return !live_mask[ch] || (live_valid(ch) && !live_ready(ch) && live_stalled(ch));
endfunction

function automatic bit live_all_held();
  for (int ch = 0; ch < NUM_LIVE; ch++) if (!live_held(ch)) return 1'b0;
  return 1'b1;
endfunction

// Readies of the held channels from the next rising edge on: high for the
// channels in take, low for the others
task automatic live_readies(bit [NUM_LIVE-1:0] take);
  bit [NUM_LIVE-1:0] on;
  on              = take | ~live_mask;
  u_io.r_stall    = !on[LIVE_IO_R];
  u_io.bready_pct = on[LIVE_IO_B] ? 100 : 0;
  mem_aw_pct      = on[LIVE_MEM_AW] ? 100 : 0;
  mem_w_pct       = on[LIVE_MEM_W] ? 100 : 0;
endtask

// Holds the I/O channels, then W once they are held, then AW once W is held,
// because the memory master presents W beats only for an accepted AW. Returns
// at a falling edge with every held channel presented, so each is still
// presented in the next cycle.
//
// The specification does not promise a new AW while W is stalled, and with R
// and W both stalled the traffic can stop writing to memory. A gather that
// takes GATHER_CYCLES lets every channel run for GATHER_FREE cycles and starts
// again, up to GATHER_ROUNDS times.
localparam int GATHER_CYCLES = 1000;
localparam int GATHER_FREE = 100;
localparam int GATHER_ROUNDS = 8;

task automatic live_gather();
  int started;
  int rounds;
  started = cycle;
  rounds  = 1;
  live_readies(4'b1100);
  while (!live_all_held()) begin
    if (cycle - started > GATHER_CYCLES) begin
      if (rounds == GATHER_ROUNDS)
        fail($sformatf("held valids not live together in %0d gathers: R %0d B %0d AW %0d W %0d",
                       rounds, io_rvalid, io_bvalid, mem_awvalid, mem_wvalid));
      $display("tb_top: gather %0d gave up: R %0d B %0d AW %0d W %0d", rounds, io_rvalid,
               io_bvalid, mem_awvalid, mem_wvalid);
      rounds++;
      live_readies(4'b1111);
      repeat (GATHER_FREE) @(negedge clk);
      live_readies(4'b1100);
      started = cycle;
    end
    if (live_held(LIVE_IO_R) && live_held(LIVE_IO_B)) mem_w_pct = 0;
    if (mem_w_pct == 0 && mem_wvalid && !mem_wready) mem_aw_pct = 0;
    @(negedge clk);
  end
endtask

// Drives the APB access phase from the next falling edge until it completes
task automatic live_apb_finish();
  @(negedge clk);
  apb_penable = 1'b1;
  do @(posedge clk); while (!apb_pready);
  @(negedge clk);
  apb_idle();
endtask

// An access phase held through the reset must end in cycle 2 of the
// deassertion with the response of an access whose first cycle is cycle 1, so
// a read returns the reset value, or 0 with PSLVERR when the access is
// refused. Starts at the falling edge in cycle -1.
task automatic live_apb_held(bit write, int addr, bit refused);
  int        done_at;
  bit [31:0] rdata;
  bit [31:0] want;
  bit        err;
  done_at = -2;
  while (done_at < -1 && reset_cycle() < 4) begin
    @(posedge clk);
    if (apb_pready) begin
      done_at = reset_cycle();
      rdata   = apb_prdata;
      err     = apb_pslverr;
    end
  end
  @(negedge clk);
  apb_idle();
  $display("tb_top: held APB %0s ended in cycle %0d of the deassertion", write ? "write" : "read",
           done_at);
  if (done_at < 0)
    fail($sformatf("held APB %0s not ended by cycle 4 of the deassertion", write ? "write" : "read"));
  if (done_at != 2)
    fail($sformatf("held APB %0s ended in cycle %0d of the deassertion, expected 2",
                   write ? "write" : "read", done_at));
  if (err != refused)
    fail($sformatf("held APB %0s of 0x%03h ended with PSLVERR %0d, expected %0d",
                   write ? "write" : "read", addr, err, refused));
  want = refused ? '0 : reset_value(addr);
  if (!write && rdata != want)
    fail($sformatf("held APB read of 0x%03h returned %08h, expected %08h", addr, rdata, want));
endtask

// The APB access of each pass starts lead cycles before cycle -1 of the
// assertion, so its setup phase (lead 0), its first access cycle, which has
// PREADY low (lead 1), or its second, which completes (lead 2), is in cycle -1.
// In the held passes the master keeps its access phase through the reset, and
// it must end in cycle 2 of the deassertion.
task automatic t_reset_live(bit hold_b);
  int                edges[3] = '{1, 2, 6};
  bit [NUM_LIVE-1:0] takes[10] = '{4'b1111, 4'b0000, 4'b0101, 4'b1010, 4'b0011, 4'b1100, 4'b1111,
                                   4'b0110, 4'b1001, 4'b0000};
  io_random_setup();
  mem_jitter = 20;
  u_io.rready_pct = 100;
  live_mask = hold_b ? 4'b1111 : 4'b1101;
  start();
  for (int pass = 0; pass < 10; pass++) begin
    int                lead;
    bit                write;
    bit                hold;
    bit                completed;
    int                tries;
    int                fall;
    bit                fell;
    bit [NUM_LIVE-1:0] take;
    bit [NUM_LIVE-1:0] taken;
    live_payload_t     payload[NUM_LIVE];
    hold  = pass >= 6;
    lead  = hold ? pass % 2 : pass % 3;
    write = hold ? pass < 8 : pass < 3;
    take  = takes[pass] & live_mask;
    random_on = 1'b1;
    repeat (1500) @(negedge clk);
    apb_write(R_SCRUB_INTERVAL, 32'h0000_0222);

    // ---- Fall in a cycle with a flit ----
    // Cycle -1 is the cycle of the try with a flit on the outbound link. A try
    // without one completes its APB access and the transfers it let through,
    // and the test gathers the held valids again.
    fell  = 1'b0;
    tries = 0;
    while (!fell) begin
      if (tries == 200) fail("no outbound flit in the planned cycle -1 of 200 tries");
      tries++;
      live_gather();
      fall = lead == 0 ? 1 : lead;
      for (int step = 0; step <= fall; step++) begin
        if (step == fall - lead) begin
          apb_psel    = 1'b1;
          apb_penable = 1'b0;
          apb_pwrite  = write;
          apb_paddr   = 12'(R_SCRUB_INTERVAL);
          apb_pwdata  = 32'h0000_0345;
        end else if (step > fall - lead) begin
          apb_penable = 1'b1;
        end
        if (step == fall - 1) begin
          foreach (payload[ch]) payload[ch] = live_payload(ch);
          live_readies(take);
        end
        if (step == fall) break;
        @(posedge clk);
        if (apb_pready) fail("PREADY high in the setup or first access cycle");
        @(negedge clk);
      end
      if (lnk_out_valid) begin
        fell = 1'b1;
      end else begin
        live_readies(4'b1100);
        if (lead == 2) begin
          @(posedge clk);
          if (!apb_pready) fail("APB access without PREADY in its second access cycle");
          @(negedge clk);
          apb_idle();
        end else begin
          live_apb_finish();
        end
      end
    end
    $display("tb_top: reset %0d after %0d tries, flit, held channels %b with readies %b, APB %0s %0s phase%0s, %0d low edges",
             pass, tries, live_mask, take, write ? "write" : "read", lead == 0 ? "setup" : "access",
             hold ? " held" : "", edges[pass%3]);

    // ---- Cycle -1 of the assertion ----
    // rst_n falls in cycle -1, and every transfer presented in it completes at
    // edge 0 when its ready is high
    random_on = 1'b0;
    model_on  = 1'b0;
    rst_n     = 1'b0;
    @(posedge clk);
    completed = apb_psel && apb_penable && apb_pready;
    taken     = '0;
    for (int ch = 0; ch < NUM_LIVE; ch++) begin
      if (!live_mask[ch]) continue;
      if (!live_valid(ch))
        fail($sformatf("%s valid withdrawn in cycle -1 of the assertion", live_name(ch)));
      if (live_payload(ch) != payload[ch])
        fail($sformatf("%s payload changed in cycle -1 of the assertion", live_name(ch)));
      taken[ch] = live_valid(ch) && live_ready(ch);
    end
    if (taken != take)
      fail($sformatf("handshakes %b at edge 0 of the assertion, expected %b", taken, take));
    if (!lnk_out_valid) fail("outbound flit withdrawn in cycle -1 of the assertion");
    if (completed != (lead == 2))
      fail($sformatf("APB access with %0d cycles before the reset: completed at edge 0 %0d",
                     lead, completed));

    // ---- Through the reset ----
    @(negedge clk);
    if (!completed) apb_penable = 1'b1;
    else apb_idle();
    repeat (edges[pass%3] - 1) @(negedge clk);
    net.reset();
    foreach (agents[a]) agents[a].reset();
    outstanding     = 0;
    out_depth_given = 1'b0;
    last_progress   = cycle;
    live_readies(4'b1111);
    if (!hold) apb_idle();
    rst_n = 1'b1;

    fork
      reset_model_start();
      if (hold) live_apb_held(write, R_SCRUB_INTERVAL, 1'b0);
    join
    wait_ready();

    // A write that completed at edge 0 or was given up is undone at edge 2, and
    // a held write takes effect after the reset
    reg_expect(R_SCRUB_INTERVAL, 32'hFFFF_FFFF,
               hold && write ? 32'h0000_0345 : reset_value(R_SCRUB_INTERVAL),
               "SCRUB_INTERVAL after the reset");
  end
  live_io_goals();
  random_on = 1'b1;
  repeat (2000) @(negedge clk);
  finish_test();
endtask

// The model counts its statistics from its last start, so the goals of
// io_random_setup must be met after the last reset. The random I/O master
// gives no full-line write with every strobe set on some seeds, so each goal
// is also reached by directed I/O on lines outside the random pools.
task automatic live_io_goals();
  longint shared_line;
  longint owned_line;
  int     id;
  int     s;
  shared_line = mk_line(720, 77);
  owned_line  = mk_line(721, 78);
  id          = u_io.num_ids;

  // Full-line write that invalidates two sharers
  run_cmd(3, OP_READ_SHARED, shared_line);
  run_cmd(4, OP_READ_SHARED, shared_line);
  s = u_io.write_line(id, shared_line);
  io_expect(s, IO_OKAY, "full-line write to a shared line after the last reset");

  // Read of a dirty line, then a partial write that merges into it
  run_cmd(5, OP_READ_UNIQUE, owned_line);
  run_store(5, owned_line);
  s = u_io.read_line(id, owned_line);
  io_expect(s, IO_OKAY, "read of an owned line after the last reset");
  s = u_io.write_part(id, owned_line, 8, 8);
  io_expect(s, IO_OKAY, "partial write after the last reset");
endtask

// ---- Refused APB access at reset -------------------------------------------------------
// Each pass starts an access that the maintenance unit refuses, a read of an
// unmapped address or a write to HK_ID, lead cycles before cycle -1 of the
// assertion, under traffic. The unit runs until edge 2, so it answers in
// cycle 0 with lead 1 and in cycle 1 with lead 0, and the port gate alone
// keeps that PSLVERR off the port. With lead 2 the access completes at edge 0,
// refused. A held access ends in cycle 2 of the deassertion, refused.
localparam int APB_HOLE = 'h200;

task automatic t_reset_apb_error();
  int leads[10] = '{1, 0, 2, 1, 0, 2, 1, 0, 1, 0};
  bit writes[10] = '{0, 1, 0, 1, 0, 1, 0, 1, 1, 0};
  bit holds[10] = '{0, 0, 0, 1, 1, 0, 1, 1, 0, 0};
  int edges[10] = '{1, 2, 6, 1, 2, 1, 6, 1, 2, 6};
  pool_small();
  issue_pm = 60;
  start();
  for (int pass = 0; pass < 10; pass++) begin
    int    lead;
    bit    write;
    bit    hold;
    int    addr;
    bit    completed;
    bit    err;
    string held;
    lead      = leads[pass];
    write     = writes[pass];
    hold      = holds[pass];
    addr      = write ? R_ID : APB_HOLE;
    held      = hold ? ", held," : ",";
    random_on = 1'b1;
    repeat (800) @(negedge clk);

    // ---- Cycles -1 - lead to -1 of the assertion ----
    for (int c = -1 - lead; c <= -1; c++) begin
      if (c == -1 - lead) begin
        apb_psel    = 1'b1;
        apb_penable = 1'b0;
        apb_pwrite  = write;
        apb_paddr   = 12'(addr);
        apb_pwdata  = 32'h0000_0456;
      end else begin
        apb_penable = 1'b1;
      end
      if (c == -1) begin
        random_on = 1'b0;
        model_on  = 1'b0;
        rst_n     = 1'b0;
      end
      @(posedge clk);
      if (c < -1 && apb_pready) fail("PREADY high in the setup or first access cycle");
      if (c < -1) @(negedge clk);
    end
    completed = apb_psel && apb_penable && apb_pready;
    err       = apb_pslverr;
    $display("tb_top: reset %0d, APB %0s of 0x%03h set up in cycle %0d of the assertion%s %0d low edges",
             pass, write ? "write" : "read", addr, -1 - lead, held, edges[pass]);
    if (completed != (lead == 2))
      fail($sformatf("APB access with %0d cycles before the reset: completed at edge 0 %0d", lead,
                     completed));
    if (completed && !err) fail("refused APB access completed at edge 0 without PSLVERR");

    // ---- Through the reset ----
    // The master keeps the access phase in cycle 0, so that the unit answers
    // it, and one that does not hold it gives up in cycle 1.
    fork
      for (int c = 0; c < 2; c++) begin
        @(posedge clk);
        if (apb_pready || apb_pslverr)
          fail($sformatf("PREADY %0d PSLVERR %0d in cycle %0d of the assertion", apb_pready,
                         apb_pslverr, c));
      end
      begin
        @(negedge clk);
        if (completed) apb_idle();
        else apb_penable = 1'b1;
        @(negedge clk);
        if (!hold) apb_idle();
      end
      begin
        repeat (edges[pass]) @(negedge clk);
        net.reset();
        foreach (agents[a]) agents[a].reset();
        outstanding     = 0;
        out_depth_given = 1'b0;
        last_progress   = cycle;
        rst_n           = 1'b1;
        fork
          reset_model_start();
          if (hold) live_apb_held(write, addr, 1'b1);
        join
      end
    join
    wait_ready();
    reg_expect(R_ID, 32'hFFFF_FFFF, reset_value(R_ID), "HK_ID after the reset");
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

// ---- Reset of the partition -----------------------------------------------------------------
// Overload traffic of every class under a map and reserves set by the test,
// with I/O traffic beside it, until CreditGrants are sent and not yet spent in
// at least two classes at once. Then a reset, with an APB read of QOS_MAP set
// up in cycle 0, I/O accesses and agent requests presented from the first
// cycle after it, and every QoS register read during the initialization.
// After the reset the partition is that of release 1.0: every Retry and
// CreditGrant is of class 0 and no other class holds a tracker.
localparam int QOS_RESET_WAIT = 20000;
localparam int QOS_RESET_RUN = 4000;
localparam int QOS_RESET_CLASSES = 2;

function automatic int qos_classes_owed();
  int owed;
  owed = 0;
  for (int c = 0; c < NUM_CLS; c++) if (qos_grants[c] > qos_credited[c]) owed++;
  return owed;
endfunction

// Every QoS register against its reset value
task automatic qos_reset_values(string what);
  reg_expect(QOS_MAP, 32'hFFFF_FFFF, 32'h0, {what, " QOS_MAP"});
  for (int c = 0; c < NUM_CLS; c++)
    reg_expect(QOS_PART(c), 32'hFFFF_FFFF, QOS_PART_RESET,
               $sformatf("%s QOS_PART%0d", what, c));
  reg_expect(QOS_HELD, 32'hFFFF_FFFF, 32'h0, {what, " QOS_HELD"});
  reg_expect(QOS_CTRL, 32'hFFFF_FFFF, 32'h0, {what, " QOS_CTRL"});
  for (int c = 0; c < NUM_CLS; c++)
    reg_expect(QOS_RETRY(c), 32'hFFFF_FFFF, 32'h0,
               $sformatf("%s QOS_RETRY%0d", what, c));
endtask

// The partition of a pass: value v in class (v + pass) % 4, reserves that
// leave class 3 - pass without one, and limits below the pool for the others
task automatic qos_reset_partition(int pass);
  qos_map_t map;
  int       reserves[4] = '{6, 10, 4, 8};
  int       limits  [4] = '{QOS_LIMIT_MAX, 24, 16, 12};
  foreach (map[v]) map[v] = cls_t'((v + pass) % NUM_CLS);
  qos_set_map(map);
  for (int c = 0; c < NUM_CLS; c++)
    qos_set_part(c, limits[(c + pass) % 4], c == NUM_CLS - 1 - pass ? 0 : reserves[c % 4]);
  qos_write(QOS_CTRL, 32'(5 + pass), "QOS_CTRL");
endtask

task automatic t_reset_qos();
  int edges[2] = '{2, 5};
  pool_large(2048);
  net_delay_max = 20;
  issue_pm      = 150;
  qos_mix       = 1'b1;
  qos_faults    = 0;
  start();
  io_pool_from(pool[0:63]);
  u_io.random_io = 1'b1;
  u_io.issue_pm  = 40;
  u_io.write_pct = 50;
  u_io.full_pct  = 30;
  u_io.num_ids   = 6;
  for (int pass = 0; pass < 2; pass++) begin
    int        waited;
    int        held   [NUM_CLS];
    int        r;
    int        w;
    int        apb_setup;
    int        apb_done;
    int        ar_at;
    int        aw_at;
    int        credit_at;
    int        flit_at;
    bit [31:0] value;
    bit        err;

    // Traffic under the partition until grants are owed in several classes.
    // The partition is written with the block idle, so every Retry has the
    // class of the new map.
    random_on = 1'b0;
    wait_idle();
    qos_reset_partition(pass);
    qos_watch_clear();
    qos_traffic_on(1'b1);
    random_on = 1'b1;
    waited    = 0;
    while (qos_classes_owed() < QOS_RESET_CLASSES) begin
      @(negedge clk);
      if (++waited > QOS_RESET_WAIT)
        fail($sformatf("pass %0d: CreditGrants owed in at most %0d class at once after %0d cycles, Retries %p, grants %p",
                       pass, qos_classes_owed(), QOS_RESET_WAIT, qos_retries, qos_grants));
    end
    $display("tb_top: reset_qos pass %0d: reset with grants owed in %0d classes, grants %p, credited %p",
             pass, qos_classes_owed(), qos_grants, qos_credited);

    // Reset, and the first accesses after it
    reset_assert(edges[pass]);
    part_shadow_reset();
    qos_traffic_on(1'b1);
    qos_watch_clear();
    foreach (qos_map_now[v]) qos_map_now[v] = '0;
    foreach (qos_limit_now[c]) begin
      qos_limit_now[c]   = QOS_LIMIT_MAX;
      qos_reserve_now[c] = 0;
    end
    r         = u_io.read_line_qos(1, pool[100 + pass], 7 + pass);
    w         = u_io.write_line_qos(2, pool[102 + pass], 9 + pass);
    apb_setup = -2;
    apb_done  = -2;
    ar_at     = -2;
    aw_at     = -2;
    credit_at = -2;
    flit_at   = -2;
    fork
      begin
        apb_transfer(1'b0, QOS_MAP, '0, 1'b0, value, err);
        if (err || value != 0)
          fail($sformatf("QOS_MAP read in the first cycle after reset: %08h, PSLVERR %0d", value,
                         err));
        qos_reset_values("after reset");
        if (aw_at >= -1 || ar_at >= -1)
          fail("an I/O access was accepted before the QoS registers were read");
      end
      begin
        reset_model_start();
        for (int a = 0; a < 8; a++)
          send_cmd(a, a % 2 != 0 ? OP_READ_UNIQUE : OP_READ_SHARED, pool[104 + a]);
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
    $display("tb_top: reset_qos pass %0d, %0d low edges: APB setup in cycle %0d ends in %0d, AR in %0d, AW in %0d, first request in %0d",
             pass, edges[pass], apb_setup, apb_done, ar_at, aw_at, flit_at);
    if (apb_setup != 0 || apb_done != 2)
      fail($sformatf("APB access set up in cycle %0d ended in cycle %0d, expected 0 and 2",
                     apb_setup, apb_done));
    if (ar_at != RST_IO_CYCLE || aw_at != RST_IO_CYCLE)
      fail($sformatf("AR accepted in cycle %0d and AW in cycle %0d, expected %0d", ar_at, aw_at,
                     RST_IO_CYCLE));
    if (credit_at != RST_CRD_CYCLE || flit_at != RST_CRD_CYCLE + 1)
      fail($sformatf("first credit in cycle %0d and first request in cycle %0d, expected %0d and %0d",
                     credit_at, flit_at, RST_CRD_CYCLE, RST_CRD_CYCLE + 1));
    io_expect(r, IO_OKAY, "read presented at reset");
    io_expect(w, IO_OKAY, "write presented at reset");

    // Traffic again under the reset partition
    random_on = 1'b1;
    for (int k = 0; k < QOS_RESET_RUN / QOS_SAMPLE_GAP; k++) begin
      repeat (QOS_SAMPLE_GAP) @(negedge clk);
      qos_held_read(held);
      for (int c = 1; c < NUM_CLS; c++)
        if (held[c] != 0) qos_fault($sformatf("pass %0d: QOS_HELD%0d reads %0d after reset", pass, c,
                                              held[c]));
    end
    for (int c = 1; c < NUM_CLS; c++)
      if (qos_retries[c] != 0 || qos_grants[c] != 0)
        qos_fault($sformatf("pass %0d: %0d Retries and %0d CreditGrants of class %0d after reset",
                            pass, qos_retries[c], qos_grants[c], c));
    if (qos_retries[0] == 0) qos_fault($sformatf("pass %0d: no Retry after reset", pass));
    for (int c = 1; c < NUM_CLS; c++)
      reg_expect(QOS_RETRY(c), 32'hFFFF_FFFF, 32'h0,
                 $sformatf("pass %0d QOS_RETRY%0d after reset", pass, c));
    reg_expect(QOS_MAP, 32'hFFFF_FFFF, 32'h0, "QOS_MAP under traffic after reset");
  end
  u_io.random_io = 1'b0;
  qos_mix_end();
  finish_test();
endtask

// ---- Dispatch --------------------------------------------------------------------------------
task automatic run_test_reset(string name, output bit found);
  found = 1'b1;
  case (name)
    "reset_live":       t_reset_live(1'b0);
    "reset_live_stall": t_reset_live(1'b1);
    "reset_credits":    t_reset_credits();
    "reset_first":      t_reset_first();
    "reset_apb_error":  t_reset_apb_error();
    "io_turns":         t_io_turns();
    "reset_qos":        t_reset_qos();
    default:            found = 1'b0;
  endcase
endtask
