// ============================================================================
// hk_tb_port_chk.sv  Handshake and credit assertions at the top ports
// ============================================================================

module hk_tb_port_chk
  import hk_pkg::*;
  import hk_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---- Links ------------------------------------------------------------------
    input logic               lnk_in_valid,
    input chan_e              lnk_in_ch,
    input logic  [NUM_CH-1:0] lnk_in_crd_rtn,
    input logic               lnk_out_valid,
    input chan_e              lnk_out_ch,
    input logic  [NUM_CH-1:0] lnk_out_crd_rtn,

    // ---- Memory AXI -------------------------------------------------------------
    input logic                 mem_awvalid,
    input logic                 mem_awready,
    input logic  [         3:0] mem_awid,
    input addr_t                mem_awaddr,
    input logic  [         7:0] mem_awlen,
    input logic  [         2:0] mem_awsize,
    input logic  [         1:0] mem_awburst,
    input logic                 mem_awlock,
    input logic  [         3:0] mem_awcache,
    input logic  [         2:0] mem_awprot,
    input qos_t                 mem_awqos,
    input logic                 mem_wvalid,
    input logic                 mem_wready,
    input beat_t                mem_wdata,
    input logic  [DATA_W/8-1:0] mem_wstrb,
    input logic                 mem_wlast,
    input logic                 mem_wuser,
    input logic                 mem_bvalid,
    input logic                 mem_bready,
    input logic  [         3:0] mem_bid,
    input logic                 mem_arvalid,
    input logic                 mem_arready,
    input logic  [         4:0] mem_arid,
    input addr_t                mem_araddr,
    input logic  [         7:0] mem_arlen,
    input logic  [         2:0] mem_arsize,
    input logic  [         1:0] mem_arburst,
    input logic                 mem_arlock,
    input logic  [         3:0] mem_arcache,
    input logic  [         2:0] mem_arprot,
    input qos_t                 mem_arqos,
    input logic                 mem_rvalid,
    input logic                 mem_rready,
    input logic  [         4:0] mem_rid,
    input beat_t                mem_rdata,
    input logic                 mem_rlast,
    input logic                 mem_ruser,

    // ---- I/O slave readies --------------------------------------------------------
    input logic io_awready,
    input logic io_wready,
    input logic io_arready
);

  localparam int INIT_CYCLES = 256;

  // ---- Credit counters ----------------------------------------------------------
  logic [CRD_W-1:0] in_credit        [     3];
  logic [CRD_W-1:0] out_credit       [NUM_CH];
  int               since_reset;
  int               reset_cycles = 0;

  // Counts reset cycles from a known start, so the first edge of a run from
  // a random state is not taken for a second reset cycle
  always @(posedge clk) begin
    if (rst_n) reset_cycles <= 0;
    else if (reset_cycles < 2) reset_cycles <= reset_cycles + 1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= 0;
      foreach (in_credit[i]) in_credit[i] <= '0;
      foreach (out_credit[i]) out_credit[i] <= '0;
    end else begin
      if (since_reset < INIT_CYCLES + 1) since_reset <= since_reset + 1;
      for (int ch = 0; ch < 3; ch++)
      in_credit[ch] <= in_credit[ch] + CRD_W'(lnk_in_crd_rtn[ch]) - CRD_W'(lnk_in_valid && lnk_in_ch == chan_e'(ch));
      for (int ch = 0; ch < NUM_CH; ch++)
      out_credit[ch] <= out_credit[ch] + CRD_W'(lnk_out_crd_rtn[ch]) - CRD_W'(lnk_out_valid && lnk_out_ch == chan_e'(ch));
    end
  end

  // ---- Link flow control ----------------------------------------------------------
  a_out_credit :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_out_valid |-> out_credit[lnk_out_ch] != '0)
  else begin
    $error("outbound flit on channel %0d without a credit", lnk_out_ch);
    tb_errors++;
  end

  a_out_channel :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_out_valid |-> lnk_out_ch != CH_REQ)
  else begin
    $error("outbound flit on the request channel");
    tb_errors++;
  end

  a_in_credit :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_in_valid |-> in_credit[lnk_in_ch] != '0)
  else begin
    $error("inbound flit on channel %0d without a credit", lnk_in_ch);
    tb_errors++;
  end

  a_in_channel :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_in_valid |-> lnk_in_ch != CH_SNP)
  else begin
    $error("inbound flit on the snoop channel");
    tb_errors++;
  end

  a_in_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(in_credit[CH_REQ]) <= IN_REQ_DEPTH && int'(in_credit[CH_RSP]) <= IN_RSP_DEPTH
      && int'(in_credit[CH_DAT]) <= IN_DAT_DEPTH)
  else begin
    $error("home returned more inbound credits than its buffer depth");
    tb_errors++;
  end

  a_in_crd_rtn_snp :
  assert property (@(posedge clk) disable iff (!rst_n) !lnk_in_crd_rtn[CH_SNP])
  else begin
    $error("inbound credit returned on the snoop channel");
    tb_errors++;
  end

  a_init_no_credit :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset < INIT_CYCLES |-> lnk_in_crd_rtn == '0)
  else begin
    $error("inbound credit returned %0d cycles after reset, before initialization ends",
           since_reset);
    tb_errors++;
  end

  // ---- Quiet in reset ---------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_cycles != 0 |->
      !lnk_out_valid && lnk_in_crd_rtn == '0 && !mem_arvalid && !mem_awvalid && !mem_wvalid)
  else begin
    $error("home drives a valid or a credit while in reset");
    tb_errors++;
  end

  a_init_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset < INIT_CYCLES |->
      !lnk_out_valid && !mem_arvalid && !mem_awvalid)
  else begin
    $error(
        "home sends a flit or a memory request %0d cycles after reset, before initialization ends",
        since_reset);
    tb_errors++;
  end

  a_init_io_quiet :
  assert property (@(posedge clk) (!rst_n && reset_cycles != 0) || (rst_n && since_reset < INIT_CYCLES) |->
      !io_awready && !io_wready && !io_arready)
  else begin
    $error("I/O slave ready in reset or initialization");
    tb_errors++;
  end

  // ---- AXI fields ----------------------------------------------------------------------
  a_ar_fields :
  assert property (@(posedge clk) disable iff (!rst_n) mem_arvalid |->
      mem_arlen == 8'd1 && mem_arsize == 3'd5 && mem_arburst == 2'b01 && !mem_arlock && mem_arcache == 4'b0010
      && mem_arprot == 3'b000 && mem_araddr[LINE_OFS_W-1:0] == '0)
  else begin
    $error("AR fields: addr %h len %0d size %0d burst %0d lock %0d cache %b prot %b", mem_araddr,
           mem_arlen, mem_arsize, mem_arburst, mem_arlock, mem_arcache, mem_arprot);
    tb_errors++;
  end

  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n) mem_awvalid |->
      mem_awlen == 8'd1 && mem_awsize == 3'd5 && mem_awburst == 2'b01 && !mem_awlock && mem_awcache == 4'b0010
      && mem_awprot == 3'b000 && mem_awaddr[LINE_OFS_W-1:0] == '0)
  else begin
    $error("AW fields: addr %h len %0d size %0d burst %0d lock %0d cache %b prot %b", mem_awaddr,
           mem_awlen, mem_awsize, mem_awburst, mem_awlock, mem_awcache, mem_awprot);
    tb_errors++;
  end

  a_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) mem_wvalid |-> mem_wstrb == '1)
  else begin
    $error("partial write strobe");
    tb_errors++;
  end

  // ---- AXI handshakes ----------------------------------------------------------------
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_arvalid && !mem_arready |=> mem_arvalid && $stable(
      mem_arid
  ) && $stable(
      mem_araddr
  ) && $stable(
      mem_arlen
  ))
  else begin
    $error("AR dropped or changed before ARREADY");
    tb_errors++;
  end

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_awvalid && !mem_awready |=> mem_awvalid && $stable(
      mem_awid
  ) && $stable(
      mem_awaddr
  ) && $stable(
      mem_awlen
  ))
  else begin
    $error("AW dropped or changed before AWREADY");
    tb_errors++;
  end

  a_ar_qos_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_arvalid && !mem_arready |=> $stable(mem_arqos))
  else begin
    $error("ARQOS changed before ARREADY");
    tb_errors++;
  end

  a_aw_qos_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_awvalid && !mem_awready |=> $stable(mem_awqos))
  else begin
    $error("AWQOS changed before AWREADY");
    tb_errors++;
  end

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_wvalid && !mem_wready |=> mem_wvalid && $stable(
      mem_wdata
  ) && $stable(
      mem_wstrb
  ) && $stable(
      mem_wlast
  ) && $stable(
      mem_wuser
  ))
  else begin
    $error("W dropped or changed before WREADY");
    tb_errors++;
  end

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_rvalid && !mem_rready |=> mem_rvalid && $stable(
      mem_rid
  ) && $stable(
      mem_rdata
  ) && $stable(
      mem_rlast
  ) && $stable(
      mem_ruser
  ))
  else begin
    $error("memory model dropped or changed R before RREADY");
    tb_errors++;
  end

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) mem_bvalid && !mem_bready |=> mem_bvalid && $stable(
      mem_bid
  ))
  else begin
    $error("memory model dropped or changed B before BREADY");
    tb_errors++;
  end

endmodule
