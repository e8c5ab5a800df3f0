// ============================================================================
// hk_egress.sv  Outbound link arbitration and credits
// ============================================================================

module hk_egress
  import hk_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
           hk_msg_if.dst                  rsp_race,
           hk_msg_if.dst                  rsp_retry,
           hk_msg_if.dst                  snp,
           hk_msg_if.dst                  dat_race,
           hk_msg_if.dst                  dat_atom,
           hk_dbuf_rd_if.src              dbuf_rd,
    output logic                          out_valid,
    output chan_e                         out_ch,
    output logic             [ HDR_W-1:0] out_hdr,
    output beat_t                         out_data,
    input  logic             [NUM_CH-1:0] out_crd_rtn
);

  // ---- Outbound credits ----------------------------------------------------
  localparam int NUM_OUT_CH = 3;
  localparam int OUT_RSP = 0;
  localparam int OUT_SNP = 1;
  localparam int OUT_DAT = 2;
  localparam chan_e OUT_CODE[NUM_OUT_CH] = '{CH_RSP, CH_SNP, CH_DAT};

  logic [NUM_OUT_CH-1:0] sent;
  logic [NUM_OUT_CH-1:0] crd_ok;
  logic [     CRD_W-1:0] crd_q          [NUM_OUT_CH];
  logic                  unused_req_crd;

  // Returns pass as many registers as rst_n does on its way to this unit, so
  // a return made in the first cycle after rst_n rises reaches the counters
  // in their first cycle out of reset. Resetting the counters from the port
  // instead would give the rst_n input loads beside the block-edge register.
  // The delay needs no reset, because the counters stay in reset until it
  // has been refilled from the port.
  localparam int CRD_DELAY = 2;

  logic [NUM_CH-1:0] crd_rtn_q   [CRD_DELAY];
  logic [NUM_CH-1:0] crd_rtn_late;

  always_ff @(posedge clk) begin
    crd_rtn_q[0] <= out_crd_rtn;
    for (int i = 1; i < CRD_DELAY; i++) crd_rtn_q[i] <= crd_rtn_q[i-1];
  end

  assign crd_rtn_late = crd_rtn_q[CRD_DELAY-1];

  for (genvar k = 0; k < NUM_OUT_CH; k++) begin : g_crd
    always_ff @(posedge clk) begin
      if (!rst_n) crd_q[k] <= '0;
      else crd_q[k] <= crd_q[k] + CRD_W'(crd_rtn_late[OUT_CODE[k]]) - CRD_W'(sent[k]);
    end

    assign crd_ok[k] = (crd_q[k] != '0);
  end

  assign unused_req_crd = crd_rtn_late[CH_REQ];

  // ---- Data message queue --------------------------------------------------
  // CompData and StashData headers wait here while their two beats are read
  // from the data buffer. Two entries keep ready a registered signal at full rate. The head
  // is a register of its own, so the buffer read starts at a flop.
  logic      race_empty;
  logic      race_full;
  logic      race_pop;
  logic      race_push;
  flit_hdr_t race_head;
  logic      head_valid_q;
  logic      back_valid_q;
  flit_hdr_t back_hdr_q;

  assign race_full      = head_valid_q && back_valid_q;
  assign race_empty     = !head_valid_q;
  assign race_push      = dat_race.valid && !race_full;
  assign dat_race.ready = !race_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      back_valid_q <= 1'b0;
    end else begin
      if (!head_valid_q || race_pop) begin
        head_valid_q <= back_valid_q || race_push;
        back_valid_q <= back_valid_q && race_push;
      end else if (race_push) begin
        back_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!head_valid_q || race_pop) begin
      race_head <= back_valid_q ? back_hdr_q : dat_race.hdr;
      if (back_valid_q && race_push) back_hdr_q <= dat_race.hdr;
    end else if (race_push) begin
      back_hdr_q <= dat_race.hdr;
    end
  end

  // ---- Beat issue ----------------------------------------------------------
  // Every issued beat holds a staging slot from its read until it leaves,
  // because read data cannot be stalled. Four slots cover the loop from a flit
  // leaving to the next beat landing in its slot.
  localparam int STAGE_DEPTH = 4;
  localparam int RES_W = $clog2(STAGE_DEPTH + 1);
  localparam logic [RES_W-1:0] RES_FULL = RES_W'(STAGE_DEPTH);

  logic      [RES_W-1:0] reserved_q;
  logic                  beat_q;
  logic                  race_lock_q;
  logic                  prefer_atom_q;
  logic                  slot_free;
  logic                  race_pending;
  logic                  race_first;
  logic                  read_take;
  logic                  atom_take;
  logic                  issue;
  flit_hdr_t             issue_hdr;

  assign slot_free      = (reserved_q != RES_FULL);
  assign race_pending   = !race_empty;

  // A message that has presented a read keeps the port until both beats are
  // taken. This holds the request stable while the buffer is busy.
  assign race_first     = race_pending && (race_lock_q || !prefer_atom_q);

  assign dbuf_rd.valid  = slot_free && race_pending && (race_first || !dat_atom.valid);
  assign dbuf_rd.tid    = race_head.htid;
  assign dbuf_rd.beat   = beat_q;
  assign dat_atom.ready = slot_free && !race_first;

  assign read_take      = dbuf_rd.valid && dbuf_rd.ready;
  assign atom_take      = dat_atom.valid && dat_atom.ready;
  assign race_pop       = read_take && beat_q;
  assign issue          = read_take || atom_take;

  always_comb begin
    if (atom_take) begin
      issue_hdr      = dat_atom.hdr;
      issue_hdr.beat = 1'b0;
    end else begin
      issue_hdr      = race_head;
      issue_hdr.beat = beat_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q        <= 1'b0;
      race_lock_q   <= 1'b0;
      prefer_atom_q <= 1'b0;
    end else begin
      if (read_take) beat_q <= !beat_q;
      race_lock_q <= (race_lock_q || dbuf_rd.valid) && !race_pop;
      if (race_pop) prefer_atom_q <= 1'b1;
      else if (atom_take) prefer_atom_q <= 1'b0;
    end
  end

  // ---- Read return alignment -----------------------------------------------
  logic      ret_valid_q[DBUF_RD_LAT];
  logic      ret_atom_q [DBUF_RD_LAT];
  flit_hdr_t ret_hdr_q  [DBUF_RD_LAT];
  word_t     ret_word_q [DBUF_RD_LAT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < DBUF_RD_LAT; i++) ret_valid_q[i] <= 1'b0;
    end else begin
      ret_valid_q[0] <= issue;
      for (int i = 1; i < DBUF_RD_LAT; i++) ret_valid_q[i] <= ret_valid_q[i-1];
    end
  end

  always_ff @(posedge clk) begin
    ret_atom_q[0] <= atom_take;
    ret_hdr_q[0]  <= issue_hdr;
    ret_word_q[0] <= dat_atom.data;
    for (int i = 1; i < DBUF_RD_LAT; i++) begin
      ret_atom_q[i] <= ret_atom_q[i-1];
      ret_hdr_q[i]  <= ret_hdr_q[i-1];
      ret_word_q[i] <= ret_word_q[i-1];
    end
  end

  // ---- Staging buffer ------------------------------------------------------
  localparam int STAGE_W = 2 + DATA_W + HDR_W;

  logic                    land_valid;
  logic                    land_atom;
  flit_hdr_t               land_hdr;
  beat_t                   land_data;
  logic                    stage_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the checker reads this flag. The slot count keeps the FIFO from
  // overflowing.
  logic                    stage_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [STAGE_W-1:0] stage_head;
  flit_hdr_t               stage_hdr;
  beat_t                   stage_data;
  logic                    stage_done_race;
  logic                    stage_done_atom;

  assign land_valid = ret_valid_q[DBUF_RD_LAT-1];
  assign land_atom  = ret_atom_q[DBUF_RD_LAT-1];

  always_comb begin
    land_hdr = ret_hdr_q[DBUF_RD_LAT-1];
    if (dbuf_rd.rvalid) begin
      land_data       = dbuf_rd.rdata;
      land_hdr.poison = land_hdr.poison || dbuf_rd.rpoison;
    end else begin
      land_data = beat_t'(ret_word_q[DBUF_RD_LAT-1]);
    end
  end

  hk_fifo #(
      .WIDTH(STAGE_W),
      .DEPTH(STAGE_DEPTH)
  ) u_stage_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (land_valid),
      .push_data({land_atom, !land_atom && land_hdr.beat, land_data, land_hdr}),
      .pop      (sent[OUT_DAT]),
      .head     (stage_head),
      .empty    (stage_empty),
      .full     (stage_full)
  );

  assign stage_hdr       = flit_hdr_t'(stage_head[HDR_W-1:0]);
  assign stage_data      = stage_head[HDR_W+:DATA_W];
  assign stage_done_race = stage_head[STAGE_W-2];
  assign stage_done_atom = stage_head[STAGE_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) reserved_q <= '0;
    else reserved_q <= reserved_q + RES_W'(issue) - RES_W'(sent[OUT_DAT]);
  end

  // ---- Link arbitration ----------------------------------------------------
  // Responses, then snoops, then data, each only with a credit.
  logic rr_retry_q;
  logic rsp_any;
  logic take_race;
  logic take_retry;

  assign rsp_any         = rsp_race.valid || rsp_retry.valid;
  assign sent[OUT_RSP]   = rsp_any && crd_ok[OUT_RSP];
  assign sent[OUT_SNP]   = !sent[OUT_RSP] && snp.valid && crd_ok[OUT_SNP];
  assign sent[OUT_DAT]   = !sent[OUT_RSP] && !sent[OUT_SNP] && !stage_empty && crd_ok[OUT_DAT];

  assign take_retry      = sent[OUT_RSP] && rsp_retry.valid && (rr_retry_q || !rsp_race.valid);
  assign take_race       = sent[OUT_RSP] && !take_retry;

  assign rsp_race.ready  = take_race;
  assign rsp_retry.ready = take_retry;
  assign snp.ready       = sent[OUT_SNP];

  always_ff @(posedge clk) begin
    if (!rst_n) rr_retry_q <= 1'b0;
    else if (sent[OUT_RSP]) rr_retry_q <= take_race;
  end

  // ---- Output registers ----------------------------------------------------
  logic      out_valid_q;
  chan_e     out_ch_q;
  flit_hdr_t out_hdr_q;
  beat_t     out_data_q;
  logic      race_done_q;
  logic      atom_done_q;
  tid_t      done_tid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      race_done_q <= 1'b0;
      atom_done_q <= 1'b0;
      done_tid_q  <= '0;
    end else begin
      out_valid_q <= |sent;
      race_done_q <= sent[OUT_DAT] && stage_done_race;
      atom_done_q <= sent[OUT_DAT] && stage_done_atom;
      if (sent[OUT_DAT]) done_tid_q <= stage_hdr.htid;
    end
  end

  always_ff @(posedge clk) begin
    out_ch_q   <= CH_REQ;
    out_hdr_q  <= '0;
    out_data_q <= '0;
    if (take_race) begin
      out_ch_q  <= CH_RSP;
      out_hdr_q <= rsp_race.hdr;
    end else if (take_retry) begin
      out_ch_q  <= CH_RSP;
      out_hdr_q <= rsp_retry.hdr;
    end else if (sent[OUT_SNP]) begin
      out_ch_q  <= CH_SNP;
      out_hdr_q <= snp.hdr;
    end else if (sent[OUT_DAT]) begin
      out_ch_q   <= CH_DAT;
      out_hdr_q  <= stage_hdr;
      out_data_q <= stage_data;
    end
  end

  assign out_valid          = out_valid_q;
  assign out_ch             = out_ch_q;
  assign out_hdr            = out_hdr_q;
  assign out_data           = out_data_q;

  assign dat_race.done      = race_done_q;
  assign dat_race.done_tid  = done_tid_q;
  assign dat_atom.done      = atom_done_q;
  assign dat_atom.done_tid  = done_tid_q;
  assign rsp_race.done      = 1'b0;
  assign rsp_race.done_tid  = '0;
  assign rsp_retry.done     = 1'b0;
  assign rsp_retry.done_tid = '0;
  assign snp.done           = 1'b0;
  assign snp.done_tid       = '0;

endmodule
