// ============================================================================
// hk_ingress_chk.sv  Inbound link and buffer assertions
// ============================================================================

module hk_ingress_chk
  import hk_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input chan_e                  in_ch,
    input logic      [NUM_CH-1:0] in_crd_rtn,
    input logic                   init_done,
    input logic                   req_push,
    input logic                   req_pop,
    input logic                   req_empty,
    input logic                   req_full,
    input logic                   dat_push,
    input logic                   dat_pop,
    input logic                   dat_empty,
    input logic                   dat_full,
    input logic                   req_valid,
    input logic                   req_ready,
    input flit_hdr_t              req_hdr,
    input opnd_t                  req_opnd,
    input logic                   req_bad,
    input logic                   dbuf_wr_valid,
    input logic                   dbuf_wr_ready,
    input tid_t                   dbuf_wr_tid,
    input logic                   dbuf_wr_beat
);

  // ---- Sender credit model -------------------------------------------------
  // Credits the sender holds: returned pulses minus flits sent, per channel.
  localparam int DEPTH[NUM_CH] = '{IN_REQ_DEPTH, IN_RSP_DEPTH, IN_DAT_DEPTH, 0};

  logic [CRD_W-1:0] sender_crd_q[NUM_CH];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) sender_crd_q[ch] <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        sender_crd_q[ch] <= sender_crd_q[ch] + CRD_W'(in_crd_rtn[ch])
                          - CRD_W'(in_valid && (in_ch == chan_e'(ch)));
      end
    end
  end

  // ---- Link ----------------------------------------------------------------
  a_in_ch_legal :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> (in_ch != CH_SNP))
  else $error("ingress: flit on channel %0d", in_ch);

  a_in_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && (in_ch != CH_SNP) |-> (sender_crd_q[in_ch] != '0))
  else $error("ingress: flit on channel %0d without a credit", in_ch);

  a_req_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && (in_ch == CH_REQ) |-> !req_full)
  else $error("ingress: request flit with the buffer full");

  a_dat_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && (in_ch == CH_DAT) |-> !dat_full)
  else $error("ingress: data flit with the buffer full");

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_crd
    a_crd_bound :
    assert property (@(posedge clk) disable iff (!rst_n) sender_crd_q[ch] <= CRD_W'(DEPTH[ch]))
    else $error("ingress: channel %0d returned more than its depth", ch);
  end

  a_crd_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> (in_crd_rtn == '0))
  else $error("ingress: credit returned before initialization");

  a_crd_no_snp :
  assert property (@(posedge clk) disable iff (!rst_n) !in_crd_rtn[CH_SNP])
  else $error("ingress: credit returned on the snoop channel");

  // ---- Buffers -------------------------------------------------------------
  a_req_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) req_push |-> !req_full);

  a_req_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) req_pop |-> !req_empty);

  a_dat_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) dat_push |-> !dat_full);

  a_dat_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) dat_pop |-> !dat_empty);

  // ---- Handshakes ----------------------------------------------------------
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req_hdr
  ) && $stable(
      req_opnd
  ) && $stable(
      req_bad
  ))
  else $error("ingress: request changed while stalled");

  // The write may be withdrawn if its tracker stops expecting data, but it
  // never switches to another beat while stalled.
  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      dbuf_wr_valid && !dbuf_wr_ready ##1 dbuf_wr_valid
      |-> $stable(
      dbuf_wr_tid
  ) && $stable(
      dbuf_wr_beat
  ))
  else $error("ingress: data buffer write changed while stalled");

endmodule
