// ============================================================================
// hk_tb_reset_chk.sv  Port outputs around reset and APB wait states
// ============================================================================

module hk_tb_reset_chk
  import hk_pkg::*;
  import hk_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---- Links ------------------------------------------------------------------
    input logic [NUM_CH-1:0] lnk_in_crd_rtn,
    input logic              lnk_out_valid,

    // ---- Memory master ------------------------------------------------------------
    input logic mem_awvalid,
    input logic mem_wvalid,
    input logic mem_bready,
    input logic mem_arvalid,
    input logic mem_rready,

    // ---- I/O slave ------------------------------------------------------------------
    input logic io_awready,
    input logic io_wready,
    input logic io_bvalid,
    input logic io_arready,
    input logic io_rvalid,
    input logic io_rlast,

    // ---- APB and interrupt ------------------------------------------------------------
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pready,
    input logic apb_pslverr,
    input logic irq
);

  // ---- Reset edges ----------------------------------------------------------------
  // low_edges[k] holds rst_n sampled low at the edge k edges before the one
  // that starts the current cycle. rst_cycle is the cycle of the deassertion, and
  // -1 from edge 0 of an assertion on.
  logic [2:0] low_edges = '0;
  int         rst_cycle = -1;

  always @(posedge clk) begin
    low_edges <= {low_edges[1:0], !rst_n};
    if (!rst_n) rst_cycle <= -1;
    else if (rst_cycle < RST_STEADY_CYCLE) rst_cycle <= rst_cycle + 1;
  end

  // ---- Gated outputs ---------------------------------------------------------------
  // From cycle 0 of the assertion to cycle 0 of the deassertion
  logic gated;
  logic any_live;

  assign gated = low_edges[0] || low_edges[1];
  assign any_live = lnk_in_crd_rtn != '0 || lnk_out_valid || mem_awvalid || mem_wvalid || mem_bready
      || mem_arvalid || mem_rready || io_awready || io_wready || io_bvalid || io_arready || io_rvalid
      || apb_pready || apb_pslverr;

  a_gated :
  assert property (@(posedge clk) gated |-> !any_live)
  else begin
    $error(
        "cycle %0d: ready or valid output high in reset: crd_rtn %b lnk_out %0d mem aw %0d w %0d b %0d ar %0d r %0d io aw %0d w %0d b %0d ar %0d r %0d apb pready %0d pslverr %0d",
        cycle, lnk_in_crd_rtn, lnk_out_valid, mem_awvalid, mem_wvalid, mem_bready, mem_arvalid,
        mem_rready, io_awready, io_wready, io_bvalid, io_arready, io_rvalid, apb_pready,
        apb_pslverr);
    tb_errors++;
  end

  // Registers take their reset values at edge 2 of the assertion and at every
  // edge up to edge 1 of the deassertion
  a_reset_registers :
  assert property (@(posedge clk) low_edges[2] |-> !io_rlast && !irq)
  else begin
    $error("cycle %0d: RLAST %0d or irq %0d high after the block's registers were reset", cycle,
           io_rlast, irq);
    tb_errors++;
  end

  // ---- Initialization ------------------------------------------------------------------
  logic in_init;
  logic r_seen;

  assign in_init = rst_cycle >= 0 && rst_cycle < RST_IO_CYCLE;

  always @(posedge clk) begin
    if (rst_cycle < 0) r_seen <= 1'b0;
    else if (io_rvalid) r_seen <= 1'b1;
  end

  a_init_quiet :
  assert property (@(posedge clk) in_init |-> !io_awready && !io_wready && !io_bvalid && !io_arready
      && !io_rvalid && !lnk_out_valid && !mem_arvalid && !mem_awvalid && !mem_wvalid)
  else begin
    $error("cycle %0d: I/O ready or valid, flit or memory request in cycle %0d of the deassertion",
           cycle, rst_cycle);
    tb_errors++;
  end

  // The registers hold their reset values from edge 1 of the deassertion, also
  // after a reset of a single low edge
  a_rlast_quiet :
  assert property (@(posedge clk) rst_cycle >= 1 && !r_seen && !io_rvalid |-> !io_rlast)
  else begin
    $error("cycle %0d: RLAST high before the first R beat after reset", cycle);
    tb_errors++;
  end

  a_io_open :
  assert property (@(posedge clk) rst_cycle == RST_IO_CYCLE |-> io_arready && io_awready)
  else begin
    $error("cycle %0d: ARREADY %0d AWREADY %0d in cycle %0d of the deassertion", cycle, io_arready,
           io_awready, RST_IO_CYCLE);
    tb_errors++;
  end

  a_credit_quiet :
  assert property (@(posedge clk) rst_cycle >= 0 && rst_cycle < RST_CRD_CYCLE |-> lnk_in_crd_rtn == '0)
  else begin
    $error("cycle %0d: inbound credit returned in cycle %0d of the deassertion", cycle, rst_cycle);
    tb_errors++;
  end

  a_credit_first :
  assert property (@(posedge clk) rst_cycle >= RST_CRD_CYCLE && rst_cycle < RST_CRD_CYCLE + IN_REQ_DEPTH |->
      lnk_in_crd_rtn == NUM_CH'(4'b0111))
  else begin
    $error(
        "cycle %0d: inbound credit returns %b in cycle %0d of the deassertion, expected one on REQ, RSP and DAT",
        cycle, lnk_in_crd_rtn, rst_cycle);
    tb_errors++;
  end

  // ---- APB wait state ---------------------------------------------------------------------
  // Every access whose setup phase is in cycle 0 of the deassertion or later
  // takes exactly one wait state
  logic apb_setup_q;
  logic apb_wait_q;

  always @(posedge clk) begin
    apb_setup_q <= apb_psel && !apb_penable && rst_cycle >= 0;
    apb_wait_q  <= apb_psel && apb_penable && apb_setup_q && !apb_pready && rst_cycle >= 0;
  end

  a_apb_wait :
  assert property (@(posedge clk) apb_psel && apb_penable && apb_setup_q && !gated |-> !apb_pready)
  else begin
    $error("cycle %0d: APB access without a wait state", cycle);
    tb_errors++;
  end

  a_apb_ready :
  assert property (@(posedge clk) apb_psel && apb_penable && apb_wait_q && !gated |-> apb_pready)
  else begin
    $error("cycle %0d: APB access with more than one wait state", cycle);
    tb_errors++;
  end

  // An access phase already under way in cycle 0 of the deassertion, held
  // through the reset or set up in cycle -1, ends in cycle 2
  a_apb_held :
  assert property (@(posedge clk) rst_cycle == 0 && apb_psel && apb_penable |=>
      !apb_pready ##1 (!apb_psel || !apb_penable || apb_pready))
  else begin
    $error("cycle %0d: APB access phase from cycle 0 of the deassertion not ended in cycle 2",
           cycle);
    tb_errors++;
  end

endmodule
