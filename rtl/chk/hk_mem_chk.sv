// ============================================================================
// hk_mem_chk.sv  Memory master protocol and buffer checks
// ============================================================================

module hk_mem_chk
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---- AXI4 master ------------------------------------------------------------
    input logic                 awvalid,
    input logic                 awready,
    input logic  [         3:0] awid,
    input addr_t                awaddr,
    input logic  [         7:0] awlen,
    input logic  [         2:0] awsize,
    input logic  [         1:0] awburst,
    input qos_t                 awqos,
    input logic                 wvalid,
    input logic                 wready,
    input beat_t                wdata,
    input logic  [DATA_W/8-1:0] wstrb,
    input logic                 wlast,
    input logic                 wuser,
    input logic                 bvalid,
    input logic                 bready,
    input logic  [         3:0] bid,
    input logic                 arvalid,
    input logic                 arready,
    input logic  [         4:0] arid,
    input addr_t                araddr,
    input logic  [         7:0] arlen,
    input logic  [         2:0] arsize,
    input logic  [         1:0] arburst,
    input qos_t                 arqos,
    input logic                 rvalid,
    input logic                 rready,
    input logic  [         4:0] rid,
    input logic                 rlast,

    // ---- Internal state -----------------------------------------------------------
    input logic           wr_fire,
    input logic           wr_replace,
    input logic [    3:0] wr_target,
    input logic [   15:0] entry_valid,
    input logic [TID_W:0] queue_count,
    input logic           queue_push0,
    input logic           queue_push1,
    input logic           queue_pop,

    // ---- Commands -------------------------------------------------------------------
    input logic           rd0_valid,
    input tid_t           rd0_tid,
    input line_t          rd0_line,
    input logic           rd1_valid,
    input tid_t           rd1_tid,
    input line_t          rd1_line,
    input line_t          trk_line   [NUM_TRK],
    input logic           drop_valid,
    input tid_t           drop_tid,
    input logic           rd_done,
    input tid_t           rd_done_tid
);

  localparam int NUM_RD_ID = 32;
  localparam int NUM_WR_ID = 16;
  localparam int AR_W = 5 + ADDR_W + 8 + 3 + 2 + QOS_W;
  localparam int AW_W = 4 + ADDR_W + 8 + 3 + 2 + QOS_W;
  localparam int W_W = DATA_W + DATA_W / 8 + 2;

  // ---- Handshake stability -------------------------------------------------------
  logic ar_held;
  logic aw_held;
  logic w_held;
  logic [AR_W-1:0] ar_payload;
  logic [AW_W-1:0] aw_payload;
  logic [W_W-1:0] w_payload;

  assign ar_held    = arvalid && !arready;
  assign aw_held    = awvalid && !awready;
  assign w_held     = wvalid && !wready;
  assign ar_payload = {arid, araddr, arlen, arsize, arburst, arqos};
  assign aw_payload = {awid, awaddr, awlen, awsize, awburst, awqos};
  assign w_payload  = {wdata, wstrb, wlast, wuser};

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ar_held |=> arvalid && $stable(ar_payload))
  else $error("AR changed before arready");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) aw_held |=> awvalid && $stable(aw_payload))
  else $error("AW changed before awready");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) w_held |=> wvalid && $stable(w_payload))
  else $error("W changed before wready");

  // ---- Known controls ------------------------------------------------------------
  // Checked in four-state simulation: every control output is known out of
  // reset, including the IDs and W flags of a channel that has not yet moved.
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({awvalid, awid, wvalid, wlast, wuser, bready, arvalid, arid, rready}))
  else $error("memory master control output unknown");

  // ---- ID lifetimes --------------------------------------------------------------------
  logic [NUM_RD_ID-1:0] rd_live;
  logic [NUM_RD_ID-1:0] rd_second;
  logic [NUM_WR_ID-1:0] wr_live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_live   <= '0;
      rd_second <= '0;
      wr_live   <= '0;
    end else begin
      if (rvalid && rready) begin
        rd_second[rid] <= !rlast;
        if (rlast) rd_live[rid] <= 1'b0;
      end
      if (arvalid && arready) rd_live[arid] <= 1'b1;
      if (bvalid && bready) wr_live[bid] <= 1'b0;
      if (awvalid && awready) wr_live[awid] <= 1'b1;
    end
  end

  a_arid_free :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && arready |-> !rd_live[arid])
  else $error("read ID %0d reused while live", arid);

  a_awid_free :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && awready |-> !wr_live[awid])
  else $error("write ID %0d reused while live", awid);

  a_r_live :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && rready |-> rd_live[rid])
  else $error("R beat for idle ID %0d", rid);

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && rready |-> rlast == rd_second[rid])
  else $error("RLAST not on the second beat of ID %0d", rid);

  a_b_live :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && bready |-> wr_live[bid])
  else $error("B for idle ID %0d", bid);

  // ---- Buffers -------------------------------------------------------------------------
  a_wb_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_fire && !wr_replace |-> !entry_valid[wr_target])
  else $error("write buffer entry %0d overwritten", wr_target);

  a_wb_replace :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_fire && wr_replace |-> entry_valid[wr_target])
  else $error("write replaced an empty entry");

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(queue_count) + int'(queue_push0) + int'(queue_push1) - int'(queue_pop) <= NUM_TRK)
  else $error("read queue overflow");

  a_queue_pop :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_count != '0)
  else $error("read queue underflow");

  // ---- Read completions ------------------------------------------------------------
  // A tracker's read is live from its request until its rd_done or its drop.
  tid_mask_t live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
    end else begin
      for (int t = 0; t < NUM_TRK; t++) begin
        if ((rd0_valid && rd0_tid == tid_t'(t)) || (rd1_valid && rd1_tid == tid_t'(t)))
          live[t] <= 1'b1;
        if ((rd_done && rd_done_tid == tid_t'(t)) || (drop_valid && drop_tid == tid_t'(t)))
          live[t] <= 1'b0;
      end
    end
  end

  // The read queue takes a read's line from its tracker
  a_rd0_line :
  assert property (@(posedge clk) disable iff (!rst_n) rd0_valid |-> rd0_line == trk_line[rd0_tid])
  else $error("read for tracker %0d is not for its line", rd0_tid);

  a_rd1_line :
  assert property (@(posedge clk) disable iff (!rst_n) rd1_valid |-> rd1_line == trk_line[rd1_tid])
  else $error("late read for tracker %0d is not for its line", rd1_tid);

  a_done_live :
  assert property (@(posedge clk) disable iff (!rst_n) rd_done |-> live[rd_done_tid])
  else $error("rd_done for tracker %0d without a live read", rd_done_tid);

endmodule
