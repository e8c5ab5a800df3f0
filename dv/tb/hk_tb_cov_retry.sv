// ============================================================================
// hk_tb_cov_retry.sv  Cover points on Retry and credit grants
// ============================================================================

module hk_tb_cov_retry
  import hk_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              req_valid,
    input logic              req_credit,
    input logic    [TID_W:0] gen_free,
    input logic              admit,
    input logic              rsp_valid,
    input logic              rsp_ready,
    input opcode_e           rsp_opcode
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

endmodule
