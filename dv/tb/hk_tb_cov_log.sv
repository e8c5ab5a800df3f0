// ============================================================================
// hk_tb_cov_log.sv  Cover points on error reports
// ============================================================================

module hk_tb_cov_log
  import hk_pkg::*;
#(
    parameter int SOURCES = 7
) (
    input logic     clk,
    input logic     rst_n,
    input logic     rpt_valid[SOURCES],
    input err_rec_t rpt_rec  [SOURCES]
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---- Reports of each class ------------------------------------------------------
  logic [NUM_ERR_CLASSES-1:0] cls_seen;
  logic [                4:0] proto_seen;
  logic [     WAY_GROUPS-1:0] corr_group;
  logic [     WAY_GROUPS-1:0] uncorr_group;

  always_comb begin
    cls_seen     = '0;
    proto_seen   = '0;
    corr_group   = '0;
    uncorr_group = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (rpt_valid[s]) begin
        cls_seen[rpt_rec[s].cls] = 1'b1;
        if (rpt_rec[s].cls == ERR_PROTO) proto_seen[rpt_rec[s].detail] = 1'b1;
        if (rpt_rec[s].cls == ERR_CORR && rpt_rec[s].loc_valid)
          corr_group[int'(rpt_rec[s].way)/WAYS_PER_GROUP] = 1'b1;
        if (rpt_rec[s].cls == ERR_UNCORR && rpt_rec[s].loc_valid)
          uncorr_group[int'(rpt_rec[s].way)/WAYS_PER_GROUP] = 1'b1;
      end
    end
  end

  c_log_corr :
  cover property (cls_seen[ERR_CORR]);
  c_log_uncorr :
  cover property (cls_seen[ERR_UNCORR]);
  c_log_mem_rd :
  cover property (cls_seen[ERR_MEM_RD]);
  c_log_mem_wr :
  cover property (cls_seen[ERR_MEM_WR]);
  c_log_poison :
  cover property (cls_seen[ERR_POISON]);
  c_log_proto :
  cover property (cls_seen[ERR_PROTO]);
  c_log_fence :
  cover property (cls_seen[ERR_FENCE]);

  // ---- Protocol error kinds ---------------------------------------------------------
  c_proto_opcode :
  cover property (proto_seen[PE_OPCODE]);
  c_proto_slice :
  cover property (proto_seen[PE_SLICE]);
  c_proto_owner :
  cover property (proto_seen[PE_OWNER]);
  c_proto_stray :
  cover property (proto_seen[PE_STRAY]);
  c_proto_sender :
  cover property (proto_seen[PE_SENDER]);

  // ---- SECDED errors in each way group ------------------------------------------------
  c_single_bit_group0 :
  cover property (corr_group[0]);
  c_single_bit_group1 :
  cover property (corr_group[1]);
  c_single_bit_group2 :
  cover property (corr_group[2]);
  c_single_bit_group3 :
  cover property (corr_group[3]);
  c_double_bit_group0 :
  cover property (uncorr_group[0]);
  c_double_bit_group1 :
  cover property (uncorr_group[1]);
  c_double_bit_group2 :
  cover property (uncorr_group[2]);
  c_double_bit_group3 :
  cover property (uncorr_group[3]);

endmodule
