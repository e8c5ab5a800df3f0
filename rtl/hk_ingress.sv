// ============================================================================
// hk_ingress.sv  Inbound link buffers, credits and routing
// ============================================================================

module hk_ingress
  import hk_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  slice_t                        slice_id,
    input  logic                          init_done,
    input  logic                          in_valid,
    input  chan_e                         in_ch,
    input  logic             [ HDR_W-1:0] in_hdr,
    input  beat_t                         in_data,
    output logic             [NUM_CH-1:0] in_crd_rtn,
           hk_req_if.src                  req,
           hk_evt_if.src                  evt,
           hk_dbuf_wr_if.src              dbuf_wr
);

  localparam int REQ_W = 1 + OPND_W + HDR_W;
  localparam int DAT_W = 1 + DATA_W + HDR_W;

  flit_hdr_t in_flit;

  assign in_flit = flit_hdr_t'(in_hdr);

  // ---- Header checks -------------------------------------------------------
  logic req_opcode_ok;
  logic rsp_opcode_ok;
  logic dat_opcode_ok;
  logic req_bad;

  always_comb begin
    req_opcode_ok = in_flit.opcode inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_CLEAN_UNIQUE,
                                           OP_WRITE_BACK, OP_EVICT, OP_ATOMIC};
    rsp_opcode_ok = in_flit.opcode inside {OP_SNP_RESP, OP_FWD_ACK, OP_COMP_ACK};
    dat_opcode_ok = in_flit.opcode inside {OP_SNP_RESP_DATA, OP_FWD_ACK_DATA, OP_WRITE_DATA};
    req_bad = !req_opcode_ok || (line_slice(addr_line(in_flit.addr)) != slice_id);
  end

  // ---- Request buffer ------------------------------------------------------
  logic             req_push;
  logic             req_pop;
  logic             req_empty;
  logic             req_full;
  logic [REQ_W-1:0] req_head;

  assign req_push = in_valid && (in_ch == CH_REQ) && !req_full;
  assign req_pop  = req.valid && req.ready;

  hk_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(IN_REQ_DEPTH)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (req_push),
      .push_data({req_bad, in_data[OPND_W-1:0], in_hdr}),
      .pop      (req_pop),
      .head     (req_head),
      .empty    (req_empty),
      .full     (req_full)
  );

  assign req.valid = !req_empty;
  assign req.bad   = req_head[REQ_W-1];
  assign req.opnd  = req_head[HDR_W+:OPND_W];
  assign req.hdr   = flit_hdr_t'(req_head[HDR_W-1:0]);

  // ---- Response stage ------------------------------------------------------
  // The response port never stalls. One register is enough for this channel,
  // and each flit's credit returns the cycle after it arrives.
  logic      rsp_seen_q;
  logic      rsp_valid_q;
  flit_hdr_t rsp_hdr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_seen_q  <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_seen_q  <= in_valid && (in_ch == CH_RSP);
      rsp_valid_q <= in_valid && (in_ch == CH_RSP) && rsp_opcode_ok;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && (in_ch == CH_RSP)) rsp_hdr_q <= in_flit;
  end

  assign evt.rsp_valid = rsp_valid_q;
  assign evt.rsp_hdr   = rsp_hdr_q;

  // ---- Data buffer ---------------------------------------------------------
  logic                  dat_push;
  logic                  dat_pop;
  logic                  dat_empty;
  logic                  dat_full;
  logic      [DAT_W-1:0] dat_head;
  flit_hdr_t             dat_head_hdr;
  logic                  dat_head_keep;
  logic                  dat_write;

  assign dat_push = in_valid && (in_ch == CH_DAT) && !dat_full;

  hk_fifo #(
      .WIDTH(DAT_W),
      .DEPTH(IN_DAT_DEPTH)
  ) u_dat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (dat_push),
      .push_data({dat_opcode_ok, in_data, in_hdr}),
      .pop      (dat_pop),
      .head     (dat_head),
      .empty    (dat_empty),
      .full     (dat_full)
  );

  assign dat_head_hdr   = flit_hdr_t'(dat_head[HDR_W-1:0]);
  assign dat_head_keep  = dat_head[DAT_W-1];

  // Beats for a tracker that expects no data are dropped at the head.
  assign dat_write      = !dat_empty && dat_head_keep && evt.dat_ok[dat_head_hdr.htid];
  assign dat_pop        = !dat_empty && (!dat_write || dbuf_wr.ready);

  assign dbuf_wr.valid  = dat_write;
  assign dbuf_wr.tid    = dat_head_hdr.htid;
  assign dbuf_wr.beat   = dat_head_hdr.beat;
  assign dbuf_wr.data   = dat_head[HDR_W+:DATA_W];
  assign dbuf_wr.poison = dat_head_hdr.poison;
  assign dbuf_wr.kind   = DW_AGENT;

  assign evt.dat_valid  = dat_write && dbuf_wr.ready;
  assign evt.dat_hdr    = dat_head_hdr;

  // ---- Credit return -------------------------------------------------------
  // Each channel starts owing its full depth. Nothing is returned until the
  // filter is initialized, then at most one credit per cycle.
  localparam int NUM_IN_CH = 3;
  localparam logic [CRD_W-1:0] CRD_DEPTH[NUM_IN_CH] = '{
      CRD_W'(IN_REQ_DEPTH),
      CRD_W'(IN_RSP_DEPTH),
      CRD_W'(IN_DAT_DEPTH)
  };

  logic [NUM_IN_CH-1:0] freed;
  logic [NUM_IN_CH-1:0] give;
  logic [NUM_IN_CH-1:0] crd_rtn_q;
  logic [    CRD_W-1:0] crd_owed_q[NUM_IN_CH];

  assign freed[CH_REQ] = req_pop;
  assign freed[CH_RSP] = rsp_seen_q;
  assign freed[CH_DAT] = dat_pop;

  for (genvar ch = 0; ch < NUM_IN_CH; ch++) begin : g_crd
    assign give[ch] = init_done && ((crd_owed_q[ch] != '0) || freed[ch]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        crd_owed_q[ch] <= CRD_DEPTH[ch];
        crd_rtn_q[ch]  <= 1'b0;
      end else begin
        crd_owed_q[ch] <= crd_owed_q[ch] + CRD_W'(freed[ch]) - CRD_W'(give[ch]);
        crd_rtn_q[ch]  <= give[ch];
      end
    end
  end

  assign in_crd_rtn = {1'b0, crd_rtn_q};

endmodule
