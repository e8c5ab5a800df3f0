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
    hk_dbuf_rd_if.dst rd_out,
    hk_dbuf_rd_if.dst rd_mem,
    hk_dbuf_rd_if.dst rd_atom
);

  // ---- Geometry -------------------------------------------------------------
  // Bank = {beat, tid[0]}, row = tid[5:1].
  localparam int NUM_WR = 3;
  localparam int NUM_RD = 3;
  localparam int NUM_PORTS = NUM_WR + NUM_RD;
  localparam int NUM_BANKS = 4;
  localparam int BANK_SEL_W = 2;
  localparam int ROW_SEL_W = TID_W - 1;
  localparam int BANK_ROWS = NUM_TRK / 2;

  typedef logic [NUM_PORTS-1:0] port_mask_t;
  typedef logic [BANK_SEL_W-1:0] bank_t;
  typedef logic [ROW_SEL_W-1:0] row_t;

  // ---- Port requests --------------------------------------------------------
  // Ports 0 to 2 write (agent, memory, atomic), 3 to 5 read (egress, memory,
  // atomic).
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

  assign req_valid[3] = rd_out.valid;
  assign req_tid[3]   = rd_out.tid;
  assign req_beat[3]  = rd_out.beat;
  assign rd_out.ready = req_ready[3];

  assign req_valid[4] = rd_mem.valid;
  assign req_tid[4]   = rd_mem.tid;
  assign req_beat[4]  = rd_mem.beat;
  assign rd_mem.ready = req_ready[4];

  assign req_valid[5]  = rd_atom.valid;
  assign req_tid[5]    = rd_atom.tid;
  assign req_beat[5]   = rd_atom.beat;
  assign rd_atom.ready = req_ready[5];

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
  // Each bank has a one-entry write skid. A write is taken into the skid and
  // reaches the RAM on a cycle the bank is not read, so a memory beat does not
  // lose its cycle to an egress read on the same bank. A read waits only when
  // the skid must drain for a new write, and never twice in a row.
  typedef logic [NUM_WR-1:0] wr_mask_t;
  typedef logic [NUM_RD-1:0] rd_mask_t;

  function automatic wr_mask_t wr_pick(wr_mask_t req, wr_mask_t after);
    wr_mask_t upper;
    wr_mask_t pool;
    upper = req & after;
    pool  = (upper != '0) ? upper : req;
    return pool & (~pool + wr_mask_t'(1));
  endfunction

  function automatic rd_mask_t rd_pick(rd_mask_t req, rd_mask_t after);
    rd_mask_t upper;
    rd_mask_t pool;
    upper = req & after;
    pool  = (upper != '0) ? upper : req;
    return pool & (~pool + rd_mask_t'(1));
  endfunction

  wr_mask_t wr_grant    [NUM_BANKS];
  rd_mask_t rd_grant    [NUM_BANKS];
  wr_mask_t wr_after    [NUM_BANKS];
  rd_mask_t rd_after    [NUM_BANKS];
  logic     rd_waited   [NUM_BANKS];
  logic     rd_go       [NUM_BANKS];
  logic     drain       [NUM_BANKS];
  logic     skid_load   [NUM_BANKS];
  logic     skid_valid  [NUM_BANKS];
  row_t     skid_row    [NUM_BANKS];
  beat_t    skid_data   [NUM_BANKS];
  row_t     rd_pick_row [NUM_BANKS];
  row_t     wr_pick_row [NUM_BANKS];
  beat_t    wr_pick_data[NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_arb
    wr_mask_t wr_req;
    rd_mask_t rd_req;
    wr_mask_t wr_pick_b;
    rd_mask_t rd_pick_b;
    logic     wr_any;
    logic     rd_any;
    logic     wr_slot;
    logic     rd_first;

    for (genvar w = 0; w < NUM_WR; w++) begin : g_wreq
      assign wr_req[w] = req_valid[w] && req_bank[w] == bank_t'(b);
    end
    for (genvar r = 0; r < NUM_RD; r++) begin : g_rreq
      assign rd_req[r] = req_valid[NUM_WR+r] && req_bank[NUM_WR+r] == bank_t'(b);
    end

    assign wr_pick_b = wr_pick(wr_req, wr_after[b]);
    assign rd_pick_b = rd_pick(rd_req, rd_after[b]);
    assign wr_any    = wr_req != '0;
    assign rd_any    = rd_req != '0;

    always_comb begin
      wr_slot = 1'b0;
      wr_pick_row[b] = '0;
      wr_pick_data[b] = '0;
      rd_pick_row[b] = '0;
      for (int w = 0; w < NUM_WR; w++) begin
        if (wr_pick_b[w]) begin
          wr_slot    = wr_effect[w];
          wr_pick_row[b]  = req_tid[w][TID_W-1:1];
          wr_pick_data[b] = wr_data[w];
        end
      end
      for (int r = 0; r < NUM_RD; r++) begin
        if (rd_pick_b[r]) rd_pick_row[b] = req_tid[NUM_WR+r][TID_W-1:1];
      end
    end

    // A null write (memory data over an agent beat) needs no skid entry.
    assign rd_first     = rd_any && (!(skid_valid[b] && wr_slot) || rd_waited[b]);
    assign rd_go[b]     = rd_first;
    assign drain[b]     = skid_valid[b] && !rd_first;
    assign wr_grant[b]  = (rd_first && skid_valid[b] && wr_slot) ? '0 : wr_pick_b;
    assign rd_grant[b]  = rd_first ? rd_pick_b : '0;
    assign skid_load[b] = wr_any && wr_slot && !(rd_first && skid_valid[b]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_after[b]   <= '0;
        rd_after[b]   <= '0;
        rd_waited[b]  <= 1'b0;
        skid_valid[b] <= 1'b0;
      end else begin
        if (wr_grant[b] != '0) wr_after[b] <= ~(wr_grant[b] | (wr_grant[b] - wr_mask_t'(1)));
        if (rd_grant[b] != '0) rd_after[b] <= ~(rd_grant[b] | (rd_grant[b] - rd_mask_t'(1)));
        rd_waited[b] <= rd_any && !rd_first;
        if (skid_load[b]) skid_valid[b] <= 1'b1;
        else if (drain[b]) skid_valid[b] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (skid_load[b]) begin
        skid_row[b]  <= wr_pick_row[b];
        skid_data[b] <= wr_pick_data[b];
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
        .ce   (rd_go[b] || drain[b]),
        .we   (drain[b]),
        .addr (drain[b] ? skid_row[b] : rd_pick_row[b]),
        .wdata(skid_data[b]),
        .rdata(bank_rdata[b])
    );
  end

  // ---- Poison and mark update --------------------------------------------------------
  // Opening a line clears it, and wins over a stale write in the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poison     <= '0;
      agent_mark <= '0;
    end else begin
      for (int w = 0; w < NUM_WR; w++) begin
        if (req_valid[w] && req_ready[w] && wr_effect[w]) begin
          poison[req_tid[w]][req_beat[w]] <= wr_poison[w];
          if (wr_kind[w] == DW_AGENT) agent_mark[req_tid[w]][req_beat[w]] <= 1'b1;
        end
      end
      if (open_valid) begin
        poison[open_tid]     <= '0;
        agent_mark[open_tid] <= '0;
      end
    end
  end

  // ---- Read return ------------------------------------------------------------------
  // A read of the row held in its bank's skid takes the skid data, which
  // cannot change before the RAM output is used a cycle later.
  logic  rd_acc        [NUM_RD];
  logic  rd_pipe       [NUM_RD];
  bank_t rd_pipe_bank  [NUM_RD];
  logic  rd_pipe_fwd   [NUM_RD];
  logic  rd_pipe_poison[NUM_RD];
  logic  rd_rvalid     [NUM_RD];
  beat_t rd_rdata      [NUM_RD];
  logic  rd_rpoison    [NUM_RD];

  for (genvar r = 0; r < NUM_RD; r++) begin : g_rd
    bank_t acc_bank;
    row_t  acc_row;

    assign rd_acc[r] = req_valid[NUM_WR+r] && req_ready[NUM_WR+r];
    assign acc_bank  = req_bank[NUM_WR+r];
    assign acc_row   = req_tid[NUM_WR+r][TID_W-1:1];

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
        rd_pipe_fwd[r]    <= skid_valid[acc_bank] && skid_row[acc_bank] == acc_row;
        rd_pipe_poison[r] <= |poison[req_tid[NUM_WR+r]];
      end
      if (rd_pipe[r]) begin
        rd_rdata[r]   <= rd_pipe_fwd[r] ? skid_data[rd_pipe_bank[r]] : bank_rdata[rd_pipe_bank[r]];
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

endmodule
