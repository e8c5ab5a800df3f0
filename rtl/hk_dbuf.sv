// ============================================================================
// hk_dbuf.sv  Tracker line data buffer
// ============================================================================

module hk_dbuf
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic open_valid,
    input tid_t open_tid,
    hk_dbuf_wr_if.dst wr_in,
    hk_dbuf_wr_if.dst wr_mem,
    hk_dbuf_wr_if.dst wr_atom,
    hk_dbuf_wr_if.dst wr_io,
    hk_dbuf_rd_if.dst rd_out,
    hk_dbuf_rd_if.dst rd_mem,
    hk_dbuf_rd_if.dst rd_atom,
    hk_dbuf_rd_if.dst rd_io
);

  // ---- Geometry -------------------------------------------------------------
  // Bank = {beat, tid[0]}, row = tid[5:1].
  localparam int NUM_WR = 4;
  localparam int NUM_RD = 4;
  localparam int NUM_PORTS = NUM_WR + NUM_RD;
  localparam int NUM_BANKS = 4;
  localparam int BANK_SEL_W = 2;
  localparam int ROW_SEL_W = TID_W - 1;
  localparam int BANK_ROWS = NUM_TRK / 2;

  typedef logic [NUM_PORTS-1:0] port_mask_t;
  typedef logic [BANK_SEL_W-1:0] bank_t;
  typedef logic [ROW_SEL_W-1:0] row_t;

  // ---- Port requests --------------------------------------------------------
  // Ports 0 to 3 write (agent, memory, atomic, I/O), 4 to 7 read (egress,
  // memory, atomic, I/O).
  port_mask_t req_valid;
  port_mask_t req_ready;
  tid_t       req_tid   [NUM_PORTS];
  logic       req_beat  [NUM_PORTS];
  bank_t      req_bank  [NUM_PORTS];
  beat_t      wr_data   [   NUM_WR];
  logic       wr_poison [   NUM_WR];
  dw_kind_e   wr_kind   [   NUM_WR];
  logic       wr_effect [   NUM_WR];

  assign req_valid[0] = wr_in.valid;
  assign req_tid[0]   = wr_in.tid;
  assign req_beat[0]  = wr_in.beat;
  assign wr_data[0]   = wr_in.data;
  assign wr_poison[0] = wr_in.poison;
  assign wr_kind[0]   = wr_in.kind;
  assign wr_in.ready  = req_ready[0];

  assign req_valid[1] = wr_mem.valid;
  assign req_tid[1]   = wr_mem.tid;
  assign req_beat[1]  = wr_mem.beat;
  assign wr_data[1]   = wr_mem.data;
  assign wr_poison[1] = wr_mem.poison;
  assign wr_kind[1]   = wr_mem.kind;
  assign wr_mem.ready = req_ready[1];

  assign req_valid[2]  = wr_atom.valid;
  assign req_tid[2]    = wr_atom.tid;
  assign req_beat[2]   = wr_atom.beat;
  assign wr_data[2]    = wr_atom.data;
  assign wr_poison[2]  = wr_atom.poison;
  assign wr_kind[2]    = wr_atom.kind;
  assign wr_atom.ready = req_ready[2];

  assign req_valid[3] = wr_io.valid;
  assign req_tid[3]   = wr_io.tid;
  assign req_beat[3]  = wr_io.beat;
  assign wr_data[3]   = wr_io.data;
  assign wr_poison[3] = wr_io.poison;
  assign wr_kind[3]   = wr_io.kind;
  assign wr_io.ready  = req_ready[3];

  assign req_valid[4] = rd_out.valid;
  assign req_tid[4]   = rd_out.tid;
  assign req_beat[4]  = rd_out.beat;
  assign rd_out.ready = req_ready[4];

  assign req_valid[5] = rd_mem.valid;
  assign req_tid[5]   = rd_mem.tid;
  assign req_beat[5]  = rd_mem.beat;
  assign rd_mem.ready = req_ready[5];

  assign req_valid[6]  = rd_atom.valid;
  assign req_tid[6]    = rd_atom.tid;
  assign req_beat[6]   = rd_atom.beat;
  assign rd_atom.ready = req_ready[6];

  assign req_valid[7] = rd_io.valid;
  assign req_tid[7]   = rd_io.tid;
  assign req_beat[7]  = rd_io.beat;
  assign rd_io.ready  = req_ready[7];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_bank_of
    assign req_bank[p] = {req_beat[p], req_tid[p][0]};
  end

  // ---- Per-beat poison and agent marks -----------------------------------------
  logic [NUM_TRK-1:0][BEATS-1:0] poison;
  logic [NUM_TRK-1:0][BEATS-1:0] agent_mark;

  // Memory data landing on a beat that agent data already filled is taken but
  // dropped, so the writer never has to know which beats the agent sent.
  for (genvar w = 0; w < NUM_WR; w++) begin : g_effect
    assign wr_effect[w] = !(wr_kind[w] == DW_MEM && agent_mark[req_tid[w]][req_beat[w]]);
  end

  // ---- Bank arbitration -----------------------------------------------------------
  // Each bank has a two-entry write skid, drained to the RAM on cycles the bank
  // is not read. A write is taken only while the skid has a free entry, which
  // is registered state, so no writer waits on a read in the same cycle.
  // Writers and readers are ordered by registered flags: agent data and
  // egress reads go first unless another port was refused on that bank in the
  // previous cycle. Those two grants therefore never wait on another port's
  // valid. A read goes ahead of the drain unless the skid is full, and never
  // waits for the drain twice in a row. The I/O ports come last, and a refused
  // I/O access holds back every port that was not refused itself.
  localparam int SKID = 2;

  typedef logic [NUM_RD-1:0] rd_mask_t;
  typedef logic [SKID-1:0] skid_mask_t;

  logic       [NUM_WR-1:0] wr_grant    [NUM_BANKS];
  rd_mask_t                rd_grant    [NUM_BANKS];
  rd_mask_t                rd_urgent   [NUM_BANKS];
  logic       [NUM_WR-1:0] wr_urgent   [NUM_BANKS];
  logic                    rd_waited   [NUM_BANKS];
  logic                    rd_go       [NUM_BANKS];
  logic                    drain       [NUM_BANKS];
  logic                    skid_load   [NUM_BANKS];
  skid_mask_t              skid_valid  [NUM_BANKS];
  logic                    skid_old    [NUM_BANKS];
  row_t                    skid_row    [NUM_BANKS] [SKID];
  beat_t                   skid_data   [NUM_BANKS] [SKID];
  logic                    skid_full   [NUM_BANKS];
  logic                    load_slot   [NUM_BANKS];
  logic                    drain_slot  [NUM_BANKS];
  row_t                    rd_pick_row [NUM_BANKS];
  row_t                    wr_pick_row [NUM_BANKS];
  beat_t                   wr_pick_data[NUM_BANKS];
  logic                    wr_pick_keep[NUM_BANKS];
  skid_mask_t              skid_keep   [NUM_BANKS];
  logic                    drain_keep  [NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_arb
    logic     [NUM_WR-1:0] wr_req;
    rd_mask_t              rd_req;
    logic                  rd_any;
    logic                  rd_ok;
    logic                  room;

    // Memory data over an agent beat still takes a skid entry, marked so that
    // it neither drains into the RAM nor forwards. This keeps the mark lookup
    // out of the grant.
    for (genvar w = 0; w < NUM_WR; w++) begin : g_wreq
      assign wr_req[w] = req_valid[w] && req_bank[w] == bank_t'(b);
    end
    for (genvar r = 0; r < NUM_RD; r++) begin : g_rreq
      assign rd_req[r] = req_valid[NUM_WR+r] && req_bank[NUM_WR+r] == bank_t'(b);
    end

    assign rd_any = rd_req != '0;
    assign skid_full[b] = &skid_valid[b];
    assign room = !skid_full[b];

    // Writer order
    assign wr_grant[b][0] = wr_req[0] && room && !wr_urgent[b][1] && !wr_urgent[b][2]
        && !wr_urgent[b][3];
    assign wr_grant[b][1] = wr_req[1] && room && !wr_grant[b][0]
        && !(wr_urgent[b][2] && !wr_urgent[b][1] && wr_req[2])
        && !(wr_urgent[b][3] && !wr_urgent[b][1]);
    assign wr_grant[b][2] = wr_req[2] && room && !wr_grant[b][0] && !wr_grant[b][1]
        && !(wr_urgent[b][3] && !wr_urgent[b][2]);
    assign wr_grant[b][3] = wr_req[3] && room && !wr_grant[b][0] && !wr_grant[b][1]
        && !wr_grant[b][2];

    always_comb begin
      wr_pick_row[b]  = '0;
      wr_pick_data[b] = '0;
      wr_pick_keep[b] = 1'b0;
      rd_pick_row[b]  = '0;
      for (int w = 0; w < NUM_WR; w++) begin
        if (wr_grant[b][w]) begin
          wr_pick_row[b]  = req_tid[w][TID_W-1:1];
          wr_pick_data[b] = wr_data[w];
          wr_pick_keep[b] = wr_effect[w];
        end
      end
      for (int r = 0; r < NUM_RD; r++) begin
        if (rd_grant[b][r]) rd_pick_row[b] = req_tid[NUM_WR+r][TID_W-1:1];
      end
    end

    // Reader order
    assign rd_ok = !skid_full[b] || rd_waited[b];
    assign rd_grant[b][0] = rd_req[0] && rd_ok && !rd_urgent[b][1] && !rd_urgent[b][2]
        && !rd_urgent[b][3];
    assign rd_grant[b][1] = rd_req[1] && rd_ok && !rd_grant[b][0]
        && !(rd_urgent[b][2] && !rd_urgent[b][1] && rd_req[2])
        && !(rd_urgent[b][3] && !rd_urgent[b][1]);
    assign rd_grant[b][2] = rd_req[2] && rd_ok && !rd_grant[b][0] && !rd_grant[b][1]
        && !(rd_urgent[b][3] && !rd_urgent[b][2]);
    assign rd_grant[b][3] = rd_req[3] && rd_ok && !rd_grant[b][0] && !rd_grant[b][1]
        && !rd_grant[b][2];

    // RAM port: a read, or the oldest skid entry
    assign rd_go[b] = rd_grant[b] != '0;
    assign drain[b] = (skid_valid[b] != '0) && !rd_go[b];
    assign skid_load[b] = wr_grant[b] != '0;
    assign load_slot[b] = skid_valid[b][0];
    assign drain_slot[b] = skid_full[b] ? skid_old[b] : skid_valid[b][1];
    assign drain_keep[b] = skid_keep[b][drain_slot[b]];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rd_urgent[b]  <= '0;
        wr_urgent[b]  <= '0;
        rd_waited[b]  <= 1'b0;
        skid_valid[b] <= '0;
        skid_old[b]   <= 1'b0;
      end else begin
        rd_urgent[b] <= rd_req & ~rd_grant[b];
        wr_urgent[b] <= wr_req & ~wr_grant[b];
        rd_waited[b] <= rd_any && !rd_ok;
        for (int e = 0; e < SKID; e++) begin
          if (skid_load[b] && load_slot[b] == e[0]) skid_valid[b][e] <= 1'b1;
          else if (drain[b] && drain_slot[b] == e[0]) skid_valid[b][e] <= 1'b0;
        end
        // The entry that stays behind a load is the older one
        if (skid_load[b]) skid_old[b] <= !load_slot[b];
      end
    end

    always_ff @(posedge clk) begin
      for (int e = 0; e < SKID; e++) begin
        if (skid_load[b] && load_slot[b] == e[0]) begin
          skid_row[b][e]  <= wr_pick_row[b];
          skid_data[b][e] <= wr_pick_data[b];
          skid_keep[b][e] <= wr_pick_keep[b];
        end
      end
    end
  end

  always_comb begin
    req_ready = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      req_ready[NUM_WR-1:0] |= wr_grant[b];
      req_ready[NUM_PORTS-1:NUM_WR] |= rd_grant[b];
    end
  end

  // ---- Bank RAMs -------------------------------------------------------------------
  beat_t bank_rdata[NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    hk_sram #(
        .DEPTH(BANK_ROWS),
        .WIDTH(DATA_W)
    ) u_ram (
        .clk  (clk),
        .ce   (rd_go[b] || (drain[b] && drain_keep[b])),
        .we   (drain[b] && drain_keep[b]),
        .addr (drain[b] ? skid_row[b][drain_slot[b]] : rd_pick_row[b]),
        .wdata(skid_data[b][drain_slot[b]]),
        .rdata(bank_rdata[b])
    );
  end

  // ---- Poison and mark update --------------------------------------------------------
  // Opening a line clears it, and wins over a stale write in the same cycle.
  // The open is applied a cycle after allocation, before any write of the new
  // transaction can arrive.
  logic open_q;
  tid_t open_tid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q     <= 1'b0;
      open_tid_q <= '0;
    end else begin
      open_q     <= open_valid;
      open_tid_q <= open_tid;
    end
  end

  // The line's poison (either beat) is also kept as one flag per line, so a
  // read selects a single bit.
  logic [NUM_TRK-1:0][BEATS-1:0] poison_next;
  logic [NUM_TRK-1:0]            line_poison;

  always_comb begin
    poison_next = poison;
    for (int w = 0; w < NUM_WR; w++) begin
      if (req_valid[w] && req_ready[w] && wr_effect[w]) begin
        poison_next[req_tid[w]][req_beat[w]] = wr_poison[w];
      end
    end
    if (open_q) poison_next[open_tid_q] = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poison      <= '0;
      line_poison <= '0;
      agent_mark  <= '0;
    end else begin
      poison <= poison_next;
      for (int t = 0; t < NUM_TRK; t++) line_poison[t] <= |poison_next[t];
      for (int w = 0; w < NUM_WR; w++) begin
        if (req_valid[w] && req_ready[w] && wr_effect[w] && wr_kind[w] == DW_AGENT) begin
          agent_mark[req_tid[w]][req_beat[w]] <= 1'b1;
        end
      end
      if (open_q) agent_mark[open_tid_q] <= '0;
    end
  end

  // ---- Read return ------------------------------------------------------------------
  // A read of a row held in its bank's skid takes the youngest such entry. The
  // entry cannot drain or be reloaded before the RAM output is used a cycle
  // later, because the read holds the RAM port and loads go to a free entry.
  logic  rd_acc        [NUM_RD];
  logic  rd_pipe       [NUM_RD];
  bank_t rd_pipe_bank  [NUM_RD];
  logic  rd_pipe_fwd   [NUM_RD];
  logic  rd_pipe_slot  [NUM_RD];
  logic  rd_pipe_poison[NUM_RD];
  logic  rd_rvalid     [NUM_RD];
  beat_t rd_rdata      [NUM_RD];
  logic  rd_rpoison    [NUM_RD];

  for (genvar r = 0; r < NUM_RD; r++) begin : g_rd
    bank_t      acc_bank;
    row_t       acc_row;
    skid_mask_t acc_match;

    assign rd_acc[r] = req_valid[NUM_WR+r] && req_ready[NUM_WR+r];
    assign acc_bank  = req_bank[NUM_WR+r];
    assign acc_row   = req_tid[NUM_WR+r][TID_W-1:1];

    for (genvar e = 0; e < SKID; e++) begin : g_match
      assign acc_match[e] = skid_valid[acc_bank][e] && skid_keep[acc_bank][e]
          && skid_row[acc_bank][e] == acc_row;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rd_pipe[r]   <= 1'b0;
        rd_rvalid[r] <= 1'b0;
      end else begin
        rd_pipe[r]   <= rd_acc[r];
        rd_rvalid[r] <= rd_pipe[r];
      end
    end

    always_ff @(posedge clk) begin
      if (rd_acc[r]) begin
        rd_pipe_bank[r]   <= acc_bank;
        rd_pipe_fwd[r]    <= acc_match != '0;
        rd_pipe_slot[r]   <= (&acc_match) ? !skid_old[acc_bank] : acc_match[1];
        rd_pipe_poison[r] <= line_poison[req_tid[NUM_WR+r]];
      end
      if (rd_pipe[r]) begin
        rd_rdata[r]   <= rd_pipe_fwd[r] ? skid_data[rd_pipe_bank[r]][rd_pipe_slot[r]]
                                        : bank_rdata[rd_pipe_bank[r]];
        rd_rpoison[r] <= rd_pipe_poison[r];
      end
    end
  end

  assign rd_out.rvalid   = rd_rvalid[0];
  assign rd_out.rdata    = rd_rdata[0];
  assign rd_out.rpoison  = rd_rpoison[0];
  assign rd_mem.rvalid   = rd_rvalid[1];
  assign rd_mem.rdata    = rd_rdata[1];
  assign rd_mem.rpoison  = rd_rpoison[1];
  assign rd_atom.rvalid  = rd_rvalid[2];
  assign rd_atom.rdata   = rd_rdata[2];
  assign rd_atom.rpoison = rd_rpoison[2];
  assign rd_io.rvalid    = rd_rvalid[3];
  assign rd_io.rdata     = rd_rdata[3];
  assign rd_io.rpoison   = rd_rpoison[3];

endmodule
