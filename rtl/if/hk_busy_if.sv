// ============================================================================
// hk_busy_if.sv  Busy-way query from the pipeline to the trackers
// ============================================================================

// The pipeline presents a set in P2; busy and claimed return registered in
// P3. busy[w]: a tracker holds the line recorded in way w of the set.
// claimed[w]: a waiting miss has claimed way w. vic_line: in P4, the line in
// the way a miss would take, which is the recall or claim line of P5. The
// trackers search for it a cycle ahead. q_req, q_walk and q_tid name the
// P2 operation when it is an agent request or a walk set pass, whose recall
// ticket the trackers look up ahead of its decision.
interface hk_busy_if;
  import hk_pkg::*;

  logic      q_valid;
  set_t      q_set;
  way_mask_t busy;
  way_mask_t claimed;
  line_t     vic_line;
  logic      q_req;
  logic      q_walk;
  tid_t      q_tid;

  modport pipe(
      output q_valid,
      output q_set,
      input busy,
      input claimed,
      output vic_line,
      output q_req,
      output q_walk,
      output q_tid
  );
  modport trk(
      input q_valid,
      input q_set,
      output busy,
      output claimed,
      input vic_line,
      input q_req,
      input q_walk,
      input q_tid
  );
  modport mon(
      input q_valid,
      input q_set,
      input busy,
      input claimed,
      input vic_line,
      input q_req,
      input q_walk,
      input q_tid
  );
endinterface
