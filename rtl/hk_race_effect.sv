// ============================================================================
// hk_race_effect.sv  Registered side effects of the P5 decision
// ============================================================================

module hk_race_effect
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---- P5 decision -------------------------------------------------------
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

    // ---- Progress ----------------------------------------------------------
    input tid_mask_t want_drop,
    input tid_mask_t rd_live,
    input logic      rd_done,
    input tid_t      rd_done_tid,

    // ---- Tracker operations ------------------------------------------------
    output logic op_hold_q,
    output logic op_park_q,
    output logic op_replay_q,
    output logic op_inst_q,
    output tid_t op_tid_q,
    output tid_t op_req_tid_q,
    output tid_t op_aux_q,
    output set_t op_set_q,
    output way_t op_way_q,

    // ---- Ack count load ----------------------------------------------------
    output logic     load_valid,
    output tid_t     load_tid,
    output logic     loaded_valid,
    output tid_t     loaded_tid,
    output ack_cnt_t ack_cnt,

    // ---- Memory reads ------------------------------------------------------
    output logic      rd1_valid,
    output tid_t      rd1_tid,
    output line_t     rd1_line,
    output logic      drop_valid,
    output tid_t      drop_tid,
    output tid_mask_t drop_grant,
    output tid_mask_t drop_waiting,

    // ---- Owner error report ------------------------------------------------
    output logic     owner_err_valid,
    output err_rec_t owner_err_rec
);

  // ---- Tracker operations --------------------------------------------------
  // Holds, replays, parks and install ends reach the tracker a cycle after
  // P5, which keeps the decision off the tracker's phase registers. Recalls
  // and claims allocate in P5, because their answers feed the decision.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_hold_q    <= 1'b0;
      op_park_q    <= 1'b0;
      op_replay_q  <= 1'b0;
      op_inst_q    <= 1'b0;
      op_tid_q     <= '0;
      op_req_tid_q <= '0;
      op_aux_q     <= '0;
      op_set_q     <= '0;
      op_way_q     <= '0;
    end else begin
      op_hold_q    <= hold_valid;
      op_park_q    <= park_valid;
      op_replay_q  <= retry_valid;
      op_inst_q    <= inst_valid;
      op_tid_q     <= dec_tid;
      op_req_tid_q <= req_tid;
      op_aux_q     <= dec_aux_tid;
      op_set_q     <= hold_set;
      op_way_q     <= wr_way;
    end
  end

  // ---- Ack count load and late read ----------------------------------------
  // The ack count is loaded one cycle after the job, before any ack can arrive
  // (the first snoop leaves hk_egress two cycles after the job). ack_zero is
  // ignored for two cycles after a load, so a zero flag that trails the
  // counter by a cycle cannot end the wait early.
  sharers_t load_targets;
  logic     load_skip;
  agent_t   load_skip_id;
  logic     drop_any;
  tid_t     drop_pick;
  logic     drop_load;
  logic     drop_pend;
  tid_t     drop_pend_tid;
  logic     drop_pend_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_valid    <= 1'b0;
      load_tid      <= '0;
      load_targets  <= '0;
      load_skip     <= 1'b0;
      load_skip_id  <= '0;
      loaded_valid  <= 1'b0;
      loaded_tid    <= '0;
      rd1_valid     <= 1'b0;
      rd1_tid       <= '0;
      rd1_line      <= '0;
      drop_valid    <= 1'b0;
      drop_tid      <= '0;
      drop_pend     <= 1'b0;
      drop_pend_tid <= '0;
    end else begin
      load_valid   <= snp_valid && snp_ready && snp_kind == SNP_INV;
      load_tid     <= snp_tid;
      load_targets <= snp_targets;
      load_skip    <= snp_skip;
      load_skip_id <= snp_skip_id;
      loaded_valid <= load_valid;
      loaded_tid   <= load_tid;
      rd1_valid    <= late_read;
      rd1_tid      <= req_tid;
      rd1_line     <= req_line;
      drop_valid   <= drop_read || drop_pend_ok;
      drop_tid     <= drop_read ? req_tid : drop_pend_tid;
      drop_pend    <= drop_load || (drop_pend && drop_read && drop_pend_ok);
      if (drop_load) drop_pend_tid <= drop_pick;
      // SnpCopy waits for its one ack like an invalidation
      if (snp_valid && snp_ready && snp_kind == SNP_COPY) load_valid <= 1'b1;
    end
  end

  assign ack_cnt = sh_target_count(load_targets, load_skip, load_skip_id);

  // ---- Read drop pick ------------------------------------------------------
  // A read whose data is replaced by dirty snoop data is dropped when the P5
  // drop leaves the port free. The pick waits in a register for that, so the
  // P5 decision stays off the pick. A waiting drop whose read has finished
  // is discarded, because its tracker may be released and reused. The lowest
  // tracker goes first: a drop only saves time, and a read left waiting
  // still ends with its rd_done.
  tid_mask_t drop_first;

  assign drop_any     = want_drop != '0;
  assign drop_first   = want_drop & ~(tid_spread_up(want_drop) << 1);
  assign drop_grant   = drop_first;
  assign drop_load    = drop_any && !drop_pend;
  assign drop_waiting = tid_bit(drop_pend, drop_pend_tid);

  always_comb begin
    drop_pick = '0;
    for (int t = 0; t < NUM_TRK; t++) begin
      if (drop_first[t]) drop_pick = drop_pick | tid_t'(unsigned'(t));
    end
  end

  assign drop_pend_ok = drop_pend && rd_live[drop_pend_tid]
      && !(rd_done && rd_done_tid == drop_pend_tid);

  // ---- Owner error report --------------------------------------------------
  line_t  owner_err_line;
  agent_t owner_err_src;

  always_ff @(posedge clk) begin
    if (!rst_n) owner_err_valid <= 1'b0;
    else owner_err_valid <= owner_error;
  end

  always_ff @(posedge clk) begin
    if (owner_error) begin
      owner_err_line <= dec_line;
      owner_err_src  <= dec_src;
    end
  end

  always_comb begin
    owner_err_rec           = '0;
    owner_err_rec.cls       = ERR_PROTO;
    owner_err_rec.detail    = PE_OWNER;
    owner_err_rec.line      = owner_err_line;
    owner_err_rec.src_valid = 1'b1;
    owner_err_rec.src       = ERR_SRC_W'(owner_err_src);
  end

endmodule
