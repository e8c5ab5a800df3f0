// ============================================================================
// hk_mem_wbuf_view.sv  Write buffer as its posted-write reader sees it
// ============================================================================

// The posted tracker index is read only through a one-hot mask qualified by
// wr_posted, so the index alone is not compared while wr_posted is low.
module hk_mem_wbuf_view
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---- Write commands -------------------------------------------------------
    input  logic        wr_valid,
    output logic        wr_ready,
    input  tid_t        wr_tid,
    input  line_t       wr_line,
    input  qos_t        trk_qos     [NUM_TRK],
    output tid_mask_t   posted_mask,
    output logic        wr_err_event,
    output line_t       wr_err_line,
    output logic [15:0] wb_pending,
    output logic [15:0] wb_retire,

    // ---- Data buffer ------------------------------------------------------------
    output logic  dbuf_valid,
    output tid_t  dbuf_tid,
    output logic  dbuf_beat,
    input  logic  dbuf_ready,
    input  logic  dbuf_rvalid,
    input  beat_t dbuf_rdata,
    input  logic  dbuf_rpoison,

    // ---- Read-side lookups ----------------------------------------------------
    input  line_t probe_line,
    output logic  probe_hit,
    input  line_t head_line,
    output logic  head_hit,
    output logic  head_filled,
    output logic  head_poison,
    input  logic  bypass_start,
    output logic  bypass_ok,
    input  logic  bypass_hold,
    output beat_t bypass_rdata[BEATS],

    // ---- AXI write address, data and response ----------------------------------
    output logic        awvalid,
    input  logic        awready,
    output logic  [3:0] awid,
    output addr_t       awaddr,
    output qos_t        awqos,
    output logic        wvalid,
    input  logic        wready,
    output beat_t       wdata,
    output logic        wlast,
    output logic        wuser,
    input  logic        bvalid,
    input  logic        b_allow,
    output logic        bready,
    input  logic  [3:0] bid,
    input  logic  [1:0] bresp
);

  logic wr_posted;
  tid_t wr_posted_tid;

  hk_dbuf_rd_if dbuf_rd ();

  assign dbuf_valid          = dbuf_rd.valid;
  assign dbuf_tid            = dbuf_rd.tid;
  assign dbuf_beat           = dbuf_rd.beat;
  assign dbuf_rd.ready       = dbuf_ready;
  assign dbuf_rd.rvalid      = dbuf_rvalid;
  assign dbuf_rd.rdata       = dbuf_rdata;
  assign dbuf_rd.rpoison     = dbuf_rpoison;

  assign posted_mask = wr_posted ? tid_mask_t'(1) << wr_posted_tid : '0;

  hk_mem_wbuf u_wbuf (.*);
endmodule
