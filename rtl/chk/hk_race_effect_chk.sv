// ============================================================================
// hk_race_effect_chk.sv  Assertions for the waiting read drop
// ============================================================================

module hk_race_effect_chk
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---- P5 drop -----------------------------------------------------------
    input logic drop_read,
    input tid_t req_tid,

    // ---- Read progress -----------------------------------------------------
    input tid_mask_t rd_live,
    input logic      rd_done,
    input tid_t      rd_done_tid,

    // ---- Waiting drop and drop port ----------------------------------------
    input logic drop_pend,
    input tid_t drop_pend_tid,
    input logic drop_valid,
    input tid_t drop_tid
);

  // A waiting drop is live while its tracker holds the read and no rd_done
  // for that read is seen.
  logic wait_live;

  assign wait_live = drop_pend && rd_live[drop_pend_tid]
      && !(rd_done && rd_done_tid == drop_pend_tid);

  // ---- Previous cycle ------------------------------------------------------
  logic p5_drop_q;
  tid_t p5_tid_q;
  logic wait_live_q;
  tid_t wait_tid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p5_drop_q   <= 1'b0;
      wait_live_q <= 1'b0;
    end else begin
      p5_drop_q   <= drop_read;
      wait_live_q <= wait_live;
    end
    p5_tid_q   <= req_tid;
    wait_tid_q <= drop_pend_tid;
  end

  // ---- Drop port -----------------------------------------------------------
  a_drop_p5_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_read |=> drop_valid && drop_tid == p5_tid_q)
  else $error("hk_race_effect: P5 drop of tracker %0d not sent", p5_tid_q);

  // ---- Waiting drop --------------------------------------------------------
  // A waiting drop leaves only by being sent or once its read has finished,
  // and only a waiting drop whose read is still live is sent.
  a_drop_wait_leave :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_live |=> (drop_pend && drop_pend_tid == wait_tid_q)
      || (drop_valid && drop_tid == wait_tid_q))
  else $error("hk_race_effect: live waiting drop of tracker %0d lost", wait_tid_q);

  a_drop_sent_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_valid && !p5_drop_q |-> wait_live_q && drop_tid == wait_tid_q)
  else $error("hk_race_effect: drop of tracker %0d sent for a finished read", drop_tid);

endmodule
