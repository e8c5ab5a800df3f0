// ============================================================================
// hk_lookup_if.sv  Lookup issue from the trackers to the pipeline
// ============================================================================

// Two candidates for P1 each cycle. q_*: a tracker entry ready to look up
// (wait-list successor, replay, install pass, parked miss). n_*: the request
// being allocated this cycle, offered before its CAM result is known; n_kill
// one cycle after n_take cancels it (line busy, Retry or error). The pipeline
// grants at most one of them with q_take or n_take in the same cycle. A
// candidate not taken is offered again later by the tracker.
interface hk_lookup_if;
  import hk_pkg::*;

  logic   q_valid;
  lk_op_t q_op;
  logic   q_take;
  logic   n_valid;
  lk_op_t n_op;
  logic   n_take;
  logic   n_kill;

  modport trk(
      output q_valid,
      output q_op,
      input q_take,
      output n_valid,
      output n_op,
      input n_take,
      output n_kill
  );
  modport pipe(
      input q_valid,
      input q_op,
      output q_take,
      input n_valid,
      input n_op,
      output n_take,
      input n_kill
  );
  modport mon(
      input q_valid,
      input q_op,
      input q_take,
      input n_valid,
      input n_op,
      input n_take,
      input n_kill
  );
endinterface
