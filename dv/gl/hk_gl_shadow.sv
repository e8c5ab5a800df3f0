// ============================================================================
// hk_gl_shadow.sv  Netlist run in lockstep beside the RTL
// ============================================================================

// Bound into the RTL top, whose ports drive the netlist's inputs; every
// netlist output is compared with the RTL's at each falling clock edge.
module hk_gl_shadow
  import hk_pkg::*;
#(
    parameter int IO_ID_W = 8
) (
    input logic clk,
    input logic rst_n,
    input slice_t slice_id,
    input logic lnk_in_valid,
    input chan_e lnk_in_ch,
    input logic [ HDR_W-1:0] lnk_in_hdr,
    input beat_t lnk_in_data,
    input logic [ NUM_CH-1:0] lnk_in_crd_rtn,
    input logic lnk_out_valid,
    input chan_e lnk_out_ch,
    input logic [ HDR_W-1:0] lnk_out_hdr,
    input beat_t lnk_out_data,
    input logic [ NUM_CH-1:0] lnk_out_crd_rtn,
    input logic mem_awvalid,
    input logic mem_awready,
    input logic [ 3:0] mem_awid,
    input addr_t mem_awaddr,
    input logic [ 7:0] mem_awlen,
    input logic [ 2:0] mem_awsize,
    input logic [ 1:0] mem_awburst,
    input logic mem_awlock,
    input logic [ 3:0] mem_awcache,
    input logic [ 2:0] mem_awprot,
    input logic mem_wvalid,
    input logic mem_wready,
    input beat_t mem_wdata,
    input logic [DATA_W/8-1:0] mem_wstrb,
    input logic mem_wlast,
    input logic mem_wuser,
    input logic mem_bvalid,
    input logic mem_bready,
    input logic [ 3:0] mem_bid,
    input logic [ 1:0] mem_bresp,
    input logic mem_arvalid,
    input logic mem_arready,
    input logic [ 4:0] mem_arid,
    input addr_t mem_araddr,
    input logic [ 7:0] mem_arlen,
    input logic [ 2:0] mem_arsize,
    input logic [ 1:0] mem_arburst,
    input logic mem_arlock,
    input logic [ 3:0] mem_arcache,
    input logic [ 2:0] mem_arprot,
    input logic mem_rvalid,
    input logic mem_rready,
    input logic [ 4:0] mem_rid,
    input beat_t mem_rdata,
    input logic [ 1:0] mem_rresp,
    input logic mem_rlast,
    input logic mem_ruser,
    input logic io_awvalid,
    input logic io_awready,
    input logic [ IO_ID_W-1:0] io_awid,
    input addr_t io_awaddr,
    input logic [ 7:0] io_awlen,
    input logic [ 2:0] io_awsize,
    input logic [ 1:0] io_awburst,
    input logic io_awlock,
    input logic [ 3:0] io_awcache,
    input logic [ 2:0] io_awprot,
    input stash_req_t io_awuser,
    input logic io_wvalid,
    input logic io_wready,
    input beat_t io_wdata,
    input logic [DATA_W/8-1:0] io_wstrb,
    input logic io_wlast,
    input logic io_bvalid,
    input logic io_bready,
    input logic [ IO_ID_W-1:0] io_bid,
    input logic [ 1:0] io_bresp,
    input logic io_arvalid,
    input logic io_arready,
    input logic [ IO_ID_W-1:0] io_arid,
    input addr_t io_araddr,
    input logic [ 7:0] io_arlen,
    input logic [ 2:0] io_arsize,
    input logic [ 1:0] io_arburst,
    input logic io_arlock,
    input logic [ 3:0] io_arcache,
    input logic [ 2:0] io_arprot,
    input logic io_rvalid,
    input logic io_rready,
    input logic [ IO_ID_W-1:0] io_rid,
    input beat_t io_rdata,
    input logic [ 1:0] io_rresp,
    input logic io_rlast,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [ 11:0] apb_paddr,
    input logic [ 31:0] apb_pwdata,
    input logic [ 31:0] apb_prdata,
    input logic apb_pready,
    input logic apb_pslverr,
    input logic irq
);

  // ---- Netlist outputs ------------------------------------------------------------
  logic [ NUM_CH-1:0] gl_lnk_in_crd_rtn;
  logic gl_lnk_out_valid;
  logic [$bits(chan_e)-1:0] gl_lnk_out_ch;
  logic [ HDR_W-1:0] gl_lnk_out_hdr;
  beat_t gl_lnk_out_data;
  logic gl_mem_awvalid;
  logic [ 3:0] gl_mem_awid;
  addr_t gl_mem_awaddr;
  logic [ 7:0] gl_mem_awlen;
  logic [ 2:0] gl_mem_awsize;
  logic [ 1:0] gl_mem_awburst;
  logic gl_mem_awlock;
  logic [ 3:0] gl_mem_awcache;
  logic [ 2:0] gl_mem_awprot;
  logic gl_mem_wvalid;
  beat_t gl_mem_wdata;
  logic [DATA_W/8-1:0] gl_mem_wstrb;
  logic gl_mem_wlast;
  logic gl_mem_wuser;
  logic gl_mem_bready;
  logic gl_mem_arvalid;
  logic [ 4:0] gl_mem_arid;
  addr_t gl_mem_araddr;
  logic [ 7:0] gl_mem_arlen;
  logic [ 2:0] gl_mem_arsize;
  logic [ 1:0] gl_mem_arburst;
  logic gl_mem_arlock;
  logic [ 3:0] gl_mem_arcache;
  logic [ 2:0] gl_mem_arprot;
  logic gl_mem_rready;
  logic gl_io_awready;
  logic gl_io_wready;
  logic gl_io_bvalid;
  logic [ IO_ID_W-1:0] gl_io_bid;
  logic [ 1:0] gl_io_bresp;
  logic gl_io_arready;
  logic gl_io_rvalid;
  logic [ IO_ID_W-1:0] gl_io_rid;
  beat_t gl_io_rdata;
  logic [ 1:0] gl_io_rresp;
  logic gl_io_rlast;
  logic [ 31:0] gl_apb_prdata;
  logic gl_apb_pready;
  logic gl_apb_pslverr;
  logic gl_irq;

  // ---- Netlist -------------------------------------------------------------------
  hk_gl_top u_netlist (
      .clk            (clk),
      .rst_n          (rst_n),
      .slice_id       (slice_id),
      .lnk_in_valid   (lnk_in_valid),
      .lnk_in_ch      (lnk_in_ch),
      .lnk_in_hdr     (lnk_in_hdr),
      .lnk_in_data    (lnk_in_data),
      .lnk_in_crd_rtn (gl_lnk_in_crd_rtn),
      .lnk_out_valid  (gl_lnk_out_valid),
      .lnk_out_ch     (gl_lnk_out_ch),
      .lnk_out_hdr    (gl_lnk_out_hdr),
      .lnk_out_data   (gl_lnk_out_data),
      .lnk_out_crd_rtn(lnk_out_crd_rtn),
      .mem_awvalid    (gl_mem_awvalid),
      .mem_awready    (mem_awready),
      .mem_awid       (gl_mem_awid),
      .mem_awaddr     (gl_mem_awaddr),
      .mem_awlen      (gl_mem_awlen),
      .mem_awsize     (gl_mem_awsize),
      .mem_awburst    (gl_mem_awburst),
      .mem_awlock     (gl_mem_awlock),
      .mem_awcache    (gl_mem_awcache),
      .mem_awprot     (gl_mem_awprot),
      .mem_wvalid     (gl_mem_wvalid),
      .mem_wready     (mem_wready),
      .mem_wdata      (gl_mem_wdata),
      .mem_wstrb      (gl_mem_wstrb),
      .mem_wlast      (gl_mem_wlast),
      .mem_wuser      (gl_mem_wuser),
      .mem_bvalid     (mem_bvalid),
      .mem_bready     (gl_mem_bready),
      .mem_bid        (mem_bid),
      .mem_bresp      (mem_bresp),
      .mem_arvalid    (gl_mem_arvalid),
      .mem_arready    (mem_arready),
      .mem_arid       (gl_mem_arid),
      .mem_araddr     (gl_mem_araddr),
      .mem_arlen      (gl_mem_arlen),
      .mem_arsize     (gl_mem_arsize),
      .mem_arburst    (gl_mem_arburst),
      .mem_arlock     (gl_mem_arlock),
      .mem_arcache    (gl_mem_arcache),
      .mem_arprot     (gl_mem_arprot),
      .mem_rvalid     (mem_rvalid),
      .mem_rready     (gl_mem_rready),
      .mem_rid        (mem_rid),
      .mem_rdata      (mem_rdata),
      .mem_rresp      (mem_rresp),
      .mem_rlast      (mem_rlast),
      .mem_ruser      (mem_ruser),
      .io_awvalid     (io_awvalid),
      .io_awready     (gl_io_awready),
      .io_awid        (io_awid),
      .io_awaddr      (io_awaddr),
      .io_awlen       (io_awlen),
      .io_awsize      (io_awsize),
      .io_awburst     (io_awburst),
      .io_awlock      (io_awlock),
      .io_awcache     (io_awcache),
      .io_awprot      (io_awprot),
      .io_awuser      (io_awuser),
      .io_wvalid      (io_wvalid),
      .io_wready      (gl_io_wready),
      .io_wdata       (io_wdata),
      .io_wstrb       (io_wstrb),
      .io_wlast       (io_wlast),
      .io_bvalid      (gl_io_bvalid),
      .io_bready      (io_bready),
      .io_bid         (gl_io_bid),
      .io_bresp       (gl_io_bresp),
      .io_arvalid     (io_arvalid),
      .io_arready     (gl_io_arready),
      .io_arid        (io_arid),
      .io_araddr      (io_araddr),
      .io_arlen       (io_arlen),
      .io_arsize      (io_arsize),
      .io_arburst     (io_arburst),
      .io_arlock      (io_arlock),
      .io_arcache     (io_arcache),
      .io_arprot      (io_arprot),
      .io_rvalid      (gl_io_rvalid),
      .io_rready      (io_rready),
      .io_rid         (gl_io_rid),
      .io_rdata       (gl_io_rdata),
      .io_rresp       (gl_io_rresp),
      .io_rlast       (gl_io_rlast),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_paddr      (apb_paddr),
      .apb_pwdata     (apb_pwdata),
      .apb_prdata     (gl_apb_prdata),
      .apb_pready     (gl_apb_pready),
      .apb_pslverr    (gl_apb_pslverr),
      .irq            (gl_irq)
  );

  // ---- Compare -------------------------------------------------------------------
  // A bit is compared where the RTL holds 0 or 1. Data fields are compared
  // only while their channel's valid (or the APB read) is asserted, because
  // idle data may come from storage that was never written.
  localparam int REPORT_LIMIT = 10;

  int mismatches = 0;

  function automatic bit differs(input logic [1023:0] rtl_value, input logic [1023:0] gl_value,
                                 input int width);
    for (int i = 0; i < width; i++) begin
      if (!$isunknown(rtl_value[i]) && gl_value[i] !== rtl_value[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic check(input string name, input logic [1023:0] rtl_value,
                       input logic [1023:0] gl_value, input int width);
    logic [1023:0] mask;
    if (differs(rtl_value, gl_value, width)) begin
      mismatches++;
      mask = (1024'(1) << width) - 1;
      if (mismatches <= REPORT_LIMIT)
        $error("netlist differs at %t on %s: RTL %0h, netlist %0h", $time, name,
               rtl_value & mask, gl_value & mask);
    end
  endtask

  always @(negedge clk) begin
    // Control outputs
    check("lnk_in_crd_rtn", 1024'(lnk_in_crd_rtn), 1024'(gl_lnk_in_crd_rtn), NUM_CH);
    check("lnk_out_valid", 1024'(lnk_out_valid), 1024'(gl_lnk_out_valid), 1);
    check("mem_awvalid", 1024'(mem_awvalid), 1024'(gl_mem_awvalid), 1);
    check("mem_wvalid", 1024'(mem_wvalid), 1024'(gl_mem_wvalid), 1);
    check("mem_bready", 1024'(mem_bready), 1024'(gl_mem_bready), 1);
    check("mem_arvalid", 1024'(mem_arvalid), 1024'(gl_mem_arvalid), 1);
    check("mem_rready", 1024'(mem_rready), 1024'(gl_mem_rready), 1);
    check("io_awready", 1024'(io_awready), 1024'(gl_io_awready), 1);
    check("io_wready", 1024'(io_wready), 1024'(gl_io_wready), 1);
    check("io_bvalid", 1024'(io_bvalid), 1024'(gl_io_bvalid), 1);
    check("io_arready", 1024'(io_arready), 1024'(gl_io_arready), 1);
    check("io_rvalid", 1024'(io_rvalid), 1024'(gl_io_rvalid), 1);
    check("apb_pready", 1024'(apb_pready), 1024'(gl_apb_pready), 1);
    check("irq", 1024'(irq), 1024'(gl_irq), 1);

    // Outbound link
    if (lnk_out_valid === 1'b1) begin
      check("lnk_out_ch", 1024'(lnk_out_ch), 1024'(gl_lnk_out_ch), $bits(lnk_out_ch));
      check("lnk_out_hdr", 1024'(lnk_out_hdr), 1024'(gl_lnk_out_hdr), HDR_W);
      check("lnk_out_data", 1024'(lnk_out_data), 1024'(gl_lnk_out_data), DATA_W);
    end

    // Memory port
    if (mem_awvalid === 1'b1) begin
      check("mem_awid", 1024'(mem_awid), 1024'(gl_mem_awid), 4);
      check("mem_awaddr", 1024'(mem_awaddr), 1024'(gl_mem_awaddr), ADDR_W);
      check("mem_awlen", 1024'(mem_awlen), 1024'(gl_mem_awlen), 8);
      check("mem_awsize", 1024'(mem_awsize), 1024'(gl_mem_awsize), 3);
      check("mem_awburst", 1024'(mem_awburst), 1024'(gl_mem_awburst), 2);
      check("mem_awlock", 1024'(mem_awlock), 1024'(gl_mem_awlock), 1);
      check("mem_awcache", 1024'(mem_awcache), 1024'(gl_mem_awcache), 4);
      check("mem_awprot", 1024'(mem_awprot), 1024'(gl_mem_awprot), 3);
    end
    if (mem_wvalid === 1'b1) begin
      check("mem_wdata", 1024'(mem_wdata), 1024'(gl_mem_wdata), DATA_W);
      check("mem_wstrb", 1024'(mem_wstrb), 1024'(gl_mem_wstrb), DATA_W / 8);
      check("mem_wlast", 1024'(mem_wlast), 1024'(gl_mem_wlast), 1);
      check("mem_wuser", 1024'(mem_wuser), 1024'(gl_mem_wuser), 1);
    end
    if (mem_arvalid === 1'b1) begin
      check("mem_arid", 1024'(mem_arid), 1024'(gl_mem_arid), 5);
      check("mem_araddr", 1024'(mem_araddr), 1024'(gl_mem_araddr), ADDR_W);
      check("mem_arlen", 1024'(mem_arlen), 1024'(gl_mem_arlen), 8);
      check("mem_arsize", 1024'(mem_arsize), 1024'(gl_mem_arsize), 3);
      check("mem_arburst", 1024'(mem_arburst), 1024'(gl_mem_arburst), 2);
      check("mem_arlock", 1024'(mem_arlock), 1024'(gl_mem_arlock), 1);
      check("mem_arcache", 1024'(mem_arcache), 1024'(gl_mem_arcache), 4);
      check("mem_arprot", 1024'(mem_arprot), 1024'(gl_mem_arprot), 3);
    end

    // I/O port
    if (io_bvalid === 1'b1) begin
      check("io_bid", 1024'(io_bid), 1024'(gl_io_bid), IO_ID_W);
      check("io_bresp", 1024'(io_bresp), 1024'(gl_io_bresp), 2);
    end
    if (io_rvalid === 1'b1) begin
      check("io_rid", 1024'(io_rid), 1024'(gl_io_rid), IO_ID_W);
      check("io_rdata", 1024'(io_rdata), 1024'(gl_io_rdata), DATA_W);
      check("io_rresp", 1024'(io_rresp), 1024'(gl_io_rresp), 2);
      check("io_rlast", 1024'(io_rlast), 1024'(gl_io_rlast), 1);
    end

    // APB read
    if (apb_psel === 1'b1 && apb_penable === 1'b1 && apb_pready === 1'b1) begin
      check("apb_pslverr", 1024'(apb_pslverr), 1024'(gl_apb_pslverr), 1);
      if (apb_pwrite === 1'b0) check("apb_prdata", 1024'(apb_prdata), 1024'(gl_apb_prdata), 32);
    end
  end

  final $display("GL_COMPARE %0d mismatches", mismatches);

endmodule
