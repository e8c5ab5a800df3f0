// ============================================================================
// tb_gl_reset.sv  Netlist leaves reset from unknown state
// ============================================================================

module tb_gl_reset;
  import hk_pkg::*;

  localparam int IO_ID_W = 8;
  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 600;

  // ---- Clock -------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---- Ports ---------------------------------------------------------------------
  slice_t                slice_id;
  logic                  lnk_in_valid;
  logic  [$bits(chan_e)-1:0] lnk_in_ch;
  logic  [   HDR_W-1:0]  lnk_in_hdr;
  beat_t                 lnk_in_data;
  logic  [  NUM_CH-1:0]  lnk_in_crd_rtn;
  logic                  lnk_out_valid;
  logic  [$bits(chan_e)-1:0] lnk_out_ch;
  logic  [   HDR_W-1:0]  lnk_out_hdr;
  beat_t                 lnk_out_data;
  logic  [  NUM_CH-1:0]  lnk_out_crd_rtn;

  logic                  mem_awvalid;
  logic                  mem_awready;
  logic  [         3:0]  mem_awid;
  addr_t                 mem_awaddr;
  logic  [         7:0]  mem_awlen;
  logic  [         2:0]  mem_awsize;
  logic  [         1:0]  mem_awburst;
  logic                  mem_awlock;
  logic  [         3:0]  mem_awcache;
  logic  [         2:0]  mem_awprot;
  logic                  mem_wvalid;
  logic                  mem_wready;
  beat_t                 mem_wdata;
  logic  [DATA_W/8-1:0]  mem_wstrb;
  logic                  mem_wlast;
  logic                  mem_wuser;
  logic                  mem_bvalid;
  logic                  mem_bready;
  logic  [         3:0]  mem_bid;
  logic  [         1:0]  mem_bresp;
  logic                  mem_arvalid;
  logic                  mem_arready;
  logic  [         4:0]  mem_arid;
  addr_t                 mem_araddr;
  logic  [         7:0]  mem_arlen;
  logic  [         2:0]  mem_arsize;
  logic  [         1:0]  mem_arburst;
  logic                  mem_arlock;
  logic  [         3:0]  mem_arcache;
  logic  [         2:0]  mem_arprot;
  logic                  mem_rvalid;
  logic                  mem_rready;
  logic  [         4:0]  mem_rid;
  beat_t                 mem_rdata;
  logic  [         1:0]  mem_rresp;
  logic                  mem_rlast;
  logic                  mem_ruser;

  logic                  io_awvalid;
  logic                  io_awready;
  logic  [ IO_ID_W-1:0]  io_awid;
  addr_t                 io_awaddr;
  logic  [         7:0]  io_awlen;
  logic  [         2:0]  io_awsize;
  logic  [         1:0]  io_awburst;
  logic                  io_awlock;
  logic  [         3:0]  io_awcache;
  logic  [         2:0]  io_awprot;
  logic                  io_wvalid;
  logic                  io_wready;
  beat_t                 io_wdata;
  logic  [DATA_W/8-1:0]  io_wstrb;
  logic                  io_wlast;
  logic                  io_bvalid;
  logic                  io_bready;
  logic  [ IO_ID_W-1:0]  io_bid;
  logic  [         1:0]  io_bresp;
  logic                  io_arvalid;
  logic                  io_arready;
  logic  [ IO_ID_W-1:0]  io_arid;
  addr_t                 io_araddr;
  logic  [         7:0]  io_arlen;
  logic  [         2:0]  io_arsize;
  logic  [         1:0]  io_arburst;
  logic                  io_arlock;
  logic  [         3:0]  io_arcache;
  logic  [         2:0]  io_arprot;
  logic                  io_rvalid;
  logic                  io_rready;
  logic  [ IO_ID_W-1:0]  io_rid;
  beat_t                 io_rdata;
  logic  [         1:0]  io_rresp;
  logic                  io_rlast;

  logic                  apb_psel;
  logic                  apb_penable;
  logic                  apb_pwrite;
  logic  [        11:0]  apb_paddr;
  logic  [        31:0]  apb_pwdata;
  logic  [        31:0]  apb_prdata;
  logic                  apb_pready;
  logic                  apb_pslverr;
  logic                  irq;

  // ---- Netlist -------------------------------------------------------------------
  hk_top u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .slice_id       (slice_id),
      .lnk_in_valid   (lnk_in_valid),
      .lnk_in_ch      (lnk_in_ch),
      .lnk_in_hdr     (lnk_in_hdr),
      .lnk_in_data    (lnk_in_data),
      .lnk_in_crd_rtn (lnk_in_crd_rtn),
      .lnk_out_valid  (lnk_out_valid),
      .lnk_out_ch     (lnk_out_ch),
      .lnk_out_hdr    (lnk_out_hdr),
      .lnk_out_data   (lnk_out_data),
      .lnk_out_crd_rtn(lnk_out_crd_rtn),
      .mem_awvalid    (mem_awvalid),
      .mem_awready    (mem_awready),
      .mem_awid       (mem_awid),
      .mem_awaddr     (mem_awaddr),
      .mem_awlen      (mem_awlen),
      .mem_awsize     (mem_awsize),
      .mem_awburst    (mem_awburst),
      .mem_awlock     (mem_awlock),
      .mem_awcache    (mem_awcache),
      .mem_awprot     (mem_awprot),
      .mem_wvalid     (mem_wvalid),
      .mem_wready     (mem_wready),
      .mem_wdata      (mem_wdata),
      .mem_wstrb      (mem_wstrb),
      .mem_wlast      (mem_wlast),
      .mem_wuser      (mem_wuser),
      .mem_bvalid     (mem_bvalid),
      .mem_bready     (mem_bready),
      .mem_bid        (mem_bid),
      .mem_bresp      (mem_bresp),
      .mem_arvalid    (mem_arvalid),
      .mem_arready    (mem_arready),
      .mem_arid       (mem_arid),
      .mem_araddr     (mem_araddr),
      .mem_arlen      (mem_arlen),
      .mem_arsize     (mem_arsize),
      .mem_arburst    (mem_arburst),
      .mem_arlock     (mem_arlock),
      .mem_arcache    (mem_arcache),
      .mem_arprot     (mem_arprot),
      .mem_rvalid     (mem_rvalid),
      .mem_rready     (mem_rready),
      .mem_rid        (mem_rid),
      .mem_rdata      (mem_rdata),
      .mem_rresp      (mem_rresp),
      .mem_rlast      (mem_rlast),
      .mem_ruser      (mem_ruser),
      .io_awvalid     (io_awvalid),
      .io_awready     (io_awready),
      .io_awid        (io_awid),
      .io_awaddr      (io_awaddr),
      .io_awlen       (io_awlen),
      .io_awsize      (io_awsize),
      .io_awburst     (io_awburst),
      .io_awlock      (io_awlock),
      .io_awcache     (io_awcache),
      .io_awprot      (io_awprot),
      .io_wvalid      (io_wvalid),
      .io_wready      (io_wready),
      .io_wdata       (io_wdata),
      .io_wstrb       (io_wstrb),
      .io_wlast       (io_wlast),
      .io_bvalid      (io_bvalid),
      .io_bready      (io_bready),
      .io_bid         (io_bid),
      .io_bresp       (io_bresp),
      .io_arvalid     (io_arvalid),
      .io_arready     (io_arready),
      .io_arid        (io_arid),
      .io_araddr      (io_araddr),
      .io_arlen       (io_arlen),
      .io_arsize      (io_arsize),
      .io_arburst     (io_arburst),
      .io_arlock      (io_arlock),
      .io_arcache     (io_arcache),
      .io_arprot      (io_arprot),
      .io_rvalid      (io_rvalid),
      .io_rready      (io_rready),
      .io_rid         (io_rid),
      .io_rdata       (io_rdata),
      .io_rresp       (io_rresp),
      .io_rlast       (io_rlast),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_paddr      (apb_paddr),
      .apb_pwdata     (apb_pwdata),
      .apb_prdata     (apb_prdata),
      .apb_pready     (apb_pready),
      .apb_pslverr    (apb_pslverr),
      .irq            (irq)
  );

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
  // Control outputs must be known. Data outputs are only reported. io_rlast is
  // taken as data: it is stored with its beat in the R queue, like RID and
  // RRESP, and stays unknown until the first beat is written.
  logic [63:0] control;
  assign control = {
    lnk_in_crd_rtn,
    lnk_out_valid,
    mem_awvalid,
    mem_wvalid,
    mem_wlast,
    mem_bready,
    mem_arvalid,
    mem_rready,
    io_awready,
    io_wready,
    io_bvalid,
    io_arready,
    io_rvalid,
    apb_pready,
    apb_pslverr,
    irq,
    45'd0
  };

  string control_names[] = '{
    "lnk_in_crd_rtn[3]", "lnk_in_crd_rtn[2]", "lnk_in_crd_rtn[1]", "lnk_in_crd_rtn[0]",
    "lnk_out_valid", "mem_awvalid", "mem_wvalid", "mem_wlast", "mem_bready", "mem_arvalid",
    "mem_rready", "io_awready", "io_wready", "io_bvalid", "io_arready", "io_rvalid",
    "apb_pready", "apb_pslverr", "irq"
  };

  function automatic void report_data(input string name, input logic [1023:0] value, input int width);
    int unknown = 0;
    for (int i = 0; i < width; i++) if ($isunknown(value[i])) unknown++;
    if (unknown != 0) $display("DATA_X %s %0d of %0d bits unknown", name, unknown, width);
  endfunction

  // ---- Check ---------------------------------------------------------------------
  int errors = 0;

  initial begin
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      for (int i = 0; i < control_names.size(); i++) begin
        if ($isunknown(control[63-i])) begin
          if (errors < 20) $display("ERROR cycle %0d after reset: %s is unknown", cycle, control_names[i]);
          errors++;
        end
      end
    end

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
    report_data("io_bid", 1024'(io_bid), IO_ID_W);
    report_data("io_bresp", 1024'(io_bresp), 2);
    report_data("io_rid", 1024'(io_rid), IO_ID_W);
    report_data("io_rdata", 1024'(io_rdata), DATA_W);
    report_data("io_rresp", 1024'(io_rresp), 2);
    report_data("io_rlast", 1024'(io_rlast), 1);
    report_data("apb_prdata", 1024'(apb_prdata), 32);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d unknown control output samples", errors);
    $finish;
  end

endmodule
