// ============================================================================
// hk_tb_cov_log.sv  Cover points on error reports
// ============================================================================

module hk_tb_cov_log
  import hk_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     corr_valid,
    input err_rec_t corr_rec,
    input logic     fence_valid,
    input err_rec_t fence_rec,
    input logic     mem_valid,
    input err_rec_t mem_rec,
    input logic     in_valid,
    input err_rec_t in_rec,
    input logic     owner_valid,
    input err_rec_t owner_rec,
    input logic     stray_valid,
    input err_rec_t stray_rec
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---- Reports of each class ------------------------------------------------------
  localparam int SOURCES = 6;

  logic     src_valid[SOURCES];
  err_rec_t src_rec  [SOURCES];

  assign src_valid[0] = corr_valid;
  assign src_valid[1] = fence_valid;
  assign src_valid[2] = mem_valid;
  assign src_valid[3] = in_valid;
  assign src_valid[4] = owner_valid;
  assign src_valid[5] = stray_valid;
  assign src_rec[0]   = corr_rec;
  assign src_rec[1]   = fence_rec;
  assign src_rec[2]   = mem_rec;
  assign src_rec[3]   = in_rec;
  assign src_rec[4]   = owner_rec;
  assign src_rec[5]   = stray_rec;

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
      if (src_valid[s]) begin
        cls_seen[src_rec[s].cls] = 1'b1;
        if (src_rec[s].cls == ERR_PROTO) proto_seen[src_rec[s].detail] = 1'b1;
        if (src_rec[s].cls == ERR_CORR && src_rec[s].loc_valid)
          corr_group[int'(src_rec[s].way)/WAYS_PER_GROUP] = 1'b1;
        if (src_rec[s].cls == ERR_UNCORR && src_rec[s].loc_valid)
          uncorr_group[int'(src_rec[s].way)/WAYS_PER_GROUP] = 1'b1;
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
