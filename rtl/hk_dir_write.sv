// ============================================================================
// hk_dir_write.sv  Filter row write-back and commit report
// ============================================================================

module hk_dir_write
  import hk_pkg::*;
#(
    localparam int GROUP_W = WAYS_PER_GROUP * ENTRY_RAW_W
) (
    input  logic                     valid,
    input  lk_op_t                   op,
    input  entry_raw_t [   WAYS-1:0] fixed,
    input  way_mask_t                uncorrectable,
    input  logic                     wr_en,
    input  way_t                     wr_way,
    input  dir_entry_t               wr_entry,
    input  tid_t                     vic_tid,
    output logic       [GROUP_W-1:0] group_data      [WAY_GROUPS],
    output logic                     commit_valid,
    output tid_t                     commit_tid,
    output line_t                    commit_line,
    output dir_entry_t               commit_entry,
    output logic                     commit_vic_valid,
    output tid_t                     commit_vic_tid,
    output line_t                    commit_vic_line,
    output dir_entry_t               commit_vic_entry
);

  // ---- New entry code ------------------------------------------------------
  entry_raw_t wr_code;

  hk_secded_enc #(
      .DATA_W (ENTRY_W),
      .CHECK_W(ECC_W)
  ) u_enc (
      .data(wr_entry),
      .code(wr_code)
  );

  way_mask_t wr_select;

  assign wr_select = wr_en ? (way_mask_t'(1) << wr_way) : '0;

  // ---- Row data ------------------------------------------------------------
  // Ways the pass does not write keep the word P4 left in fixed: corrected,
  // rewritten as a fence entry, cleared, or unchanged.
  for (genvar g = 0; g < WAY_GROUPS; g++) begin : g_group
    for (genvar k = 0; k < WAYS_PER_GROUP; k++) begin : g_slot
      localparam int W = g * WAYS_PER_GROUP + k;

      assign group_data[g][k*ENTRY_RAW_W+:ENTRY_RAW_W] = wr_select[W] ? wr_code : fixed[W];
    end
  end

  // ---- Commit --------------------------------------------------------------
  dir_entry_t old_entry;
  logic       old_holds;

  always_comb begin
    old_entry = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (wr_select[w]) old_entry = old_entry | dir_entry_t'(fixed[w][ENTRY_RAW_W-1:ECC_W]);
    end
  end

  assign old_holds = ((wr_select & uncorrectable) == '0)
      && (old_entry.state == DIR_S || old_entry.state == DIR_E);

  // A walk recall commits the recalled line with its recall tracker.
  logic  is_walk;
  line_t old_line;

  assign is_walk = op.kind == LK_MAINT;
  assign old_line = make_line(old_entry.tag, line_set(op.line), line_slice(op.line));

  assign commit_valid = valid && wr_en;
  assign commit_tid = (op.kind == LK_INSTALL) ? op.aux_tid : is_walk ? vic_tid : op.tid;
  assign commit_line = (op.kind == LK_INSTALL) ? op.aux_line : is_walk ? old_line : op.line;
  assign commit_entry = wr_entry;
  assign commit_vic_valid = commit_valid && !is_walk && old_holds && (old_entry.tag != line_tag(
      commit_line
  ));
  assign commit_vic_tid = vic_tid;
  assign commit_vic_line = old_line;
  assign commit_vic_entry = old_entry;

  logic unused_op;
  assign unused_op = ^{op.opcode, op.src, op.claim_way, op.mop, op.skip, op.stash};

endmodule
