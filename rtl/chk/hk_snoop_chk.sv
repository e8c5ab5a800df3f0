// ============================================================================
// hk_snoop_chk.sv  Snoop job and issue assertions
// ============================================================================

module hk_snoop_chk
  import hk_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       job_valid,
    input tid_t       job_tid,
    input snp_kind_e  job_kind,
    input sharers_t   job_targets,
    input logic       job_skip,
    input agent_t     job_skip_id,
    input line_t      job_line,
    input agent_t     job_fwd_id,
    input txn_t       job_fwd_txn,
    input logic       snp_valid,
    input logic       snp_ready,
    input flit_hdr_t  snp_hdr,
    input logic       active_valid_q,
    input tid_t       active_tid_q,
    input agent_vec_t active_targets_q,
    input logic       active_last_q,
    input snp_kind_e  active_kind,
    input line_t      active_line,
    input agent_t     active_fwd_id,
    input txn_t       active_fwd_txn,
    input logic       next_valid_q,
    input tid_t       next_tid_q,
    input logic       sel_valid_q,
    input tid_t       sel_tid_q,
    input tid_mask_t  stored_q
);

  // ---- Jobs ----------------------------------------------------------------
  a_job_single_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && (job_kind != SNP_INV) |-> sh_count(
      job_targets
  ) == ack_cnt_t'(1) && !job_skip)
  else $error("snoop: forward job for tracker %0d without exactly one target", job_tid);

  a_job_one_per_tracker :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> !stored_q[job_tid]
                    && !(sel_valid_q && (sel_tid_q == job_tid))
                    && !(next_valid_q && (next_tid_q == job_tid))
                    && !(active_valid_q && (active_tid_q == job_tid)))
  else $error("snoop: second job for tracker %0d", job_tid);

  // ---- Tracker fields ------------------------------------------------------
  // A prefetched job reads its line, requester and txn from its tracker. They
  // must be the ones the job was issued with, and an agent left out is never
  // snooped.
  line_t  shadow_line   [NUM_TRK];
  agent_t shadow_fwd_id [NUM_TRK];
  txn_t   shadow_txn    [NUM_TRK];
  logic   shadow_skip   [NUM_TRK];
  agent_t shadow_skip_id[NUM_TRK];

  always_ff @(posedge clk) begin
    if (job_valid) begin
      shadow_line[job_tid]    <= job_line;
      shadow_fwd_id[job_tid]  <= job_fwd_id;
      shadow_txn[job_tid]     <= job_fwd_txn;
      shadow_skip[job_tid]    <= job_skip;
      shadow_skip_id[job_tid] <= job_skip_id;
    end
  end

  a_active_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_valid_q |-> active_line == shadow_line[active_tid_q])
  else $error("snoop: job of tracker %0d changed its line while waiting", active_tid_q);

  a_active_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_valid_q && active_kind != SNP_INV |->
      active_fwd_id == shadow_fwd_id[active_tid_q] && active_fwd_txn == shadow_txn[active_tid_q])
  else $error("snoop: forward of tracker %0d changed its requester while waiting", active_tid_q);

  a_active_skip :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_valid_q && shadow_skip[active_tid_q] |->
      !active_targets_q[shadow_skip_id[active_tid_q]])
  else $error("snoop: invalidation of tracker %0d snoops the agent it leaves out", active_tid_q);

  // ---- Job slots -----------------------------------------------------------
  // The selected job stays in the store until it moves to the prefetch slot.
  a_sel_stored :
  assert property (@(posedge clk) disable iff (!rst_n) sel_valid_q |-> stored_q[sel_tid_q])
  else $error("snoop: selected job of tracker %0d is not in the store", sel_tid_q);

  a_next_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_valid_q |-> !stored_q[next_tid_q]
                       && !(active_valid_q && (active_tid_q == next_tid_q)));

  a_active_unique :
  assert property (@(posedge clk) disable iff (!rst_n) active_valid_q |-> !stored_q[active_tid_q]);

  a_active_last :
  assert property (@(posedge clk) disable iff (!rst_n) active_valid_q |-> active_last_q == $onehot(
      active_targets_q
  ))
  else $error("snoop: last-target flag of tracker %0d is wrong", active_tid_q);

  a_active_targets :
  assert property (@(posedge clk) disable iff (!rst_n) active_valid_q |-> (active_targets_q != '0));

  // A waiting job always has the one ahead of it prefetched, so the issue
  // slot never idles while work is queued.
  a_prefetch_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_valid_q || (stored_q != '0) |-> next_valid_q)
  else $error("snoop: stored job with no prefetched job");

  a_prefetch_order :
  assert property (@(posedge clk) disable iff (!rst_n) next_valid_q |-> active_valid_q)
  else $error("snoop: prefetched job with the issue slot empty");

  // ---- Output handshake ----------------------------------------------------
  a_snp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_valid && !snp_ready |=> snp_valid && $stable(
      snp_hdr
  ))
  else $error("snoop: snoop changed while stalled");

endmodule
