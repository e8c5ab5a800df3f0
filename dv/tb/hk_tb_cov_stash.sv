// ============================================================================
// hk_tb_cov_stash.sv  Cover points of I/O stashing at the ports
// ============================================================================

module hk_tb_cov_stash
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---- I/O slave --------------------------------------------------------------
    input logic             io_awvalid,
    input logic             io_awready,
    input addr_t            io_awaddr,
    input logic       [7:0] io_awlen,
    input logic       [2:0] io_awsize,
    input stash_req_t       io_awuser,

    // ---- Links ----------------------------------------------------------------------
    input logic             lnk_in_valid,
    input chan_e            lnk_in_ch,
    input logic [HDR_W-1:0] lnk_in_hdr,
    input logic             lnk_out_valid,
    input chan_e            lnk_out_ch,
    input logic [HDR_W-1:0] lnk_out_hdr,

    // ---- Registers ------------------------------------------------------------------
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic        apb_pready
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam logic [11:0] STASH_CTRL_ADDR = 12'h050;

  flit_hdr_t in_hdr;
  flit_hdr_t out_hdr;
  logic      aw_stash;
  logic      aw_full;
  logic      stash_data;
  logic      stash_ack;

  assign in_hdr     = flit_hdr_t'(lnk_in_hdr);
  assign out_hdr    = flit_hdr_t'(lnk_out_hdr);
  assign aw_stash   = io_awvalid && io_awready && io_awuser.valid;
  assign aw_full    = io_awlen == 8'd1 && io_awsize == 3'd5 && io_awaddr[LINE_OFS_W-1:0] == '0;
  assign stash_data = lnk_out_valid && lnk_out_ch == CH_DAT && out_hdr.opcode == OP_STASH_DATA
      && out_hdr.beat == 1'b0;
  assign stash_ack  = lnk_in_valid && lnk_in_ch == CH_RSP && in_hdr.opcode == OP_STASH_ACK;

  // ---- Requests ------------------------------------------------------------------
  c_stash_full_write :
  cover property (aw_stash && aw_full);
  c_stash_partial_write :
  cover property (aw_stash && !aw_full);
  c_stash_enable_write :
  cover property (apb_psel && apb_penable && apb_pready && apb_pwrite
                  && apb_paddr == STASH_CTRL_ADDR && apb_pwdata[0]);

  // ---- Delivery and answers ----------------------------------------------------------
  c_stash_data :
  cover property (stash_data);
  c_stash_accepted :
  cover property (stash_ack && in_hdr.state == ST_E);
  c_stash_declined :
  cover property (stash_ack && in_hdr.state == ST_I);

  if (LP64) begin : g_high
    c_stash_high_target :
    cover property (stash_data && out_hdr.dst[AGENT_W-1]);
  end

endmodule

bind hk_top hk_tb_cov_stash u_tb_cov_stash (.*);
