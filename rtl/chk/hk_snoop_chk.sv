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
    input agent_vec_t job_targets,
    input logic       snp_valid,
    input logic       snp_ready,
    input flit_hdr_t  snp_hdr,
    input logic       active_valid_q,
    input tid_t       active_tid_q,
    input agent_vec_t active_targets_q,
    input logic       next_valid_q,
    input tid_t       next_tid_q,
    input tid_mask_t  stored_q
);

  // ---- Jobs ----------------------------------------------------------------
  a_job_single_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && (job_kind != SNP_INV) |-> $onehot(
      job_targets
  ))
  else $error("snoop: forward job for tracker %0d without exactly one target", job_tid);

  a_job_one_per_tracker :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> !stored_q[job_tid]
                    && !(next_valid_q && (next_tid_q == job_tid))
                    && !(active_valid_q && (active_tid_q == job_tid)))
  else $error("snoop: second job for tracker %0d", job_tid);

  // ---- Job slots -----------------------------------------------------------
  a_next_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_valid_q |-> !stored_q[next_tid_q]
                       && !(active_valid_q && (active_tid_q == next_tid_q)));

  a_active_unique :
  assert property (@(posedge clk) disable iff (!rst_n) active_valid_q |-> !stored_q[active_tid_q]);

  a_active_targets :
  assert property (@(posedge clk) disable iff (!rst_n) active_valid_q |-> (active_targets_q != '0));

  // A waiting job always has the one ahead of it prefetched, so the issue
  // slot never idles while work is queued.
  a_prefetch_full :
  assert property (@(posedge clk) disable iff (!rst_n) (stored_q != '0) |-> next_valid_q)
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
