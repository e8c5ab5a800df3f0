// ============================================================================
// hk_tb_commit_mon.sv  Directory commit monitor for the model
// ============================================================================

module hk_tb_commit_mon
  import hk_pkg::*;
  import hk_tb_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       valid,
    input tid_t       tid,
    input line_t      line,
    input dir_entry_t entry,
    input logic       vic_valid,
    input tid_t       vic_tid,
    input line_t      vic_line,
    input dir_entry_t vic_entry
);

  // Commit of the cycle for the I/O slot checker
  always_comb begin
    hook_valid     = rst_n && valid;
    hook_line      = line;
    hook_entry     = entry;
    hook_tid       = tid;
    hook_vic_valid = rst_n && vic_valid;
    hook_vic_line  = vic_line;
  end

  // The model decodes the raw sharer field of either variant
  bit [63:0] sharers;

  always @(posedge clk) begin
    if (rst_n && model_on) begin
      if (vic_valid) model_add(hkm_victim(cycle, longint'(vic_line), int'(vic_tid)));
      if (valid) begin
        sharers = 64'(entry.sharers);
        model_add(hkm_commit(
                  cycle, longint'(line), int'(entry.state), sharers, int'(entry.owner), int'(tid)));
      end
      if (valid && log_on)
        commit_log.push_back('{cycle: cycle, line: longint'(line), state: int'(entry.state),
                             owner: int'(entry.owner), victim: vic_valid,
                             victim_line: longint'(vic_line)});
    end
    if (rst_n && valid && hot_on && longint'(line) == hot_line)
      hot_commit_seen(int'(entry.owner), int'(entry.state));
  end

endmodule
