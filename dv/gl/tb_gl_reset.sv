// ============================================================================
// tb_gl_reset.sv  Netlist leaves reset from unknown state
// ============================================================================

module tb_gl_reset;
  import hk_pkg::*;

  localparam int IO_ID_W = 8;
  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 600;

  // The other control outputs come from unit registers, reset two edges
  // after rst_n is sampled low
  localparam int LEVEL_CYCLE = 2;

  // ---- Clock -------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---- Netlist -------------------------------------------------------------------
  // The netlist's channel ports are plain vectors, and an enum cannot take the
  // value of an output port.
  typedef logic [$bits(chan_e)-1:0] lnk_ch_t;

  `include "hk_tb_top_ports.svh"

  hk_top u_dut (.*);

  // ---- Idle inputs ---------------------------------------------------------------
  // Every input is known and idle from the first cycle, ready inputs high, so
  // that an unknown output can only come from state the reset missed.
  initial begin
    slice_id        = '0;
    lnk_in_valid    = 1'b0;
    lnk_in_ch       = '0;
    lnk_in_hdr      = '0;
    lnk_in_data     = '0;
    lnk_out_crd_rtn = '0;
    mem_awready     = 1'b1;
    mem_wready      = 1'b1;
    mem_bvalid      = 1'b0;
    mem_bid         = '0;
    mem_bresp       = '0;
    mem_arready     = 1'b1;
    mem_rvalid      = 1'b0;
    mem_rid         = '0;
    mem_rdata       = '0;
    mem_rresp       = '0;
    mem_rlast       = 1'b0;
    mem_ruser       = 1'b0;
    io_awvalid      = 1'b0;
    io_awid         = '0;
    io_awaddr       = '0;
    io_awlen        = '0;
    io_awsize       = '0;
    io_awburst      = '0;
    io_awlock       = 1'b0;
    io_awcache      = '0;
    io_awprot       = '0;
    io_awuser       = '0;
    io_awqos        = '0;
    io_arqos        = '0;
    io_wvalid       = 1'b0;
    io_wdata        = '0;
    io_wstrb        = '0;
    io_wlast        = 1'b0;
    io_bready       = 1'b1;
    io_arvalid      = 1'b0;
    io_arid         = '0;
    io_araddr       = '0;
    io_arlen        = '0;
    io_arsize       = '0;
    io_arburst      = '0;
    io_arlock       = 1'b0;
    io_arcache      = '0;
    io_arprot       = '0;
    io_rready       = 1'b1;
    apb_psel        = 1'b0;
    apb_penable     = 1'b0;
    apb_pwrite      = 1'b0;
    apb_paddr       = '0;
    apb_pwdata      = '0;
  end

  // ---- Output groups -------------------------------------------------------------
  // Control outputs must be known. The ready, valid and credit outputs among
  // them are also low from the first cycle after rst_n is sampled low to the
  // first cycle after it is sampled high. Data outputs are only reported.
  localparam int NUM_GATED = 17;

  logic [NUM_GATED-1:0] gated;
  logic [          2:0] levels;

  assign gated = {
    lnk_in_crd_rtn,
    lnk_out_valid,
    mem_awvalid,
    mem_wvalid,
    mem_bready,
    mem_arvalid,
    mem_rready,
    io_awready,
    io_wready,
    io_bvalid,
    io_arready,
    io_rvalid,
    apb_pready,
    apb_pslverr
  };
  assign levels = {mem_wlast, io_rlast, irq};

  string gated_names[NUM_GATED] = '{
      "lnk_in_crd_rtn[3]",
      "lnk_in_crd_rtn[2]",
      "lnk_in_crd_rtn[1]",
      "lnk_in_crd_rtn[0]",
      "lnk_out_valid",
      "mem_awvalid",
      "mem_wvalid",
      "mem_bready",
      "mem_arvalid",
      "mem_rready",
      "io_awready",
      "io_wready",
      "io_bvalid",
      "io_arready",
      "io_rvalid",
      "apb_pready",
      "apb_pslverr"
  };
  string level_names[3] = '{"mem_wlast", "io_rlast", "irq"};

  function automatic void report_data(input string name, input logic [1023:0] value, input int width);
    int unknown = 0;
    for (int i = 0; i < width; i++) if ($isunknown(value[i])) unknown++;
    if (unknown != 0) $display("DATA_X %s %0d of %0d bits unknown", name, unknown, width);
  endfunction

  // ---- Check ---------------------------------------------------------------------
  int errors = 0;

  function automatic void error(input string phase, input int cycle, input string msg);
    if (errors < 20) $display("ERROR %s cycle %0d: %s", phase, cycle, msg);
    errors++;
  endfunction

  // Sampled at the falling edge, in the middle of the cycle. quiet asks for
  // the gated outputs to be low, levels_known for the other control outputs
  // to be known.
  task automatic check_cycle(input string phase, input int cycle, input bit quiet, input bit levels_known);
    @(negedge clk);
    for (int i = 0; i < NUM_GATED; i++) begin
      if ($isunknown(gated[NUM_GATED-1-i])) error(phase, cycle, {gated_names[i], " is unknown"});
      else if (quiet && gated[NUM_GATED-1-i]) error(phase, cycle, {gated_names[i], " is high"});
    end
    if (levels_known) begin
      for (int i = 0; i < 3; i++)
        if ($isunknown(levels[2-i])) error(phase, cycle, {level_names[i], " is unknown"});
    end
  endtask

  // rst_n is driven at a falling edge, so it is first sampled at the rising
  // edge that follows, which starts cycle 0.
  task automatic reset_for(input int edges);
    rst_n = 1'b0;
    for (int cycle = 0; cycle < edges; cycle++)
      check_cycle("assertion", cycle, 1'b1, cycle >= LEVEL_CYCLE);
    rst_n = 1'b1;
    check_cycle("deassertion", 0, 1'b1, edges >= LEVEL_CYCLE);
    for (int cycle = 1; cycle < CHECK_CYCLES; cycle++) check_cycle("deassertion", cycle, 1'b0, 1'b1);
  endtask

  initial begin
    rst_n = 1'bx;
    @(negedge clk);

    // A single edge with rst_n low, from unknown state
    reset_for(1);

    // A long reset from a running block
    reset_for(RESET_CYCLES);

    report_data("lnk_out_ch", 1024'(lnk_out_ch), $bits(lnk_out_ch));
    report_data("lnk_out_hdr", 1024'(lnk_out_hdr), HDR_W);
    report_data("lnk_out_data", 1024'(lnk_out_data), DATA_W);
    report_data("mem_awid", 1024'(mem_awid), 4);
    report_data("mem_awaddr", 1024'(mem_awaddr), ADDR_W);
    report_data("mem_awlen", 1024'(mem_awlen), 8);
    report_data("mem_awsize", 1024'(mem_awsize), 3);
    report_data("mem_awburst", 1024'(mem_awburst), 2);
    report_data("mem_awlock", 1024'(mem_awlock), 1);
    report_data("mem_awcache", 1024'(mem_awcache), 4);
    report_data("mem_awprot", 1024'(mem_awprot), 3);
    report_data("mem_awqos", 1024'(mem_awqos), $bits(mem_awqos));
    report_data("mem_wdata", 1024'(mem_wdata), DATA_W);
    report_data("mem_wstrb", 1024'(mem_wstrb), DATA_W / 8);
    report_data("mem_wuser", 1024'(mem_wuser), 1);
    report_data("mem_arid", 1024'(mem_arid), 5);
    report_data("mem_araddr", 1024'(mem_araddr), ADDR_W);
    report_data("mem_arlen", 1024'(mem_arlen), 8);
    report_data("mem_arsize", 1024'(mem_arsize), 3);
    report_data("mem_arburst", 1024'(mem_arburst), 2);
    report_data("mem_arlock", 1024'(mem_arlock), 1);
    report_data("mem_arcache", 1024'(mem_arcache), 4);
    report_data("mem_arprot", 1024'(mem_arprot), 3);
    report_data("mem_arqos", 1024'(mem_arqos), $bits(mem_arqos));
    report_data("io_bid", 1024'(io_bid), IO_ID_W);
    report_data("io_bresp", 1024'(io_bresp), 2);
    report_data("io_rid", 1024'(io_rid), IO_ID_W);
    report_data("io_rdata", 1024'(io_rdata), DATA_W);
    report_data("io_rresp", 1024'(io_rresp), 2);
    report_data("apb_prdata", 1024'(apb_prdata), 32);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d control output samples unknown or high in reset", errors);
    $finish;
  end

endmodule
