// ============================================================================
// hk_tb_cov_retry.sv  Cover points on the partition, Retry and grants
// ============================================================================

module hk_tb_cov_retry
  import hk_pkg::*;
#(
    parameter int QCNT_W = $clog2(NUM_AGENTS * MAX_AGENT_REQ + 1)
) (
    input logic clk,
    input logic rst_n,

    // ---- Requests and answers ---------------------------------------------------------
    input logic     req_valid,
    input logic     req_credit,
    input cls_t     req_cls,
    input trk_cnt_t gen_free,
    input logic     admit,
    input logic     unc_admit,
    input logic     retry,
    input logic     cred_err,
    input logic     err_spend,
    input logic     grant,
    input cls_t     pick_cls,
    input logic     rec_gen,
    input logic     rsp_valid,
    input logic     rsp_ready,
    input opcode_e  rsp_opcode,

    // ---- Partition --------------------------------------------------------------------
    input logic                  elig_any,
    input logic                  kept_ok   [NUM_CLS],
    input logic                  shared_ok [NUM_CLS],
    input logic                  shared_gt0,
    input logic     [QCNT_W-1:0] queued    [NUM_CLS],
    input trk_cnt_t              reserve   [NUM_CLS],
    input trk_cnt_t              limit     [NUM_CLS]
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---- Full trackers, Retry and grants --------------------------------------------
  c_trackers_full :
  cover property (req_valid && gen_free == '0);
  c_retry_sent :
  cover property (rsp_valid && rsp_ready && rsp_opcode == OP_RETRY);
  c_grant_sent :
  cover property (rsp_valid && rsp_ready && rsp_opcode == OP_CREDIT_GRANT);
  c_credited_admit :
  cover property (req_valid && req_credit && admit);

  // ---- Kept and shared allocations per class ----------------------------------------
  // An uncredited allocation or a grant takes a kept tracker when its class
  // has one, else a shared one. Each class has its own points, because the
  // coverage database merges the points of a generate loop.
  logic [NUM_CLS-1:0] alloc_kept;
  logic [NUM_CLS-1:0] alloc_shared;
  logic [NUM_CLS-1:0] grant_kept;
  logic [NUM_CLS-1:0] grant_shared;

  always_comb begin
    for (int c = 0; c < NUM_CLS; c++) begin
      alloc_kept[c]   = unc_admit && req_cls == cls_t'(c) && kept_ok[c];
      alloc_shared[c] = unc_admit && req_cls == cls_t'(c) && !kept_ok[c];
      grant_kept[c]   = grant && pick_cls == cls_t'(c) && kept_ok[c];
      grant_shared[c] = grant && pick_cls == cls_t'(c) && !kept_ok[c];
    end
  end

  c_alloc_kept_0 :
  cover property (alloc_kept[0]);
  c_alloc_kept_1 :
  cover property (alloc_kept[1]);
  c_alloc_kept_2 :
  cover property (alloc_kept[2]);
  c_alloc_kept_3 :
  cover property (alloc_kept[3]);

  c_alloc_shared_0 :
  cover property (alloc_shared[0]);
  c_alloc_shared_1 :
  cover property (alloc_shared[1]);
  c_alloc_shared_2 :
  cover property (alloc_shared[2]);
  c_alloc_shared_3 :
  cover property (alloc_shared[3]);

  c_grant_kept_0 :
  cover property (grant_kept[0]);
  c_grant_kept_1 :
  cover property (grant_kept[1]);
  c_grant_kept_2 :
  cover property (grant_kept[2]);
  c_grant_kept_3 :
  cover property (grant_kept[3]);

  c_grant_shared_0 :
  cover property (grant_shared[0]);
  c_grant_shared_1 :
  cover property (grant_shared[1]);
  c_grant_shared_2 :
  cover property (grant_shared[2]);
  c_grant_shared_3 :
  cover property (grant_shared[3]);

  // ---- Refusals ---------------------------------------------------------------------
  logic own_ok;

  assign own_ok = kept_ok[req_cls] | shared_ok[req_cls];

  c_refuse_queued :
  cover property (retry && queued[req_cls] != '0);
  c_refuse_owed :
  cover property (retry && queued[req_cls] == '0 && own_ok && elig_any);
  c_refuse_none :
  cover property (retry && queued[req_cls] == '0 && !kept_ok[req_cls] && !shared_gt0);
  c_refuse_limit :
  cover property (retry && queued[req_cls] == '0 && !kept_ok[req_cls] && shared_gt0
                  && !shared_ok[req_cls]);

  // ---- Register writes ----------------------------------------------------------------
  // A write is seen by the permissions one cycle after the registers change.
  logic     reg_moved;
  trk_cnt_t reserve_q  [NUM_CLS];
  trk_cnt_t limit_q    [NUM_CLS];
  logic     moved_q;
  logic     elig_any_q;

  always_comb begin
    reg_moved = 1'b0;
    for (int c = 0; c < NUM_CLS; c++) begin
      if (reserve[c] != reserve_q[c] || limit[c] != limit_q[c]) reg_moved = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLS; c++) begin
      reserve_q[c] <= reserve[c];
      limit_q[c]   <= limit[c];
    end
    moved_q    <= reg_moved;
    elig_any_q <= elig_any;
  end

  c_grant_after_write :
  cover property (grant && moved_q && !elig_any_q);

  // ---- Credit errors and recalls --------------------------------------------------------
  c_cred_wrong_spend :
  cover property (cred_err && err_spend);
  c_cred_none :
  cover property (cred_err && !err_spend);
  c_recall_shared :
  cover property (rec_gen);

endmodule
