// ============================================================================
// hk_mem.sv  AXI4 memory master
// ============================================================================

module hk_mem
  import hk_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          hk_mem_if.mem     cmd,
          hk_trk_if.mem     trk,
          hk_dbuf_wr_if.src dbuf_wr,
          hk_dbuf_rd_if.src dbuf_rd,
          hk_err_if.src     err,
          hk_drain_if.src   drain,

    // ---- AXI4 master ------------------------------------------------------------
    output logic                 awvalid,
    input  logic                 awready,
    output logic  [         3:0] awid,
    output addr_t                awaddr,
    output logic  [         7:0] awlen,
    output logic  [         2:0] awsize,
    output logic  [         1:0] awburst,
    output logic                 awlock,
    output logic  [         3:0] awcache,
    output logic  [         2:0] awprot,
    output qos_t                 awqos,
    output logic                 wvalid,
    input  logic                 wready,
    output beat_t                wdata,
    output logic  [DATA_W/8-1:0] wstrb,
    output logic                 wlast,
    output logic                 wuser,
    input  logic                 bvalid,
    output logic                 bready,
    input  logic  [         3:0] bid,
    input  logic  [         1:0] bresp,
    output logic                 arvalid,
    input  logic                 arready,
    output logic  [         4:0] arid,
    output addr_t                araddr,
    output logic  [         7:0] arlen,
    output logic  [         2:0] arsize,
    output logic  [         1:0] arburst,
    output logic                 arlock,
    output logic  [         3:0] arcache,
    output logic  [         2:0] arprot,
    output qos_t                 arqos,
    input  logic                 rvalid,
    output logic                 rready,
    input  logic  [         4:0] rid,
    input  beat_t                rdata,
    input  logic  [         1:0] rresp,
    input  logic                 rlast,
    input  logic                 ruser
);

  // ---- Fixed burst attributes -----------------------------------------------------
  // Two beats of 32 bytes, INCR, normal non-cacheable and non-bufferable, so
  // every B comes from the memory itself.
  localparam logic [7:0] AX_LEN = 8'd1;
  localparam logic [2:0] AX_SIZE = 3'd5;
  localparam logic [1:0] AX_BURST = 2'b01;
  localparam logic [3:0] AX_CACHE = 4'b0010;
  localparam logic [2:0] AX_PROT = 3'b000;

  assign awlen   = AX_LEN;
  assign awsize  = AX_SIZE;
  assign awburst = AX_BURST;
  assign awlock  = 1'b0;
  assign awcache = AX_CACHE;
  assign awprot  = AX_PROT;
  assign wstrb   = '1;
  assign arlen   = AX_LEN;
  assign arsize  = AX_SIZE;
  assign arburst = AX_BURST;
  assign arlock  = 1'b0;
  assign arcache = AX_CACHE;
  assign arprot  = AX_PROT;

  // ---- Read side -------------------------------------------------------------------
  line_t probe_line;
  logic probe_hit;
  line_t head_line;
  logic head_hit;
  logic head_filled;
  logic head_poison;
  logic bypass_start;
  logic bypass_ok;
  logic bypass_hold;
  beat_t bypass_rdata[BEATS];
  logic rd_err;
  line_t rd_err_line;
  logic [4:0] rd_err_id;

  hk_mem_rd u_rd (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd0_valid   (cmd.rd0_valid),
      .rd0_tid     (cmd.rd0_tid),
      .rd0_line    (cmd.rd0_line),
      .rd1_valid   (cmd.rd1_valid),
      .rd1_tid     (cmd.rd1_tid),
      .rd1_line    (cmd.rd1_line),
      .drop_valid  (cmd.drop_valid),
      .drop_tid    (cmd.drop_tid),
      .trk_line    (trk.ent_line),
      .trk_qos     (trk.ent_qos),
      .rd_done     (cmd.rd_done),
      .rd_done_tid (cmd.rd_done_tid),
      .rd_poison   (cmd.rd_poison),
      .rd_err      (rd_err),
      .rd_err_line (rd_err_line),
      .rd_err_id   (rd_err_id),
      .probe_line  (probe_line),
      .probe_hit   (probe_hit),
      .head_line   (head_line),
      .head_hit    (head_hit),
      .head_filled (head_filled),
      .head_poison (head_poison),
      .bypass_start(bypass_start),
      .bypass_ok   (bypass_ok),
      .bypass_hold (bypass_hold),
      .bypass_rdata(bypass_rdata),
      .dbuf_wr     (dbuf_wr),
      .arvalid     (arvalid),
      .arready     (arready),
      .arid        (arid),
      .araddr      (araddr),
      .arqos       (arqos),
      .rvalid      (rvalid),
      .rready      (rready),
      .rid         (rid),
      .rdata       (rdata),
      .rresp       (rresp),
      .rlast       (rlast),
      .ruser       (ruser)
  );

  // ---- Write buffer ------------------------------------------------------------------
  logic  wr_err_event;
  line_t wr_err_line;
  logic  wr_err_pend;
  line_t wr_err_pend_line;

  hk_mem_wbuf u_wbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (cmd.wr_valid),
      .wr_ready     (cmd.wr_ready),
      .wr_tid       (cmd.wr_tid),
      .wr_line      (cmd.wr_line),
      .trk_qos      (trk.ent_qos),
      .wr_posted    (cmd.wr_posted),
      .wr_posted_tid(cmd.wr_posted_tid),
      .wr_err_event (wr_err_event),
      .wr_err_line  (wr_err_line),
      .wb_pending   (drain.pending),
      .wb_retire    (drain.retire),
      .dbuf_rd      (dbuf_rd),
      .probe_line   (probe_line),
      .probe_hit    (probe_hit),
      .head_line    (head_line),
      .head_hit     (head_hit),
      .head_filled  (head_filled),
      .head_poison  (head_poison),
      .bypass_start (bypass_start),
      .bypass_ok    (bypass_ok),
      .bypass_hold  (bypass_hold),
      .bypass_rdata (bypass_rdata),
      .awvalid      (awvalid),
      .awready      (awready),
      .awid         (awid),
      .awaddr       (awaddr),
      .awqos        (awqos),
      .wvalid       (wvalid),
      .wready       (wready),
      .wdata        (wdata),
      .wlast        (wlast),
      .wuser        (wuser),
      .bvalid       (bvalid),
      .b_allow      (!wr_err_pend),
      .bready       (bready),
      .bid          (bid),
      .bresp        (bresp)
  );

  // ---- Error reports ------------------------------------------------------------------
  // The two error pulses share err_line. A read error goes first and a write
  // error waits a cycle, with B held off until it has been reported.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_err_pend <= 1'b0;
    end else if (wr_err_event) begin
      wr_err_pend <= 1'b1;
    end else if (!rd_err) begin
      wr_err_pend <= 1'b0;
    end
  end

  logic [3:0] wr_err_pend_id;

  always_ff @(posedge clk) begin
    if (wr_err_event) begin
      wr_err_pend_line <= wr_err_line;
      wr_err_pend_id   <= bid;
    end
  end

  assign cmd.rd_err   = rd_err;
  assign cmd.wr_err   = wr_err_pend && !rd_err;
  assign cmd.err_line = rd_err ? rd_err_line : wr_err_pend_line;

  always_comb begin
    err.rec           = '0;
    err.rec.cls       = rd_err ? ERR_MEM_RD : ERR_MEM_WR;
    err.rec.line      = cmd.err_line;
    err.rec.src_valid = 1'b1;
    err.rec.src       = rd_err ? ERR_SRC_W'(rd_err_id) : ERR_SRC_W'(wr_err_pend_id);
  end

  assign err.valid = cmd.rd_err || cmd.wr_err;

endmodule
