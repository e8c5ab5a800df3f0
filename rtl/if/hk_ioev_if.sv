// ============================================================================
// hk_ioev_if.sv  Progress events between hk_race and the I/O unit
// ============================================================================

// ev: tracker ev_tid's I/O operation has its lookup result. A read's data is
// complete in hk_dbuf; a write's acks and background data are in, so its
// bytes may be merged. ev_fail: a miss in a fenced set, with no data and
// nothing to merge. rel: copies of the tracker release ports. vis: a stashing
// write is visible but keeps its tracker until the stash is answered; an
// ordinary write is visible at its release. merged: the I/O unit has written
// the whole line of tracker merged_tid into hk_dbuf, and merged_poison is that
// line's poison.
interface hk_ioev_if;
  import hk_pkg::*;

  logic ev_valid;
  tid_t ev_tid;
  logic ev_fail;
  logic rel_valid     [2];
  tid_t rel_tid       [2];
  logic vis_valid;
  tid_t vis_tid;
  logic merged_valid;
  tid_t merged_tid;
  logic merged_poison;

  modport race(
      output ev_valid,
      output ev_tid,
      output ev_fail,
      output rel_valid,
      output rel_tid,
      output vis_valid,
      output vis_tid,
      input merged_valid,
      input merged_tid,
      input merged_poison
  );
  modport io(
      input ev_valid,
      input ev_tid,
      input ev_fail,
      input rel_valid,
      input rel_tid,
      input vis_valid,
      input vis_tid,
      output merged_valid,
      output merged_tid,
      output merged_poison
  );
  modport mon(
      input ev_valid,
      input ev_tid,
      input ev_fail,
      input rel_valid,
      input rel_tid,
      input vis_valid,
      input vis_tid,
      input merged_valid,
      input merged_tid,
      input merged_poison
  );
endinterface
