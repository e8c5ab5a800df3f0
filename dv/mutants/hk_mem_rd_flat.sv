// ============================================================================
// hk_mem_rd_flat.sv  Memory read unit with its data buffer port flattened
// ============================================================================

// The open proof flow cannot take an interface port at its top, so the
// write port of the data buffer is brought out as plain ports.
module hk_mem_rd_flat
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---- Read commands --------------------------------------------------------
    input  logic       rd0_valid,
    input  tid_t       rd0_tid,
    input  line_t      rd0_line,
    input  logic       rd1_valid,
    input  tid_t       rd1_tid,
    input  line_t      rd1_line,
    input  logic       drop_valid,
    input  tid_t       drop_tid,
    input  line_t      trk_line   [NUM_TRK],
    output logic       rd_done,
    output tid_t       rd_done_tid,
    output logic       rd_poison,
    output logic       rd_err,
    output line_t      rd_err_line,
    output logic [4:0] rd_err_id,

    // ---- Write buffer lookups -------------------------------------------------
    output line_t probe_line,
    input  logic  probe_hit,
    output line_t head_line,
    input  logic  head_hit,
    input  logic  head_filled,
    input  logic  head_poison,
    output logic  bypass_start,
    input  logic  bypass_ok,
    output logic  bypass_hold,
    input  beat_t bypass_rdata[BEATS],

    // ---- Data buffer ------------------------------------------------------------
    output logic     dbuf_valid,
    input  logic     dbuf_ready,
    output tid_t     dbuf_tid,
    output logic     dbuf_beat,
    output beat_t    dbuf_data,
    output logic     dbuf_poison,
    output dw_kind_e dbuf_kind,

    // ---- AXI read address and data ----------------------------------------------
    output logic        arvalid,
    input  logic        arready,
    output logic  [4:0] arid,
    output addr_t       araddr,
    input  logic        rvalid,
    output logic        rready,
    input  logic  [4:0] rid,
    input  beat_t       rdata,
    input  logic  [1:0] rresp,
    input  logic        rlast,
    input  logic        ruser
);

  hk_dbuf_wr_if dbuf_wr ();

  assign dbuf_valid    = dbuf_wr.valid;
  assign dbuf_wr.ready = dbuf_ready;
  assign dbuf_tid      = dbuf_wr.tid;
  assign dbuf_beat     = dbuf_wr.beat;
  assign dbuf_data     = dbuf_wr.data;
  assign dbuf_poison   = dbuf_wr.poison;
  assign dbuf_kind     = dbuf_wr.kind;

  hk_mem_rd u_rd (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd0_valid   (rd0_valid),
      .rd0_tid     (rd0_tid),
      .rd0_line    (rd0_line),
      .rd1_valid   (rd1_valid),
      .rd1_tid     (rd1_tid),
      .rd1_line    (rd1_line),
      .drop_valid  (drop_valid),
      .drop_tid    (drop_tid),
      .trk_line    (trk_line),
      .rd_done     (rd_done),
      .rd_done_tid (rd_done_tid),
      .rd_poison   (rd_poison),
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
      .rvalid      (rvalid),
      .rready      (rready),
      .rid         (rid),
      .rdata       (rdata),
      .rresp       (rresp),
      .rlast       (rlast),
      .ruser       (ruser)
  );
endmodule
