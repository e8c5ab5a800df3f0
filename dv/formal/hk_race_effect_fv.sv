// ============================================================================
// hk_race_effect_fv.sv  Formal harness of the read drop port
// ============================================================================

module hk_race_effect_fv
  import hk_pkg::*;
(
    input logic clk,

    // P5 drop
    input logic drop_read,
    input tid_t req_tid,

    // Tracker progress
    input tid_mask_t want_drop,
    input tid_mask_t rd_live,
    input logic      rd_done,
    input tid_t      rd_done_tid
);

  // ---- Reset ------------------------------------------------------------------
  // One reset cycle at the start, then none.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // ---- Unit -------------------------------------------------------------------
  // The progress inputs are free, so every order of picks, P5 drops and read
  // ends is allowed, including ones the trackers never make. Tracker
  // operations, ack loads, late reads and the owner error report are not part
  // of this proof.
  logic drop_valid;
  tid_t drop_tid;

  hk_race_effect u_effect (
      .clk            (clk),
      .rst_n          (rst_n),
      .dec_tid        ('0),
      .dec_aux_tid    ('0),
      .dec_line       ('0),
      .dec_src        ('0),
      .hold_valid     (1'b0),
      .hold_set       ('0),
      .wr_way         ('0),
      .park_valid     (1'b0),
      .retry_valid    (1'b0),
      .inst_valid     (1'b0),
      .owner_error    (1'b0),
      .snp_valid      (1'b0),
      .snp_ready      (1'b0),
      .snp_tid        ('0),
      .snp_kind       (SNP_INV),
      .snp_targets    ('0),
      .snp_skip       (1'b0),
      .snp_skip_id    ('0),
      .late_read      (1'b0),
      .drop_read      (drop_read),
      .req_tid        (req_tid),
      .req_line       ('0),
      .want_drop      (want_drop),
      .rd_live        (rd_live),
      .rd_done        (rd_done),
      .rd_done_tid    (rd_done_tid),
      .op_hold_q      (),
      .op_park_q      (),
      .op_replay_q    (),
      .op_inst_q      (),
      .op_tid_q       (),
      .op_req_tid_q   (),
      .op_aux_q       (),
      .op_set_q       (),
      .op_way_q       (),
      .load_valid     (),
      .load_tid       (),
      .loaded_valid   (),
      .loaded_tid     (),
      .ack_cnt        (),
      .rd1_valid      (),
      .rd1_tid        (),
      .rd1_line       (),
      .drop_valid     (drop_valid),
      .drop_tid       (drop_tid),
      .drop_grant     (),
      .drop_waiting   (),
      .owner_err_valid(),
      .owner_err_rec  ()
  );

  // ---- Previous cycle -----------------------------------------------------------
  // The same rules as the bound checker, with the previous cycle kept in
  // registers, because the proofs take one expression a property. A waiting
  // drop is live while its tracker holds the read and no rd_done for that
  // read is seen.
  logic drop_pend;
  tid_t drop_pend_tid;
  logic wait_live;
  logic run_q;
  logic p5_drop_q;
  tid_t p5_tid_q;
  logic wait_live_q;
  tid_t wait_tid_q;

  assign drop_pend     = u_effect.drop_pend;
  assign drop_pend_tid = u_effect.drop_pend_tid;
  assign wait_live     = drop_pend && rd_live[drop_pend_tid]
      && !(rd_done && rd_done_tid == drop_pend_tid);

  always_ff @(posedge clk) begin
    run_q       <= rst_n;
    p5_drop_q   <= drop_read;
    p5_tid_q    <= req_tid;
    wait_live_q <= wait_live;
    wait_tid_q  <= drop_pend_tid;
  end

  // ---- Properties ---------------------------------------------------------------
  p_drop_p5_first :
  assert property (@(posedge clk)
    !rst_n || !run_q || !p5_drop_q || (drop_valid && drop_tid == p5_tid_q));

  p_drop_wait_leave :
  assert property (@(posedge clk)
    !rst_n || !run_q || !wait_live_q || (drop_pend && drop_pend_tid == wait_tid_q)
    || (drop_valid && drop_tid == wait_tid_q));

  p_drop_sent_live :
  assert property (@(posedge clk)
    !rst_n || !run_q || !drop_valid || p5_drop_q || (wait_live_q && drop_tid == wait_tid_q));

endmodule
