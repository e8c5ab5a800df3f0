// ============================================================================
// tb_top.sv  Home node testbench with agents, network and memory
// ============================================================================

module tb_top;
  import hk_pkg::*;
  import hk_tb_pkg::*;

  `include "hk_tb_filter_path.svh"

  localparam int IO_ID_W = 8;

  // ---- Clock and reset ---------------------------------------------------------
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---- Design ----------------------------------------------------------------------
  typedef chan_e lnk_ch_t;

  `include "hk_tb_top_ports.svh"

  hk_top #(.IO_ID_W(IO_ID_W)) u_dut (.*);

  // ---- Memory --------------------------------------------------------------------
  hk_tb_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(mem_awvalid),
      .awready(mem_awready),
      .awid   (mem_awid),
      .awaddr (mem_awaddr),
      .awlen  (mem_awlen),
      .awsize (mem_awsize),
      .awburst(mem_awburst),
      .awqos  (mem_awqos),
      .wvalid (mem_wvalid),
      .wready (mem_wready),
      .wdata  (mem_wdata),
      .wstrb  (mem_wstrb),
      .wlast  (mem_wlast),
      .wuser  (mem_wuser),
      .bvalid (mem_bvalid),
      .bready (mem_bready),
      .bid    (mem_bid),
      .bresp  (mem_bresp),
      .arvalid(mem_arvalid),
      .arready(mem_arready),
      .arid   (mem_arid),
      .araddr (mem_araddr),
      .arlen  (mem_arlen),
      .arsize (mem_arsize),
      .arburst(mem_arburst),
      .arqos  (mem_arqos),
      .rvalid (mem_rvalid),
      .rready (mem_rready),
      .rid    (mem_rid),
      .rdata  (mem_rdata),
      .rresp  (mem_rresp),
      .rlast  (mem_rlast),
      .ruser  (mem_ruser)
  );

  // ---- I/O master ------------------------------------------------------------------
  hk_tb_io #(
      .ID_W(IO_ID_W)
  ) u_io (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(io_awvalid),
      .awready(io_awready),
      .awid   (io_awid),
      .awaddr (io_awaddr),
      .awlen  (io_awlen),
      .awsize (io_awsize),
      .awburst(io_awburst),
      .awlock (io_awlock),
      .awcache(io_awcache),
      .awprot (io_awprot),
      .awqos  (io_awqos),
      .awuser (io_awuser),
      .wvalid (io_wvalid),
      .wready (io_wready),
      .wdata  (io_wdata),
      .wstrb  (io_wstrb),
      .wlast  (io_wlast),
      .bvalid (io_bvalid),
      .bready (io_bready),
      .bid    (io_bid),
      .bresp  (io_bresp),
      .arvalid(io_arvalid),
      .arready(io_arready),
      .arid   (io_arid),
      .araddr (io_araddr),
      .arlen  (io_arlen),
      .arsize (io_arsize),
      .arburst(io_arburst),
      .arlock (io_arlock),
      .arcache(io_arcache),
      .arprot (io_arprot),
      .arqos  (io_arqos),
      .rvalid (io_rvalid),
      .rready (io_rready),
      .rid    (io_rid),
      .rdata  (io_rdata),
      .rresp  (io_rresp),
      .rlast  (io_rlast)
  );

  // ---- Port assertions ---------------------------------------------------------------
  hk_tb_port_chk u_port_chk (.*);

  // ---- Agents and network ----------------------------------------------------------
  hk_tb_net   net;
  hk_tb_agent agents          [NUM_AGENTS];

  tb_flit_t   in_flit;
  bit         out_depth_given;
  string      test_name;

  // Latency probes: the cycle a request header was accepted and the first
  // memory read and snoop after it
  bit         probe_on;
  int         probe_req;
  int         probe_ar;
  int         probe_snp;
  int         hot_retries;

  function automatic bit env_busy();
    if (net.busy() != 0 || mem_pending != 0 || u_io.busy()) return 1'b1;
    foreach (agents[a]) if (!agents[a].idle()) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void observe_out(tb_flit_t f);
    if (probe_on && f.ch == CH_SNP && probe_req >= 0 && probe_snp < 0) probe_snp = cycle;
    observe_bypass(f);
    if (hot_on && f.hdr.opcode == OP_RETRY && f.dst < NUM_AGENTS) begin
      int txn;
      txn = int'(f.hdr.txn);
      if (agents[f.dst].reqs.exists(txn) && agents[f.dst].reqs[txn].line == hot_line) begin
        hot_retry_seen(f.dst);
        hot_retries++;
      end
    end
  endfunction

  function automatic void observe_in(tb_flit_t f);
    if (probe_on && f.ch == CH_REQ && probe_req < 0) probe_req = cycle;
    if (log_on)
      accept_log.push_back('{cycle: cycle, src: f.src, op: f.hdr.opcode,
                           line: longint'(addr_line(f.hdr.addr))});
  endfunction

  // A CompData beat that differs from memory was served from the write buffer
  function automatic void observe_bypass(tb_flit_t f);
    longint     line;
    line_data_t stored;
    line = longint'(addr_line(f.hdr.addr));
    if (f.hdr.opcode != OP_COMP_DATA || f.hdr.beat != 1'b0 || !bypass_watch.exists(line)) return;
    stored = u_mem.contents.exists(line) ? u_mem.contents[line] : mem_init_value(line);
    bypass_checked++;
    if (stored[DATA_W-1:0] != f.data) bypass_served++;
  endfunction

  // At most one Retry reaches an agent per cycle, which keeps the order of
  // its Retries, and so of its grants, defined
  int retry_cycle[NUM_AGENTS];

  function automatic void deliver();
    tb_flit_t f;
    bit       found;
    found = net.pop_due(f);
    while (found) begin
      if (f.dst == HOME) begin
        net.arrive_home(f);
      end else if (f.hdr.opcode == OP_RETRY && retry_cycle[f.dst] == cycle) begin
        net.defer(f);
      end else begin
        if (f.hdr.opcode == OP_RETRY) retry_cycle[f.dst] = cycle;
        agents[f.dst].receive(f);
      end
      found = net.pop_due(f);
    end
  endfunction

  // ---- Cycle step ------------------------------------------------------------------
  // Outputs are sampled at the rising edge, so every event seen here belongs
  // to the cycle that just ended. Inputs for the next cycle are driven with <=.
  function automatic void env_step();
    tb_flit_t f;

    if (lnk_out_valid) begin
      f.src = HOME;
      f.hdr = flit_hdr_t'(lnk_out_hdr);
      f.dst = int'(f.hdr.dst);
      f.ch = lnk_out_ch;
      f.data = lnk_out_data;
      last_progress = cycle;
      report_flit(0, f);
      observe_out(f);
      net.out_owed[f.ch]++;
      net.send(f);
    end

    if (lnk_in_valid) begin
      last_progress = cycle;
      report_flit(1, in_flit);
      observe_in(in_flit);
    end

    for (int ch = 0; ch < 3; ch++) if (lnk_in_crd_rtn[ch]) net.in_credit[ch]++;
    if (!out_depth_given) begin
      net.grant_out_depth();
      out_depth_given = 1'b1;
    end

    if (probe_on && mem_arvalid && probe_req >= 0 && probe_ar < 0) probe_ar = cycle;

    // Deliveries before the cores act, so an agent never sends a request in
    // the cycle it takes a snoop for that line ahead of the snoop
    deliver();
    foreach (agents[a]) agents[a].step();
    deliver();

    if (net.pick_inbound(f)) begin
      in_flit = f;
      lnk_in_valid <= 1'b1;
      lnk_in_ch    <= f.ch;
      lnk_in_hdr   <= hdr_bits_t'(f.hdr);
      lnk_in_data  <= f.data;
    end else begin
      lnk_in_valid <= 1'b0;
      lnk_in_hdr   <= '0;
      lnk_in_data  <= '0;
    end
    lnk_out_crd_rtn <= net.out_returns() | crd_rtn_next;
  endfunction

  // Credit returns that a test drives from the next rising edge, in reset too
  bit [NUM_CH-1:0] crd_rtn_next;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      lnk_in_valid    <= 1'b0;
      lnk_in_ch       <= CH_REQ;
      lnk_in_hdr      <= '0;
      lnk_in_data     <= '0;
      lnk_out_crd_rtn <= crd_rtn_next;
    end else begin
      env_step();
    end
    crd_rtn_next = '0;
  end

  // ---- Model step and watchdog ----------------------------------------------------------
  always @(negedge clk) begin
    if (model_on) model_add(hkm_cycle(cycle - 1));
    if (model_errors != 0) fail($sformatf("%0d model errors", model_errors));
    if (tb_errors != 0) fail($sformatf("%0d testbench errors", tb_errors));
    if (rst_n && model_on && env_busy() && cycle - last_progress > wd_idle)
      fail($sformatf(
           "no progress for %0d cycles (%0d outstanding requests, %0d flits in the network)",
           cycle - last_progress,
           outstanding,
           net.busy()
           ));
    if (cycle > wd_budget) fail($sformatf("cycle budget of %0d exceeded", wd_budget));
  end

  // ---- Filter error injection ----------------------------------------------------------
  // The test sets a bank, group, row and mask, and the matching block flips the
  // bits at the next rising edge.
  bit               inject_go;
  int               inject_bank;
  int               inject_group;
  int               inject_row;
  logic [RAM_W-1:0] inject_mask;
  logic [RAM_W-1:0] inject_seen;
  bit               inject_done;

`ifdef HK_FILTER_ROW
  for (genvar b = 0; b < BANKS; b++) begin : g_inject_bank
    for (genvar g = 0; g < WAY_GROUPS; g++) begin : g_inject_group
      always @(posedge clk) begin
        if (inject_go && inject_bank == b && inject_group == g) begin
          inject_seen = `HK_FILTER_ROW(b, g) [inject_row];
          `HK_FILTER_ROW(b, g) [inject_row] = inject_seen ^ inject_mask;
          inject_done = 1'b1;
        end
      end
    end
  end
`endif

  // ---- Run control ------------------------------------------------------------------------
  task automatic fail(string msg);
    print_targets(1'b0);
    $display("TEST FAILED tb_top %s seed=%0d cycle=%0d: %s", test_name, seed, cycle, msg);
    $fatal(1, "cycle %0d: %s", cycle, msg);
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    model_on = 1'b0;
    rst_n    = 1'b0;
    repeat (cycles) @(negedge clk);
    net.reset();
    foreach (agents[a]) agents[a].reset();
    outstanding     = 0;
    out_depth_given = 1'b0;
    last_progress   = cycle;
    model_start();
    model_on = 1'b1;
    rst_n    = 1'b1;
  endtask

  `include "hk_tb_apb.svh"
  `include "hk_tb_tests.svh"
  `include "hk_tb_tests_recall.svh"
  `include "hk_tb_tests_maint.svh"
  `include "hk_tb_tests_io.svh"
  `include "hk_tb_tests_reset.svh"
  `include "hk_tb_tests_coarse.svh"
  `include "hk_tb_tests_stash.svh"
  `include "hk_tb_tests_qos.svh"

  bit io_test;
  bit stash_test;
  bit reset_test;
  bit qos_test;

  initial begin
    set_defaults();
    cycle         = 0;
    model_on      = 1'b0;
    model_errors  = 0;
    tb_errors     = 0;
    last_progress = 0;
    mem_pending   = 0;
    outstanding   = 0;
    cold_next     = 0;
    probe_on      = 1'b0;
    hot_retries   = 0;
    foreach (retry_cycle[a]) retry_cycle[a] = -1;
    inject_go   = 1'b0;
    inject_done = 1'b0;
    rst_n       = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 0;
    if (!$value$plusargs("slice=%d", slice)) slice = seed % (1 << SLICE_W);
    slice_id = slice_t'(slice);
    apb_idle();
    apb_clear_counts();
    net = new(seed);
    foreach (agents[a]) agents[a] = new(a, seed, net);
    $display("tb_top: test %s seed %0d slice %0d agents %0d", test_name, seed, slice, NUM_AGENTS);
    run_test_io(test_name, io_test);
    if (!io_test) run_test_stash(test_name, stash_test);
    if (!io_test && !stash_test) run_test_reset(test_name, reset_test);
    if (!io_test && !stash_test && !reset_test) run_test_qos(test_name, qos_test);
    if (!io_test && !stash_test && !reset_test && !qos_test) begin
      if (maint_test(test_name)) run_maint_test(test_name);
      else run_test(test_name);
    end
  end

endmodule
