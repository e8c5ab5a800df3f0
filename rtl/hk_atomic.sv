// ============================================================================
// hk_atomic.sv  Far atomic execution on buffered lines
// ============================================================================

module hk_atomic
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    hk_atom_if.atom ctl,
    hk_dbuf_rd_if.src dbuf_rd,
    hk_dbuf_wr_if.src dbuf_wr,
    hk_msg_if.src res_out
);

  localparam int RES_DEPTH = 4;
  localparam int RES_PTR_W = $clog2(RES_DEPTH);
  localparam int RES_CNT_W = RES_PTR_W + 1;

  typedef logic [RES_PTR_W-1:0] res_ptr_t;
  typedef logic [RES_CNT_W-1:0] res_cnt_t;

  typedef struct packed {
    tid_t       tid;
    atom_op_e   op;
    logic [2:0] word;
    agent_t     dst;
    txn_t       txn;
    addr_t      addr;
    logic       fail;
  } atom_job_t;

  // ---- Accept ----------------------------------------------------------------
  logic      job_valid;
  atom_job_t job;
  logic      issue;
  logic      issue_read;
  logic      credit_ok;
  res_cnt_t  in_flight;

  assign ctl.exec_ready = !job_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
    end else if (ctl.exec_valid && ctl.exec_ready) begin
      job_valid <= 1'b1;
    end else if (issue) begin
      job_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl.exec_valid && ctl.exec_ready) begin
      job.tid  <= ctl.exec_tid;
      job.op   <= ctl.exec_op;
      job.word <= ctl.exec_word;
      job.dst  <= ctl.exec_dst;
      job.txn  <= ctl.exec_txn;
      job.addr <= ctl.exec_addr;
      job.fail <= ctl.exec_fail;
    end
  end

  // ---- Issue -------------------------------------------------------------------
  // A job issues only with a result slot reserved for it, because the read
  // data returns at a fixed latency and the pipeline behind it cannot stall.
  // Operand writes own the RAM port, so the read waits out their cycles.
  assign credit_ok     = in_flight < res_cnt_t'(RES_DEPTH);
  assign dbuf_rd.valid = job_valid && !job.fail && credit_ok && !ctl.opnd_valid;
  assign dbuf_rd.tid   = job.tid;
  assign dbuf_rd.beat  = job.word[2];
  assign issue_read    = dbuf_rd.valid && dbuf_rd.ready;
  assign issue         = issue_read || (job_valid && job.fail && credit_ok);

  // ---- Operand store ---------------------------------------------------------------
  opnd_t opnd_rdata;

  hk_sram #(
      .DEPTH(NUM_TRK),
      .WIDTH(OPND_W)
  ) u_opnd (
      .clk  (clk),
      .ce   (ctl.opnd_valid || issue_read),
      .we   (ctl.opnd_valid),
      .addr (ctl.opnd_valid ? ctl.opnd_tid : job.tid),
      .wdata(ctl.opnd),
      .rdata(opnd_rdata)
  );

  // ---- Read pipeline ------------------------------------------------------------
  // Operands arrive one cycle after issue, the beat DBUF_RD_LAT cycles after.
  logic      rd_valid[DBUF_RD_LAT];
  atom_job_t rd_job  [DBUF_RD_LAT];
  opnd_t     opnd_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < DBUF_RD_LAT; s++) rd_valid[s] <= 1'b0;
    end else begin
      rd_valid[0] <= issue;
      for (int s = 1; s < DBUF_RD_LAT; s++) rd_valid[s] <= rd_valid[s-1];
    end
  end

  always_ff @(posedge clk) begin
    rd_job[0] <= job;
    for (int s = 1; s < DBUF_RD_LAT; s++) rd_job[s] <= rd_job[s-1];
    if (rd_valid[0]) opnd_q <= opnd_rdata;
  end

  // ---- Operation -------------------------------------------------------------------
  atom_job_t op_job;
  logic      op_valid;
  logic      op_poison;
  word_t     op_old;
  beat_t     op_beat;
  atom_job_t last_job;

  assign last_job = rd_job[DBUF_RD_LAT-1];

  hk_atomic_alu u_alu (
      .clk     (clk),
      .in_valid(rd_valid[DBUF_RD_LAT-1]),
      .in_op   (last_job.op),
      .in_lane (last_job.word[1:0]),
      .in_beat (dbuf_rd.rdata),
      .in_opnd (opnd_q),
      .out_old (op_old),
      .out_beat(op_beat)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
    end else begin
      op_valid <= rd_valid[DBUF_RD_LAT-1];
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid[DBUF_RD_LAT-1]) begin
      op_job    <= last_job;
      op_poison <= last_job.fail || dbuf_rd.rpoison;
    end
  end

  // ---- Result queue ----------------------------------------------------------------
  atom_job_t res_job   [RES_DEPTH];
  logic      res_poison[RES_DEPTH];
  word_t     res_old   [RES_DEPTH];
  beat_t     res_beat  [RES_DEPTH];
  res_ptr_t  res_head;
  res_ptr_t  res_tail;
  res_cnt_t  res_count;
  logic      res_any;
  logic      sent;
  logic      written;
  logic      msg_now;
  logic      wb_now;
  logic      res_pop;

  assign res_any = res_count != '0;

  always_comb begin
    in_flight = res_count + res_cnt_t'(op_valid);
    for (int s = 0; s < DBUF_RD_LAT; s++) in_flight += res_cnt_t'(rd_valid[s]);
  end

  always_ff @(posedge clk) begin
    if (op_valid) begin
      res_job[res_tail]    <= op_job;
      res_poison[res_tail] <= op_poison;
      res_old[res_tail]    <= op_job.fail ? '0 : op_old;
      res_beat[res_tail]   <= op_beat;
    end
  end

  assign msg_now = sent || (res_out.valid && res_out.ready);
  assign wb_now  = written || res_job[res_head].fail || (dbuf_wr.valid && dbuf_wr.ready);
  assign res_pop = res_any && msg_now && wb_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_head  <= '0;
      res_tail  <= '0;
      res_count <= '0;
      sent      <= 1'b0;
      written   <= 1'b0;
    end else begin
      if (op_valid) res_tail <= res_tail + res_ptr_t'(1);
      if (res_pop) res_head <= res_head + res_ptr_t'(1);
      res_count <= res_count + res_cnt_t'(op_valid) - res_cnt_t'(res_pop);
      sent      <= res_any && msg_now && !res_pop;
      written   <= res_any && wb_now && !res_pop && !res_job[res_head].fail;
    end
  end

  // ---- AtomicResult -------------------------------------------------------------
  flit_hdr_t res_hdr;

  always_comb begin
    res_hdr        = '0;
    res_hdr.opcode = OP_ATOMIC_RESULT;
    res_hdr.dst    = res_job[res_head].dst;
    res_hdr.txn    = res_job[res_head].txn;
    res_hdr.htid   = res_job[res_head].tid;
    res_hdr.addr   = res_job[res_head].addr;
    res_hdr.poison = res_poison[res_head];
  end

  // The result waits for the write-back, so its departure also means the new
  // line is in hk_dbuf.
  assign res_out.valid  = res_any && !sent && (written || res_job[res_head].fail);
  assign res_out.hdr    = res_hdr;
  assign res_out.data   = res_old[res_head];

  // ---- Line write-back ----------------------------------------------------------
  // The beat keeps the line's poison, so a poisoned line stays poisoned.
  assign dbuf_wr.valid  = res_any && !written && !res_job[res_head].fail;
  assign dbuf_wr.tid    = res_job[res_head].tid;
  assign dbuf_wr.beat   = res_job[res_head].word[2];
  assign dbuf_wr.data   = res_beat[res_head];
  assign dbuf_wr.poison = res_poison[res_head];
  assign dbuf_wr.kind   = DW_ATOMIC;

  // ---- Completion -----------------------------------------------------------------
  // The transaction may end only once its AtomicResult has left the block.
  assign ctl.done       = res_out.done;
  assign ctl.done_tid   = res_out.done_tid;

endmodule
