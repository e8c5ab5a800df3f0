// ============================================================================
// hk_mem_if.sv  Commands to hk_mem and their completions
// ============================================================================

// Reads: rd0 from the pipeline in P2 (speculative, with the lookup), rd1 from
// hk_race (a late read). Both are always taken; a tracker has at most one live
// read. drop discards tid's live read: its data will not be written and no
// rd_done follows. rd_done: both beats are in hk_dbuf, rd_poison says the line
// came back poisoned or with an error response.
// Writes: wr posts hk_dbuf line wr_tid to memory at wr_line; wr_posted pulses
// when the line is in the write buffer, where reads see it. Errors are
// reported with the line for the error log.
interface hk_mem_if;
  import hk_pkg::*;

  logic  rd0_valid;
  tid_t  rd0_tid;
  line_t rd0_line;
  logic  rd1_valid;
  tid_t  rd1_tid;
  line_t rd1_line;
  logic  drop_valid;
  tid_t  drop_tid;
  logic  rd_done;
  tid_t  rd_done_tid;
  logic  rd_poison;

  logic  wr_valid;
  logic  wr_ready;
  tid_t  wr_tid;
  line_t wr_line;
  logic  wr_posted;
  tid_t  wr_posted_tid;

  logic  rd_err;
  logic  wr_err;
  line_t err_line;

  modport pipe(output rd0_valid, output rd0_tid, output rd0_line);
  modport race(
      output rd1_valid,
      output rd1_tid,
      output rd1_line,
      output drop_valid,
      output drop_tid,
      input rd_done,
      input rd_done_tid,
      input rd_poison,
      output wr_valid,
      output wr_tid,
      output wr_line,
      input wr_ready,
      input wr_posted,
      input wr_posted_tid,
      input rd_err,
      input wr_err,
      input err_line
  );
  modport mem(
      input rd0_valid,
      input rd0_tid,
      input rd0_line,
      input rd1_valid,
      input rd1_tid,
      input rd1_line,
      input drop_valid,
      input drop_tid,
      output rd_done,
      output rd_done_tid,
      output rd_poison,
      input wr_valid,
      input wr_tid,
      input wr_line,
      output wr_ready,
      output wr_posted,
      output wr_posted_tid,
      output rd_err,
      output wr_err,
      output err_line
  );
endinterface
