// ============================================================================
// hk_tb_bind.sv  Testbench monitors bound into the design
// ============================================================================

bind hk_dir_pipe hk_tb_commit_mon u_tb_commit_mon (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid    (commit.valid),
    .tid      (commit.tid),
    .line     (commit.line),
    .entry    (commit.entry),
    .vic_valid(commit.vic_valid),
    .vic_tid  (commit.vic_tid),
    .vic_line (commit.vic_line),
    .vic_entry(commit.vic_entry)
);
