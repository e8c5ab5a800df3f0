// ============================================================================
// hk_retry_chk.sv  Retry and credit grant assertions
// ============================================================================

module hk_retry_chk
  import hk_pkg::*;
#(
    parameter int GRANT_DEPTH = NUM_AGENTS * MAX_AGENT_REQ,
    parameter int GPTR_W      = $clog2(GRANT_DEPTH)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic      [ TID_W:0] gen_free,
    input logic      [ TID_W:0] resv_cnt,
    input logic      [GPTR_W:0] fifo_count,
    input logic      [     2:0] rspq_count,
    input logic                 retry,
    input logic                 admit,
    input logic                 grant,
    input logic                 answer_push,
    input logic                 fifo_empty,
    input logic                 unreserved,
    input logic                 rsp_valid,
    input logic                 rsp_ready,
    input flit_hdr_t            rsp_hdr
);

  localparam int RSPQ_DEPTH = 4;

  // Cycles the head of the grant FIFO may wait with a free unreserved general
  // tracker and the response channel moving: one I/O turn of up to 16 cycles,
  // then a full response queue. The bound does not depend on the sizes.
  localparam int GRANT_WAIT_MAX = 20;
  localparam int GW_W = $clog2(GRANT_WAIT_MAX + 2);

  a_resv :
  assert property (@(posedge clk) disable iff (!rst_n) resv_cnt <= gen_free)
  else $error("%0d trackers reserved, %0d free", resv_cnt, gen_free);

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fifo_count) <= GRANT_DEPTH)
  else $error("grant FIFO count %0d", fifo_count);

  a_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    retry && !grant |-> 32'(fifo_count) < GRANT_DEPTH)
  else $error("grant FIFO overflow");

  a_fifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> !fifo_empty)
  else $error("grant with an empty FIFO");

  a_grant_owed :
  assert property (@(posedge clk) disable iff (!rst_n) admit |-> !retry)
  else $error("request both admitted and retried");

  a_rspq_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(rspq_count) + 32'(answer_push) + 32'(grant) <= RSPQ_DEPTH + 32'(rsp_valid && rsp_ready))
  else $error("response queue overflow");

  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp_hdr
  ))
  else $error("response withdrawn or changed while not accepted");

  // ---- Grant bound -----------------------------------------------------------
  logic [GW_W-1:0] grant_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || grant || fifo_empty) grant_wait <= '0;
    else if (unreserved && rsp_ready && int'(grant_wait) <= GRANT_WAIT_MAX)
      grant_wait <= grant_wait + 1'b1;
  end

  a_grant_wait :
  assert property (@(posedge clk) disable iff (!rst_n) int'(grant_wait) <= GRANT_WAIT_MAX)
  else $error("grant FIFO head waited past %0d cycles with a tracker free", GRANT_WAIT_MAX);

endmodule
