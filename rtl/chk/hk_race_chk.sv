// ============================================================================
// hk_race_chk.sv  Assertions for protocol decisions and progress
// ============================================================================

module hk_race_chk
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---- P5 decision -------------------------------------------------------
    input logic        dec_valid,
    input lk_kind_e    dec_kind,
    input logic        dec_hit,
    /* verilator lint_off UNUSEDSIGNAL */  // only state and sharers are checked
    input dir_entry_t  dec_hit_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input alloc_kind_e dec_alloc_kind,
    input logic        wr_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input dir_entry_t  wr_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        replay,
    input logic        hold_valid,
    input logic        rc_valid,
    input logic        cl_valid,
    input logic        park_valid,
    input logic        retry_valid,
    input logic        inst_valid,
    input logic        set_req,
    input tid_t        req_tid,
    input logic        set_recall,
    input tid_t        recall_tid,
    input logic        late_read,

    // ---- Snoop jobs and acks -----------------------------------------------
    input logic      snp_valid,
    input logic      snp_ready,
    input tid_t      snp_tid,
    input snp_kind_e snp_kind,
    input sharers_t  snp_targets,
    input logic      snp_skip,
    input agent_t    snp_skip_id,
    input agent_t    snp_fwd_id,
    input tid_mask_t snp_done,
    input logic      load_valid,
    input ack_cnt_t  ack_load_cnt,

    // ---- Progress ----------------------------------------------------------
    input tid_mask_t busy,
    input tid_mask_t sending,
    input tid_mask_t ack_wait,
    input tid_mask_t dat_ok,
    input tid_mask_t rd_live,
    input logic      dat_valid_in,
    input tid_t      dat_htid,
    input logic      wr_posted,
    input tid_t      wr_posted_tid,
    input logic      dat_done,
    input tid_t      dat_done_tid,
    input logic      atom_done,
    input tid_t      atom_done_tid,

    // ---- Send queues and release -------------------------------------------
    input logic      rsp_valid,
    input logic      rsp_ready,
    input tid_t      rsp_tid,
    input logic      dat_valid,
    input logic      dat_ready,
    input tid_t      dat_tid,
    input logic      post_valid,
    input logic      wr_ready,
    input tid_t      post_tid,
    input logic      exec_valid,
    input logic      exec_ready,
    input tid_t      exec_tid,
    input logic      drop_valid,
    input tid_t      drop_tid,
    input tid_mask_t drop_grant,
    input logic      rel_valid [2],
    input tid_t      rel_tid   [2]
);

  // ---- Commits -------------------------------------------------------------
  a_commit_state :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> wr_entry.state != DIR_X)
  else $error("hk_race: commit with state X");

  a_commit_owner_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_en && wr_entry.state == DIR_E |-> sh_empty(
      wr_entry.sharers
  ))
  else $error("hk_race: commit makes an owner alongside sharers");

  a_commit_shared_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_en && wr_entry.state == DIR_S |-> !sh_empty(
      wr_entry.sharers
  ))
  else $error("hk_race: commit of S with no sharer");

  // Bits a state does not use are zero, so each entry has one encoding.
  a_commit_canonical :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_en |-> (wr_entry.state == DIR_E ? wr_entry.sharers == '0 : wr_entry.owner == '0)
                && (wr_entry.state != DIR_I || wr_entry == '0))
  else $error("hk_race: commit with a field its state does not use");

  a_replay_no_effect :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay |-> !wr_en && !hold_valid && !set_req && !set_recall && !inst_valid)
  else $error("hk_race: replayed operation has an effect");

  a_one_way_op :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({rc_valid, cl_valid, park_valid}))
  else $error("hk_race: more than one way operation in one cycle");

  a_retry_or_park :
  assert property (@(posedge clk) disable iff (!rst_n) !(retry_valid && park_valid))
  else $error("hk_race: replay and park together");

  // ---- Lookup results ------------------------------------------------------
  a_hit_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid && dec_hit |-> dec_hit_entry.state inside {DIR_S, DIR_E})
  else $error("hk_race: hit on an entry that is neither S nor E");

  a_kind_built :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid |-> dec_kind inside {LK_REQ, LK_INSTALL, LK_IO, LK_MAINT, LK_RELEASE})
  else $error("hk_race: operation kind %0d is not handled", dec_kind);

  a_install_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid && dec_kind == LK_INSTALL |->
      !dec_hit && dec_alloc_kind inside {ALLOC_EMPTY, ALLOC_VICTIM})
  else $error("hk_race: install pass with a hit or without its claimed way");

  // ---- Snoop jobs ----------------------------------------------------------
  a_job_targets :
  assert property (@(posedge clk) disable iff (!rst_n) snp_valid |-> sh_target_count(
      snp_targets, snp_skip, snp_skip_id
  ) != '0)
  else $error("hk_race: snoop job with no target");

  a_forward_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_valid && snp_kind != SNP_INV |->
      sh_count(
      snp_targets
  ) == ack_cnt_t'(1) && !snp_skip && (snp_kind == SNP_COPY || !sh_has(
      snp_targets, snp_fwd_id
  )))
  else $error("hk_race: forward to several agents or to the requester");

  a_skip_coarse :
  assert property (@(posedge clk) disable iff (!rst_n) snp_valid && snp_skip |-> sh_coarse(
      snp_targets
  ))
  else $error("hk_race: requester left out of a job that is not coarse");

  a_job_new :
  assert property (@(posedge clk) disable iff (!rst_n) snp_valid && snp_ready |-> !busy[snp_tid])
  else $error("hk_race: snoop job for tracker %0d, which is already decided", snp_tid);

  a_ack_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid |-> ack_load_cnt != '0 && ack_load_cnt <= ack_cnt_t'(NUM_AGENTS))
  else $error("hk_race: ack count of %0d loaded", ack_load_cnt);

  // ---- Set-up --------------------------------------------------------------
  // Each implication stands alone, because Verilator drops the disable iff of
  // a property joined with and, and the check then runs on random state.
  a_set_free_req :
  assert property (@(posedge clk) disable iff (!rst_n) set_req |-> !busy[req_tid])
  else $error("hk_race: decision for a tracker that is already decided");

  a_set_free_recall :
  assert property (@(posedge clk) disable iff (!rst_n) set_recall |-> !busy[recall_tid])
  else $error("hk_race: recall decision for a tracker that is already decided");

  a_set_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      set_req && set_recall |-> req_tid != recall_tid)
  else $error("hk_race: request and recall on one tracker");

  a_late_read_single :
  assert property (@(posedge clk) disable iff (!rst_n) late_read |-> !rd_live[req_tid])
  else $error("hk_race: second live read for tracker %0d", req_tid);

  // ---- Progress ------------------------------------------------------------
  a_free_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (~busy & (sending | ack_wait | dat_ok)) == '0)
  else $error("hk_race: free tracker with work pending");

  a_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dat_valid_in |-> dat_ok[dat_htid])
  else $error("hk_race: data beat for tracker %0d, which expects none", dat_htid);

  a_posted_expected :
  assert property (@(posedge clk) disable iff (!rst_n) wr_posted |-> sending[wr_posted_tid])
  else $error("hk_race: wr_posted for tracker %0d with no post", wr_posted_tid);

  a_data_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dat_done |-> sending[dat_done_tid])
  else $error("hk_race: CompData done for tracker %0d with no CompData", dat_done_tid);

  a_atom_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) atom_done |-> sending[atom_done_tid])
  else $error("hk_race: atomic done for tracker %0d with no atomic", atom_done_tid);

  a_drop_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(drop_grant))
  else $error("hk_race: drop pick is not one-hot");

  // ---- Send queues ---------------------------------------------------------
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp_tid
  ))
  else $error("hk_race: response withdrawn before it was taken");

  a_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_valid && !dat_ready |=> dat_valid && $stable(
      dat_tid
  ))
  else $error("hk_race: CompData withdrawn before it was taken");

  a_post_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      post_valid && !wr_ready |=> post_valid && $stable(
      post_tid
  ))
  else $error("hk_race: memory post withdrawn before it was taken");

  a_exec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      exec_valid && !exec_ready |=> exec_valid && $stable(
      exec_tid
  ))
  else $error("hk_race: atomic start withdrawn before it was taken");

  a_drop_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_valid |-> !(rel_valid[0] && rel_tid[0] == drop_tid) &&
      !(rel_valid[1] && rel_tid[1] == drop_tid))
  else $error("hk_race: tracker %0d released with its read being dropped", drop_tid);

  // ---- Release -------------------------------------------------------------
  tid_mask_t job_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open <= '0;
    end else begin
      job_open <= (job_open & ~snp_done) |
          ((snp_valid && snp_ready) ? tid_mask_t'(1) << snp_tid : '0);
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_rel
    a_release_clean :
    assert property (@(posedge clk) disable iff (!rst_n)
        rel_valid[k] |-> !busy[rel_tid[k]] && !sending[rel_tid[k]] && !ack_wait[rel_tid[k]])
    else $error("hk_race: tracker %0d released with work pending", rel_tid[k]);

    a_release_after_snoops :
    assert property (@(posedge clk) disable iff (!rst_n) rel_valid[k] |-> !job_open[rel_tid[k]])
    else $error("hk_race: tracker %0d released before its snoops left", rel_tid[k]);
  end

  a_release_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid[0] && rel_valid[1] |-> rel_tid[0] != rel_tid[1])
  else $error("hk_race: one tracker released twice in a cycle");

  // ---- Coverage ------------------------------------------------------------
  c_forward :
  cover property (@(posedge clk) disable iff (!rst_n)
      snp_valid && snp_ready && snp_kind != SNP_INV);

  c_install :
  cover property (@(posedge clk) disable iff (!rst_n) inst_valid);

  c_replay :
  cover property (@(posedge clk) disable iff (!rst_n) retry_valid);

  c_two_releases :
  cover property (@(posedge clk) disable iff (!rst_n) rel_valid[0] && rel_valid[1]);

endmodule
