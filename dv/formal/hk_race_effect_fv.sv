// ============================================================================
// hk_race_effect_fv.sv  Formal harness of the read drop port
// ============================================================================

module hk_race_effect_fv
  import hk_pkg::*;
(
    input logic clk,

    // P5 decision
    input tid_t      dec_tid,
    input tid_t      dec_aux_tid,
    input line_t     dec_line,
    input agent_t    dec_src,
    input logic      hold_valid,
    input set_t      hold_set,
    input way_t      wr_way,
    input logic      park_valid,
    input logic      retry_valid,
    input logic      inst_valid,
    input logic      owner_error,
    input logic      snp_valid,
    input logic      snp_ready,
    input tid_t      snp_tid,
    input snp_kind_e snp_kind,
    input sharers_t  snp_targets,
    input logic      snp_skip,
    input agent_t    snp_skip_id,
    input logic      late_read,
    input logic      drop_read,
    input tid_t      req_tid,
    input line_t     req_line,

    // Progress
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
  // The tracker progress inputs are free, so every order of picks, P5 drops
  // and read ends is allowed, including ones the trackers never make.
  logic      op_hold_q;
  logic      op_park_q;
  logic      op_replay_q;
  logic      op_inst_q;
  tid_t      op_tid_q;
  tid_t      op_req_tid_q;
  tid_t      op_aux_q;
  set_t      op_set_q;
  way_t      op_way_q;
  logic      load_valid;
  tid_t      load_tid;
  logic      loaded_valid;
  tid_t      loaded_tid;
  ack_cnt_t  ack_cnt;
  logic      rd1_valid;
  tid_t      rd1_tid;
  line_t     rd1_line;
  logic      drop_valid;
  tid_t      drop_tid;
  tid_mask_t drop_grant;
  tid_mask_t drop_waiting;
  logic      owner_err_valid;
  err_rec_t  owner_err_rec;

  hk_race_effect u_effect (
      .clk            (clk),
      .rst_n          (rst_n),
      .dec_tid        (dec_tid),
      .dec_aux_tid    (dec_aux_tid),
      .dec_line       (dec_line),
      .dec_src        (dec_src),
      .hold_valid     (hold_valid),
      .hold_set       (hold_set),
      .wr_way         (wr_way),
      .park_valid     (park_valid),
      .retry_valid    (retry_valid),
      .inst_valid     (inst_valid),
      .owner_error    (owner_error),
      .snp_valid      (snp_valid),
      .snp_ready      (snp_ready),
      .snp_tid        (snp_tid),
      .snp_kind       (snp_kind),
      .snp_targets    (snp_targets),
      .snp_skip       (snp_skip),
      .snp_skip_id    (snp_skip_id),
      .late_read      (late_read),
      .drop_read      (drop_read),
      .req_tid        (req_tid),
      .req_line       (req_line),
      .want_drop      (want_drop),
      .rd_live        (rd_live),
      .rd_done        (rd_done),
      .rd_done_tid    (rd_done_tid),
      .op_hold_q      (op_hold_q),
      .op_park_q      (op_park_q),
      .op_replay_q    (op_replay_q),
      .op_inst_q      (op_inst_q),
      .op_tid_q       (op_tid_q),
      .op_req_tid_q   (op_req_tid_q),
      .op_aux_q       (op_aux_q),
      .op_set_q       (op_set_q),
      .op_way_q       (op_way_q),
      .load_valid     (load_valid),
      .load_tid       (load_tid),
      .loaded_valid   (loaded_valid),
      .loaded_tid     (loaded_tid),
      .ack_cnt        (ack_cnt),
      .rd1_valid      (rd1_valid),
      .rd1_tid        (rd1_tid),
      .rd1_line       (rd1_line),
      .drop_valid     (drop_valid),
      .drop_tid       (drop_tid),
      .drop_grant     (drop_grant),
      .drop_waiting   (drop_waiting),
      .owner_err_valid(owner_err_valid),
      .owner_err_rec  (owner_err_rec)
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
