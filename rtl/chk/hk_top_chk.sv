// ============================================================================
// hk_top_chk.sv  Port behaviour in reset and outbound credit count
// ============================================================================

module hk_top_chk
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---- Unit resets behind the ports ---------------------------------------------
    input logic ingress_rst_n,
    input logic egress_rst_n,
    input logic mem_rst_n,
    input logic io_rst_n,
    input logic maint_rst_n,
    input logic link_on,

    // ---- Links --------------------------------------------------------------------
    input logic  [NUM_CH-1:0] lnk_in_crd_rtn,
    input logic               lnk_out_valid,
    input chan_e              lnk_out_ch,
    input logic  [NUM_CH-1:0] lnk_out_crd_rtn,

    // ---- Memory master ------------------------------------------------------------
    input logic mem_awvalid,
    input logic mem_awready,
    input logic mem_wvalid,
    input logic mem_wready,
    input logic mem_bvalid,
    input logic mem_bready,
    input logic mem_arvalid,
    input logic mem_arready,
    input logic mem_rvalid,
    input logic mem_rready,

    // ---- I/O slave ------------------------------------------------------------------
    input logic io_awvalid,
    input logic io_awready,
    input logic io_wvalid,
    input logic io_wready,
    input logic io_bvalid,
    input logic io_bready,
    input logic io_arvalid,
    input logic io_arready,
    input logic io_rvalid,
    input logic io_rready,
    input logic io_rlast,

    // ---- APB --------------------------------------------------------------------------
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pready,
    input logic apb_pslverr,
    input logic irq,

    // ---- Outbound credit counters -------------------------------------------------------
    input logic [ CRD_W-1:0] crd_q    [3],
    input logic [NUM_CH-1:0] crd_rtn_q[2]
);

  localparam chan_e OUT_CODE[3] = '{CH_RSP, CH_SNP, CH_DAT};

  logic port_busy;
  logic io_take;
  logic mem_take;
  logic apb_take;

  assign port_busy = lnk_in_crd_rtn != '0 || lnk_out_valid
      || mem_awvalid || mem_wvalid || mem_bready || mem_arvalid || mem_rready
      || io_awready || io_wready || io_bvalid || io_arready || io_rvalid
      || apb_pready || apb_pslverr;

  assign io_take = (io_awvalid && io_awready) || (io_wvalid && io_wready)
      || (io_bvalid && io_bready) || (io_arvalid && io_arready) || (io_rvalid && io_rready);
  assign mem_take = (mem_awvalid && mem_awready) || (mem_wvalid && mem_wready)
      || (mem_bvalid && mem_bready) || (mem_arvalid && mem_arready) || (mem_rvalid && mem_rready);
  assign apb_take = apb_psel && apb_penable && apb_pready;

  // ---- Outputs in reset ---------------------------------------------------------------
  a_reset_low :
  assert property (@(posedge clk) !rst_n |=> !port_busy)
  else $error("ready, valid or credit output high in the cycle after rst_n was sampled low");

  a_release_low :
  assert property (@(posedge clk) !rst_n ##1 rst_n |=> !port_busy)
  else $error("ready, valid or credit output high in the first cycle after rst_n rose");

  a_reset_levels :
  assert property (@(posedge clk) !rst_n |-> ##3 !io_rlast && !irq)
  else $error("RLAST or irq high two cycles after rst_n was sampled low");

  // ---- No transfer into a unit in reset -------------------------------------------------
  // The gates and unit resets are undefined before rst_n is first sampled, so
  // these checks start at the second edge. Their enables are loaded at the
  // falling edge, like the unit checkers' enables, so that a disable condition
  // means the same in every simulator.
  bit reset_seen;
  bit live_on;
  bit credit_on;

  initial begin
    reset_seen = 1'b0;
    live_on    = 1'b0;
    credit_on  = 1'b0;
  end

  always @(posedge clk) if (rst_n === 1'b0) reset_seen <= 1'b1;

  always @(negedge clk) begin
    live_on   <= reset_seen;
    credit_on <= reset_seen && link_on === 1'b1;
  end

  a_io_live :
  assert property (@(posedge clk) disable iff (!live_on) io_take |-> io_rst_n)
  else $error("I/O transfer while the I/O unit is in reset");

  a_mem_live :
  assert property (@(posedge clk) disable iff (!live_on) mem_take |-> mem_rst_n)
  else $error("memory transfer while the memory unit is in reset");

  a_apb_live :
  assert property (@(posedge clk) disable iff (!live_on) apb_take |-> maint_rst_n)
  else $error("APB access completed while the maintenance unit is in reset");

  a_out_live :
  assert property (@(posedge clk) disable iff (!live_on) lnk_out_valid |-> egress_rst_n)
  else $error("outbound flit while the egress is in reset");

  a_in_credit_live :
  assert property (@(posedge clk) disable iff (!live_on) lnk_in_crd_rtn != '0 |-> ingress_rst_n)
  else $error("inbound credit returned while the ingress is in reset");

  // ---- Outbound credits -------------------------------------------------------------------
  // Every return sampled with rst_n high is counted. The egress sees each
  // return two cycles late and counts a flit when it leaves its output
  // register, so both are added back before comparing.
  int shadow[3];

  always_ff @(posedge clk) begin
    for (int k = 0; k < 3; k++) begin
      if (!rst_n) shadow[k] <= 0;
      else
        shadow[k] <= shadow[k] + int'(lnk_out_crd_rtn[OUT_CODE[k]])
            - int'(lnk_out_valid && lnk_out_ch == OUT_CODE[k]);
    end
  end

  for (genvar k = 0; k < 3; k++) begin : g_crd
    a_out_credit_count :
    assert property (@(posedge clk) disable iff (!credit_on)
        shadow[k] == int'(crd_q[k]) + int'(crd_rtn_q[0][OUT_CODE[k]]) + int'(crd_rtn_q[1][OUT_CODE[k]])
        + int'(lnk_out_valid && lnk_out_ch == OUT_CODE[k]))
    else
      $error(
          "outbound channel %0d: %0d credits returned since reset, egress counts %0d",
          OUT_CODE[k],
          shadow[k],
          crd_q[k]
      );
  end

endmodule
