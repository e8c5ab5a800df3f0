// ============================================================================
// hk_tb_filter_path.svh  Filter RAM array for error injection
// ============================================================================

// HK_FILTER_ROW(bank, group) names, as a path from tb_top, the row array of
// the filter RAM model that holds way group `group` of bank `bank`, indexed
// by row. The injection tests (dir_ecc, fenced_set) fail while it is undefined.
`define HK_FILTER_ROW(bank, group) \
  tb_top.u_dut.u_dir_pipe.g_bank[bank].g_group[group].u_ram.g_macro.g_row[0].g_col[0].g_tall.u_macro.mem
