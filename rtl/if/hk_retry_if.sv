// ============================================================================
// hk_retry_if.sv  Admission and credit grants inside the trackers
// ============================================================================

// req_*: the request presented to the trackers this cycle, driven only while
// req_ready is high. admit: allocate a general tracker for it (otherwise it is
// retried, or answered with an error Comp when bad). gen_free: free general
// trackers, registered. gen_ok: a recall may take a free general tracker in
// this cycle (no grant owed and one free beyond the reserved ones, after the
// admission in the same cycle). io_want: an I/O operation waits for a
// tracker. io_ok: it may take one now (a free unreserved tracker, and its turn
// when grants are owed). io_valid: it takes the request port this cycle, and
// io_admit allocates it; I/O operations are never retried.
interface hk_retry_if;
  import hk_pkg::*;

  logic             req_valid;
  logic             req_bad;
  logic             req_credit;
  agent_t           req_src;
  txn_t             req_txn;
  addr_t            req_addr;
  logic             req_ready;
  logic             admit;
  logic             gen_ok;
  logic   [TID_W:0] gen_free;
  logic             io_want;
  logic             io_valid;
  logic             io_ok;
  logic             io_admit;

  modport trk(
      output req_valid,
      output req_bad,
      output req_credit,
      output req_src,
      output req_txn,
      output req_addr,
      output gen_free,
      output io_want,
      output io_valid,
      input req_ready,
      input admit,
      input gen_ok,
      input io_ok,
      input io_admit
  );
  modport rty(
      input req_valid,
      input req_bad,
      input req_credit,
      input req_src,
      input req_txn,
      input req_addr,
      input gen_free,
      input io_want,
      input io_valid,
      output req_ready,
      output admit,
      output gen_ok,
      output io_ok,
      output io_admit
  );
  modport mon(
      input req_valid,
      input req_bad,
      input req_credit,
      input req_src,
      input req_txn,
      input req_addr,
      input gen_free,
      input io_want,
      input io_valid,
      input req_ready,
      input admit,
      input gen_ok,
      input io_ok,
      input io_admit
  );
endinterface
