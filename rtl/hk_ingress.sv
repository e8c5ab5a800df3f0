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
           hk_dbuf_wr_if.src              dbuf_wr,
           hk_qos_if.map_rd               qos,
           hk_err_if.src                  err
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
    rsp_opcode_ok = in_flit.opcode inside {OP_SNP_RESP, OP_FWD_ACK, OP_COMP_ACK, OP_STASH_ACK};
    dat_opcode_ok = in_flit.opcode inside {OP_SNP_RESP_DATA, OP_FWD_ACK_DATA, OP_WRITE_DATA};
    req_bad = !req_opcode_ok || (line_slice(addr_line(in_flit.addr)) != slice_id);
  end

  // ---- Error reports -------------------------------------------------------
  // Bad opcodes on any channel, wrong slice bits on requests, and poisoned
  // agent data, one record per data message on its beat 0.
  logic     opcode_bad;
  logic     slice_bad;
  logic     poison_in;
  logic     err_q;
  err_rec_t err_rec_q;

  always_comb begin
    unique case (in_ch)
      CH_REQ:  opcode_bad = !req_opcode_ok;
      CH_RSP:  opcode_bad = !rsp_opcode_ok;
      CH_DAT:  opcode_bad = !dat_opcode_ok;
      default: opcode_bad = 1'b1;
    endcase
  end

  assign slice_bad = (in_ch == CH_REQ) && (line_slice(addr_line(in_flit.addr)) != slice_id);
  assign poison_in = (in_ch == CH_DAT) && in_flit.poison && !in_flit.beat;

  always_ff @(posedge clk) begin
    if (!rst_n) err_q <= 1'b0;
    else err_q <= in_valid && (opcode_bad || slice_bad || poison_in);
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      err_rec_q           <= '0;
      err_rec_q.cls       <= (opcode_bad || slice_bad) ? ERR_PROTO : ERR_POISON;
      err_rec_q.detail    <= (slice_bad && !opcode_bad) ? PE_SLICE : PE_OPCODE;
      err_rec_q.line      <= addr_line(in_flit.addr);
      err_rec_q.src_valid <= 1'b1;
      err_rec_q.src       <= ERR_SRC_W'(in_flit.src);
    end
  end

  assign err.valid = err_q;
  assign err.rec   = err_rec_q;

  // ---- Request buffer ------------------------------------------------------
  // The head request sits in its own register, loaded from the FIFO or, when
  // the FIFO is empty, straight from the link. The tracker CAM then starts at
  // a flop rather than at the FIFO's read select, with no added latency.
  logic             req_push;
  logic             req_pop;
  logic             req_empty;
  logic             req_full;
  logic             fifo_push;
  logic             fifo_pop;
  logic             fifo_empty;
  logic [REQ_W-1:0] fifo_head;
  logic [REQ_W-1:0] push_word;
  logic             head_valid_q;
  logic [REQ_W-1:0] head_q;
  logic             head_free;

  assign req_push  = in_valid && (in_ch == CH_REQ) && !req_full;
  assign req_pop   = req.valid && req.ready;
  assign push_word = {req_bad, in_data[OPND_W-1:0], in_hdr};
  assign head_free = !head_valid_q || req_pop;
  assign fifo_pop  = head_free && !fifo_empty;
  assign fifo_push = req_push && !(head_free && fifo_empty);

  hk_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(IN_REQ_DEPTH)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fifo_push),
      .push_data(push_word),
      .pop      (fifo_pop),
      .head     (fifo_head),
      .empty    (fifo_empty),
      .full     (req_full)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) head_valid_q <= 1'b0;
    else if (head_free) head_valid_q <= !fifo_empty || req_push;
  end

  // A credited request keeps the class of the grant it spends. Any other
  // takes the class that the map gives its QoS value as it enters the head
  // register, so the trackers see the class from a flop.
  logic      [REQ_W-1:0] head_d;
  flit_hdr_t             head_hdr;

  always_comb begin
    head_d   = fifo_empty ? push_word : fifo_head;
    head_hdr = flit_hdr_t'(head_d[HDR_W-1:0]);
    if (!head_hdr.credit) head_hdr.cls = qos.map[head_hdr.qos];
    head_d[HDR_W-1:0] = head_hdr;
  end

  always_ff @(posedge clk) begin
    if (head_free) head_q <= head_d;
  end

  assign req_empty = !head_valid_q;
  assign req.valid = !req_empty;
  assign req.bad   = head_q[REQ_W-1];
  assign req.opnd  = head_q[HDR_W+:OPND_W];
  assign req.hdr   = flit_hdr_t'(head_q[HDR_W-1:0]);

  // ---- Response stage ------------------------------------------------------
  // The response port never stalls. One register is enough for this channel,
  // and each flit's credit returns the cycle after it arrives.
  logic      rsp_seen_q;
  logic      rsp_valid_q;
  flit_hdr_t rsp_hdr_q;
  tid_mask_t rsp_hot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_seen_q  <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_seen_q  <= in_valid && (in_ch == CH_RSP);
      rsp_valid_q <= in_valid && (in_ch == CH_RSP) && rsp_opcode_ok;
    end
  end

  // The tracker index is also kept one-hot, for the sender check's selects
  always_ff @(posedge clk) begin
    if (in_valid && (in_ch == CH_RSP)) begin
      rsp_hdr_q <= in_flit;
      rsp_hot_q <= tid_mask_t'(1) << in_flit.htid;
    end
  end

  assign evt.rsp_valid = rsp_valid_q;
  assign evt.rsp_hdr   = rsp_hdr_q;
  assign evt.rsp_hot   = rsp_hot_q;

  // ---- Data buffer ---------------------------------------------------------
  // Beats with a data opcode pass through a two-entry stage in front of
  // hk_dbuf, so a buffer slot and its credit are freed whatever the data
  // buffer's arbitration does. hk_race judges each beat as it enters the
  // stage, and its verdict travels with it: a beat that no tracker expects
  // from its sender leaves the stage without a write. hk_race may hold beats
  // in the buffer while it reports a drop.
  localparam int STAGE_W = 1 + DATA_W + HDR_W;

  logic                    dat_push;
  logic                    dat_pop;
  logic                    dat_empty;
  logic                    dat_full;
  logic      [  DAT_W-1:0] dat_head;
  flit_hdr_t               dat_head_hdr;
  logic                    dat_head_keep;
  logic                    stage_push;
  logic                    stage_pop;
  logic                    stage_empty;
  logic                    stage_full;
  logic      [STAGE_W-1:0] stage_head;
  flit_hdr_t               stage_hdr;
  logic                    stage_keep;
  logic                    stage_write;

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

  assign dat_head_hdr    = flit_hdr_t'(dat_head[HDR_W-1:0]);
  assign dat_head_keep   = dat_head[DAT_W-1];
  assign dat_pop         = !dat_empty && (!dat_head_keep || (!stage_full && !evt.dat_hold));
  assign stage_push      = dat_pop && dat_head_keep;
  assign evt.probe_valid = stage_push;
  assign evt.probe_hdr   = dat_head_hdr;

  hk_fifo #(
      .WIDTH(STAGE_W),
      .DEPTH(2)
  ) u_dat_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (stage_push),
      .push_data({evt.dat_keep, dat_head[DATA_W+HDR_W-1:0]}),
      .pop      (stage_pop),
      .head     (stage_head),
      .empty    (stage_empty),
      .full     (stage_full)
  );

  assign stage_hdr      = flit_hdr_t'(stage_head[HDR_W-1:0]);
  assign stage_keep     = stage_head[STAGE_W-1];
  assign stage_write    = dbuf_wr.valid && dbuf_wr.ready;
  assign stage_pop      = stage_write || (!stage_empty && !stage_keep);

  assign dbuf_wr.valid  = !stage_empty && stage_keep;
  assign dbuf_wr.tid    = stage_hdr.htid;
  assign dbuf_wr.beat   = stage_hdr.beat;
  assign dbuf_wr.data   = stage_head[HDR_W+:DATA_W];
  assign dbuf_wr.poison = stage_hdr.poison;
  assign dbuf_wr.kind   = DW_AGENT;

  // The beat event leaves a cycle after the write, which keeps the write
  // arbitration of hk_dbuf off the ack counters. Nothing reads the line
  // before hk_race has seen the event.
  logic      dat_evt_q;
  flit_hdr_t dat_evt_hdr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) dat_evt_q <= 1'b0;
    else dat_evt_q <= stage_write;
  end

  always_ff @(posedge clk) begin
    if (stage_write) dat_evt_hdr_q <= stage_hdr;
  end

  assign evt.dat_valid = dat_evt_q;
  assign evt.dat_hdr   = dat_evt_hdr_q;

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

  // A freed flit only selects between precomputed counts, so the late pop
  // decision does not pass through the counter arithmetic.
  for (genvar ch = 0; ch < NUM_IN_CH; ch++) begin : g_crd
    logic             owed_any;
    logic [CRD_W-1:0] owed_kept;
    logic [CRD_W-1:0] owed_freed;

    assign owed_any   = crd_owed_q[ch] != '0;
    assign give[ch]   = init_done && (owed_any || freed[ch]);
    assign owed_kept  = (init_done && owed_any) ? crd_owed_q[ch] - CRD_W'(1) : crd_owed_q[ch];
    assign owed_freed = init_done ? crd_owed_q[ch] : crd_owed_q[ch] + CRD_W'(1);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        crd_owed_q[ch] <= CRD_DEPTH[ch];
        crd_rtn_q[ch]  <= 1'b0;
      end else begin
        crd_owed_q[ch] <= freed[ch] ? owed_freed : owed_kept;
        crd_rtn_q[ch]  <= give[ch];
      end
    end
  end

  assign in_crd_rtn = {1'b0, crd_rtn_q};

endmodule
