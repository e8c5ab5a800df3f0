// ============================================================================
// hk_retry.sv  Retry, grant FIFO and credit grants
// ============================================================================

module hk_retry
  import hk_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          hk_retry_if.rty ctl,
          hk_msg_if.src   rsp_out
);

  // ---- Sizes ----------------------------------------------------------------
  localparam int GRANT_DEPTH = NUM_AGENTS * MAX_AGENT_REQ;
  localparam int GPTR_W = $clog2(GRANT_DEPTH);
  localparam int RSPQ_DEPTH = 4;
  localparam int RPTR_W = $clog2(RSPQ_DEPTH);


  // ---- State ----------------------------------------------------------------
  trk_cnt_t               resv_cnt;
  logic      [  GPTR_W:0] fifo_count;
  logic      [GPTR_W-1:0] fifo_wr;
  logic      [GPTR_W-1:0] fifo_rd;
  agent_t                 fifo_mem   [GRANT_DEPTH];
  logic      [  RPTR_W:0] rspq_count;
  logic      [RPTR_W-1:0] rspq_wr;
  logic      [RPTR_W-1:0] rspq_rd;
  flit_hdr_t              rspq_mem   [ RSPQ_DEPTH];

  // ---- Admission ------------------------------------------------------------
  trk_cnt_t               gen_free;
  logic                   fifo_empty;
  logic                   unreserved;
  logic                   take_resv;
  logic                   admit;
  logic                   retry;
  logic                   err_rsp;
  logic                   grant;
  logic                   io_turn;
  logic                   io_ok;
  logic                   io_admit;

  assign gen_free   = ctl.gen_free;
  assign fifo_empty = fifo_count == '0;
  assign unreserved = gen_free > resv_cnt;

  // A credited request holding no reservation is handled as uncredited. A bad
  // credited request still returns its reservation, because the agent has
  // spent the grant on it.
  assign take_resv  = ctl.req_valid & ctl.req_credit & (resv_cnt != '0);
  assign admit      = ctl.req_valid & ~ctl.req_bad & (take_resv | (fifo_empty & unreserved));
  assign retry      = ctl.req_valid & ~ctl.req_bad & ~admit;
  assign err_rsp    = ctl.req_valid & ctl.req_bad;

  assign ctl.admit  = admit;
  assign ctl.gen_ok = fifo_empty & (gen_free > resv_cnt + trk_cnt_t'(admit || io_admit));

  // ---- I/O allocation -------------------------------------------------------
  // While grants are owed and an I/O operation waits, freed trackers go to the
  // grant FIFO and the I/O unit in turn. The request port mux keeps an I/O
  // admission out of any cycle with a request, so the two never meet.
  always_ff @(posedge clk) begin
    if (!rst_n) io_turn <= 1'b0;
    else if (io_admit) io_turn <= 1'b0;
    else if (grant && ctl.io_want) io_turn <= 1'b1;
  end

  assign io_ok = unreserved & (fifo_empty | io_turn);
  assign io_admit = ctl.io_valid & io_ok;
  assign ctl.io_ok = io_ok;
  assign ctl.io_admit = io_admit;

  // ---- Credit grants --------------------------------------------------------
  // Only a free tracker beyond the reservations is granted, and while the FIFO
  // holds anyone no other user can take one, so each freed general tracker
  // turns into one grant. The answer to a request always finds room in the
  // response queue, because req_ready asks for two free slots.
  assign grant      = ~fifo_empty & unreserved & ~(io_turn & ctl.io_want)
                    & (rspq_count < (RPTR_W + 1)'(RSPQ_DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resv_cnt <= '0;
    end else begin
      resv_cnt <= resv_cnt + trk_cnt_t'(grant) - trk_cnt_t'(take_resv);
    end
  end

  // ---- Grant FIFO -----------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_count <= '0;
      fifo_wr    <= '0;
      fifo_rd    <= '0;
    end else begin
      fifo_count <= fifo_count + (GPTR_W + 1)'(retry) - (GPTR_W + 1)'(grant);
      if (retry) fifo_wr <= fifo_wr + 1'b1;
      if (grant) fifo_rd <= fifo_rd + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (retry) fifo_mem[fifo_wr] <= ctl.req_src;
  end

  // ---- Response queue -------------------------------------------------------
  flit_hdr_t              answer_hdr;
  flit_hdr_t              grant_hdr;
  logic                   answer_push;
  logic                   rsp_valid;
  logic                   rsp_ready;
  flit_hdr_t              rsp_hdr;
  logic                   rspq_pop;
  logic      [RPTR_W-1:0] grant_slot;

  always_comb begin
    answer_hdr        = '0;
    answer_hdr.opcode = ctl.req_bad ? OP_COMP : OP_RETRY;
    answer_hdr.dst    = ctl.req_src;
    answer_hdr.txn    = ctl.req_txn;
    answer_hdr.addr   = ctl.req_addr;
    answer_hdr.err    = ctl.req_bad;

    grant_hdr         = '0;
    grant_hdr.opcode  = OP_CREDIT_GRANT;
    grant_hdr.dst     = fifo_mem[fifo_rd];
  end

  assign answer_push   = retry | err_rsp;
  assign grant_slot    = rspq_wr + RPTR_W'(answer_push);
  assign rsp_valid     = rspq_count != '0;
  assign rsp_ready     = rsp_out.ready;
  assign rsp_hdr       = rspq_mem[rspq_rd];
  assign rspq_pop      = rsp_valid & rsp_ready;
  assign ctl.req_ready = rspq_count <= (RPTR_W + 1)'(RSPQ_DEPTH - 2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rspq_count <= '0;
      rspq_wr    <= '0;
      rspq_rd    <= '0;
      for (int i = 0; i < RSPQ_DEPTH; i++) rspq_mem[i] <= '0;
    end else begin
      rspq_count <= rspq_count + (RPTR_W + 1)'(answer_push) + (RPTR_W + 1)'(grant)
                    - (RPTR_W + 1)'(rspq_pop);
      rspq_wr <= rspq_wr + RPTR_W'(answer_push) + RPTR_W'(grant);
      if (rspq_pop) rspq_rd <= rspq_rd + 1'b1;
      if (answer_push) rspq_mem[rspq_wr] <= answer_hdr;
      if (grant) rspq_mem[grant_slot] <= grant_hdr;
    end
  end

  assign rsp_out.valid = rsp_valid;
  assign rsp_out.hdr   = rsp_hdr;
  assign rsp_out.data  = '0;

  // Completion pulses are for data messages, which this queue never sends
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_done;
  assign unused_done = ^{rsp_out.done, rsp_out.done_tid};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
