// ============================================================================
// hk_io_wr.sv  I/O write data collection and line merge
// ============================================================================

module hk_io_wr
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---- Writes accepted on AW, in order ------------------------------------
    input logic      aw_push,
    input io_slot_t  aw_slot,
    input io_burst_t aw_burst,

    // ---- AXI write data -------------------------------------------------------
    input  logic  wvalid,
    output logic  wready,
    input  beat_t wdata,
    input  strb_t wstrb,

    // ---- Collected writes -------------------------------------------------------
    output logic     in_valid,
    output io_slot_t in_slot,
    output logic     in_full,

    // ---- Merge jobs and their completion ------------------------------------------
    input  logic     job_valid,
    input  io_slot_t job_slot,
    input  tid_t     job_tid,
    input  logic     job_part,
    output logic     merged_valid,
    output tid_t     merged_tid,
    output logic     merged_poison,

    // ---- Data buffer ------------------------------------------------------------
    output logic             rd_valid,
    output tid_t             rd_tid,
    output logic             rd_beat,
    input  logic             rd_ready,
    input  beat_t            rd_data,
    input  logic             rd_poison,
           hk_dbuf_wr_if.src dbuf_wr
);

  localparam int FIFO_W = IO_SLOT_W;
  localparam int OUT_DEPTH = 4;
  localparam int OUT_W = 2;

  typedef logic [FIFO_W:0] fifo_cnt_t;
  typedef logic [OUT_W:0] out_cnt_t;

  function automatic beat_t byte_mask(strb_t strb);
    beat_t m;
    for (int k = 0; k < BEAT_BYTES; k++) m[8*k+:8] = {8{strb[k]}};
    return m;
  endfunction

  // ---- AW order ---------------------------------------------------------------
  // W beats follow AW order, and every accepted write has a slot, so the queue
  // of writes waiting for data never overflows.
  io_slot_t  aw_q_slot [IO_SLOTS];
  io_burst_t aw_q_burst[IO_SLOTS];
  io_slot_t  aw_wr;
  io_slot_t  aw_rd;
  fifo_cnt_t aw_count;
  logic      w_fire;
  logic      w_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_wr    <= '0;
      aw_rd    <= '0;
      aw_count <= '0;
    end else begin
      if (aw_push) aw_wr <= aw_wr + 1'b1;
      if (w_fire && w_last) aw_rd <= aw_rd + 1'b1;
      aw_count <= aw_count + fifo_cnt_t'(aw_push) - fifo_cnt_t'(w_fire && w_last);
    end
  end

  always_ff @(posedge clk) begin
    if (aw_push) begin
      aw_q_slot[aw_wr]  <= aw_slot;
      aw_q_burst[aw_wr] <= aw_burst;
    end
  end

  // ---- Beat collection ------------------------------------------------------------
  // Beats gather into one line register with its byte strobes. The finished
  // line is written to the buffer in the next cycle, while the next burst may
  // already be collecting.
  io_burst_t              head;
  io_slot_t               head_slot;
  logic       [      7:0] beat_cnt;
  line_ofs_t              cur_ofs;
  line_ofs_t              ofs_now;
  logic                   first;
  strb_t                  lanes;
  beat_t      [BEATS-1:0] acc_data;
  line_strb_t             acc_strb;
  beat_t      [BEATS-1:0] acc_data_next;
  line_strb_t             acc_strb_next;
  logic                   flush;
  logic                   flush_bad;
  io_slot_t               flush_slot;

  assign head      = aw_q_burst[aw_rd];
  assign head_slot = aw_q_slot[aw_rd];
  assign first     = beat_cnt == '0;
  assign ofs_now   = first ? head.ofs : cur_ofs;
  assign w_last    = beat_cnt == head.len;
  assign wready    = aw_count != '0;
  assign w_fire    = wvalid && wready;
  assign lanes     = io_lanes(ofs_now, head.size) & wstrb;

  always_comb begin
    for (int h = 0; h < BEATS; h++) begin
      strb_t here;
      here = (ofs_now[LINE_OFS_W-1] == h[0]) ? lanes : '0;
      acc_strb_next[h*BEAT_BYTES+:BEAT_BYTES] =
          (first ? '0 : acc_strb[h*BEAT_BYTES+:BEAT_BYTES]) | here;
      acc_data_next[h] = (wdata & byte_mask(here)) |
          ((first ? '0 : acc_data[h]) & ~byte_mask(here));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_cnt <= '0;
      cur_ofs  <= '0;
    end else if (w_fire) begin
      beat_cnt <= w_last ? '0 : beat_cnt + 1'b1;
      cur_ofs  <= io_next_ofs(head, ofs_now);
    end
  end

  always_ff @(posedge clk) begin
    if (w_fire) begin
      acc_data <= acc_data_next;
      acc_strb <= acc_strb_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush      <= 1'b0;
      flush_bad  <= 1'b0;
      flush_slot <= '0;
    end else begin
      flush      <= w_fire && w_last;
      flush_bad  <= head.bad;
      flush_slot <= head_slot;
    end
  end

  // ---- Write data buffer ------------------------------------------------------------
  // One bank per half-line, indexed by slot. A finished line takes both banks
  // in its flush cycle, and merge reads wait for that cycle to pass.
  line_strb_t strb_mem  [IO_SLOTS];
  logic       mrg_issue;
  logic       mrg_beat;
  io_slot_t   mrg_slot;
  beat_t      bank_rdata[   BEATS];

  for (genvar h = 0; h < BEATS; h++) begin : g_bank
    hk_sram #(
        .DEPTH(IO_SLOTS),
        .WIDTH(DATA_W)
    ) u_ram (
        .clk  (clk),
        .ce   ((flush && !flush_bad) || (mrg_issue && mrg_beat == h[0])),
        .we   (flush),
        .addr (flush ? flush_slot : mrg_slot),
        .wdata(acc_data[h]),
        .rdata(bank_rdata[h])
    );
  end

  always_ff @(posedge clk) begin
    if (flush && !flush_bad) strb_mem[flush_slot] <= acc_strb;
  end

  assign in_valid = flush;
  assign in_slot  = flush_slot;
  assign in_full  = &acc_strb;

  // ---- Merge jobs ---------------------------------------------------------------------
  // Each job writes both halves of its tracker's line: a full-line write its
  // own bytes, a partial write its bytes over the half read back from hk_dbuf.
  io_slot_t  job_q_slot[IO_SLOTS];
  tid_t      job_q_tid [IO_SLOTS];
  logic      job_q_part[IO_SLOTS];
  io_slot_t  job_wr;
  io_slot_t  job_rd;
  fifo_cnt_t job_count;
  logic      mrg_part;
  tid_t      mrg_tid;
  logic      mrg_cand;
  logic      mrg_room;
  out_cnt_t  out_count;
  out_cnt_t  flight;
  logic      pop_job;

  assign mrg_slot  = job_q_slot[job_rd];
  assign mrg_tid   = job_q_tid[job_rd];
  assign mrg_part  = job_q_part[job_rd];
  assign mrg_room  = (out_count + flight) < out_cnt_t'(OUT_DEPTH);
  assign mrg_cand  = job_count != '0 && mrg_room && !flush;
  assign rd_valid  = mrg_cand && mrg_part;
  assign rd_tid    = mrg_tid;
  assign rd_beat   = mrg_beat;
  assign mrg_issue = mrg_cand && (!mrg_part || rd_ready);
  assign pop_job   = mrg_issue && mrg_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_wr    <= '0;
      job_rd    <= '0;
      job_count <= '0;
      mrg_beat  <= 1'b0;
    end else begin
      if (job_valid) job_wr <= job_wr + 1'b1;
      if (pop_job) job_rd <= job_rd + 1'b1;
      job_count <= job_count + fifo_cnt_t'(job_valid) - fifo_cnt_t'(pop_job);
      if (mrg_issue) mrg_beat <= !mrg_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (job_valid) begin
      job_q_slot[job_wr] <= job_slot;
      job_q_tid[job_wr]  <= job_tid;
      job_q_part[job_wr] <= job_part;
    end
  end

  // ---- Merge pipeline ---------------------------------------------------------------
  // Stage 1 holds the buffered half as the RAM returns it, stage 2 meets the
  // hk_dbuf half, which arrives DBUF_RD_LAT cycles after the issue.
  logic  s1_valid;
  logic  s1_part;
  logic  s1_beat;
  logic  s1_last;
  tid_t  s1_tid;
  strb_t s1_strb;
  logic  s2_valid;
  logic  s2_part;
  logic  s2_beat;
  logic  s2_last;
  tid_t  s2_tid;
  strb_t s2_strb;
  beat_t s2_wdata;

  assign flight = out_cnt_t'(s1_valid) + out_cnt_t'(s2_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= mrg_issue;
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mrg_issue) begin
      s1_part <= mrg_part;
      s1_beat <= mrg_beat;
      s1_last <= mrg_beat;
      s1_tid  <= mrg_tid;
      s1_strb <= strb_mem[mrg_slot][mrg_beat*BEAT_BYTES+:BEAT_BYTES];
    end
    if (s1_valid) begin
      s2_part  <= s1_part;
      s2_beat  <= s1_beat;
      s2_last  <= s1_last;
      s2_tid   <= s1_tid;
      s2_strb  <= s1_strb;
      s2_wdata <= bank_rdata[s1_beat];
    end
  end

  // A full-line write carries every strobe, so the hk_dbuf half it does not
  // read drops out of the merge.
  beat_t s2_merged;
  logic  s2_poison;

  assign s2_merged = (s2_wdata & byte_mask(
      s2_strb
  )) | ((s2_part ? rd_data : '0) & ~byte_mask(
      s2_strb
  ));
  assign s2_poison = s2_part && rd_poison;

  // ---- Output queue -------------------------------------------------------------------
  beat_t             out_data  [OUT_DEPTH];
  tid_t              out_tid   [OUT_DEPTH];
  logic              out_beat  [OUT_DEPTH];
  logic              out_last  [OUT_DEPTH];
  logic              out_poison[OUT_DEPTH];
  logic  [OUT_W-1:0] out_wr;
  logic  [OUT_W-1:0] out_rd;
  logic              out_pop;

  assign out_pop = dbuf_wr.valid && dbuf_wr.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_wr    <= '0;
      out_rd    <= '0;
      out_count <= '0;
    end else begin
      if (s2_valid) out_wr <= out_wr + 1'b1;
      if (out_pop) out_rd <= out_rd + 1'b1;
      out_count <= out_count + out_cnt_t'(s2_valid) - out_cnt_t'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      out_data[out_wr]   <= s2_merged;
      out_tid[out_wr]    <= s2_tid;
      out_beat[out_wr]   <= s2_beat;
      out_last[out_wr]   <= s2_last;
      out_poison[out_wr] <= s2_poison;
    end
  end

  assign dbuf_wr.valid  = out_count != '0;
  assign dbuf_wr.tid    = out_tid[out_rd];
  assign dbuf_wr.beat   = out_beat[out_rd];
  assign dbuf_wr.data   = out_data[out_rd];
  assign dbuf_wr.poison = out_poison[out_rd];
  assign dbuf_wr.kind   = DW_IO;

  // The line is complete once its second half is taken. The poison of a
  // partial write's halves is the line's poison as read back.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merged_valid  <= 1'b0;
      merged_tid    <= '0;
      merged_poison <= 1'b0;
    end else begin
      merged_valid  <= out_pop && out_last[out_rd];
      merged_tid    <= out_tid[out_rd];
      merged_poison <= out_poison[out_rd];
    end
  end

endmodule
