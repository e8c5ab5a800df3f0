// ============================================================================
// hk_commit_if.sv  Directory commits seen by the bound monitor
// ============================================================================

// One pulse per line whose entry changes in P6: the operation's line with its
// new entry, and in the same cycle, on the vic_* fields, a victim line that
// leaves the filter (its entry becomes I).
// Only the bound monitor reads these signals.
/* verilator lint_off UNUSEDSIGNAL */
interface hk_commit_if;
  import hk_pkg::*;

  logic       valid;
  tid_t       tid;
  line_t      line;
  dir_entry_t entry;
  logic       vic_valid;
  tid_t       vic_tid;
  line_t      vic_line;
  dir_entry_t vic_entry;

  modport pipe(
      output valid,
      output tid,
      output line,
      output entry,
      output vic_valid,
      output vic_tid,
      output vic_line,
      output vic_entry
  );
  modport mon(
      input valid,
      input tid,
      input line,
      input entry,
      input vic_valid,
      input vic_tid,
      input vic_line,
      input vic_entry
  );
endinterface
/* verilator lint_on UNUSEDSIGNAL */
