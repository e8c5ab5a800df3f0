// ============================================================================
// hk_tracker_issue_fv.sv  Formal harness of the lookup issue order
// ============================================================================

module hk_tracker_issue_fv
  import hk_pkg::*;
#(
    parameter int HEAD_WAIT_MAX = 2 * NUM_TRK + 4
) (
    input logic      clk,
    input logic      new_valid,
    input tid_t      new_tid,
    input logic      rec_valid,
    input tid_t      rec_tid,
    input tid_mask_t ready,
    input tid_mask_t rel_m,
    input logic      q_take
);

  // ---- Reset ------------------------------------------------------------------
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // ---- Issue logic ------------------------------------------------------------
  logic      cand_valid;
  tid_t      cand_tid;
  logic      cand_load;
  tid_t      next_tid;
  tid_mask_t next_m;
  logic      take;

  assign take = cand_valid & q_take;

  hk_tracker_issue u_issue (
      .clk       (clk),
      .rst_n     (rst_n),
      .new_valid (new_valid),
      .new_tid   (new_tid),
      .rec_valid (rec_valid),
      .rec_tid   (rec_tid),
      .ready     (ready),
      .take      (take),
      .cand_valid(cand_valid),
      .cand_tid  (cand_tid),
      .cand_load (cand_load),
      .next_tid  (next_tid),
      .next_m    (next_m)
  );

  // ---- Tracker obligations and ready wait ---------------------------------------
  tid_mask_t valid;
  logic      obl_ok;
  logic      wait_late;
  logic      pass_late;

  hk_tracker_issue_env #(
      .HEAD_WAIT_MAX(HEAD_WAIT_MAX)
  ) u_env (
      .clk      (clk),
      .rst_n    (rst_n),
      .ready    (ready),
      .rel_m    (rel_m),
      .new_valid(new_valid),
      .new_tid  (new_tid),
      .rec_valid(rec_valid),
      .rec_tid  (rec_tid),
      .take     (take),
      .cand_tid (cand_tid),
      .cand_load(cand_load),
      .valid    (valid),
      .obl_ok   (obl_ok),
      .wait_late(wait_late),
      .pass_late(pass_late)
  );

  m_obligations :
  assume property (@(posedge clk) !rst_n || obl_ok);

`ifdef FV_ISSUE_PASS
  p_issue_pass :
  assert property (@(posedge clk) !rst_n || !pass_late);
`else
  p_ready_wait :
  assert property (@(posedge clk) !rst_n || !wait_late);
`endif

endmodule
