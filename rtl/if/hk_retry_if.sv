// ============================================================================
// hk_retry_if.sv  Admission and credit grants inside the trackers
// ============================================================================

// req_*: the request presented to the trackers this cycle, driven only while
// req_ready is high; req_cls is its class (the map's for an uncredited
// request, the grant's for a credited one). admit: allocate a general tracker
// for it (otherwise it is retried, or answered with an error Comp when bad or
// credited without a grant of its class). gen_free: free general trackers,
// registered. gen_rel: general trackers freed in this cycle (releases and the
// I/O free). rec_gen: a recall takes a free general tracker in this cycle.
// rel_*: the releases that end a class's hold, two from the tracker releases
// and the last from the I/O free, with the class and kind of the tracker.
// gen_ok: a recall may take a free general tracker in this cycle (no grant
// owed and a shared tracker left after the admission in the same cycle).
// io_want: an I/O operation of each class waits for a tracker, registered in
// the I/O unit and kept while its offer is withdrawn. io_cls: the class of the
// operation offered. io_ok: it may take one now (shared_ok of its class, and
// its turn when grants are owed). io_valid: it takes the request port this
// cycle, and io_admit allocates it; I/O operations are never retried.
// io_want_ok: an operation that io_want reports may take a tracker now, its
// offer up or not. cls_ok: the registered shared permission of each class,
// offered to the I/O unit.
interface hk_retry_if;
  import hk_pkg::*;

  localparam int NUM_REL = 3;

  logic     req_valid;
  logic     req_bad;
  logic     req_credit;
  cls_t     req_cls;
  agent_t   req_src;
  txn_t     req_txn;
  addr_t    req_addr;
  logic     req_ready;
  logic     admit;
  logic     gen_ok;
  trk_cnt_t gen_free;
  trk_cnt_t gen_rel;
  logic     rec_gen;
  logic     rel_valid  [NUM_REL];
  logic     rel_io     [NUM_REL];
  cls_t     rel_cls    [NUM_REL];
  logic     io_want    [NUM_CLS];
  cls_t     io_cls;
  logic     io_valid;
  logic     io_ok;
  logic     io_admit;
  logic     io_want_ok;
  logic     cls_ok     [NUM_CLS];

  modport trk(
      output req_valid,
      output req_bad,
      output req_credit,
      output req_cls,
      output req_src,
      output req_txn,
      output req_addr,
      output gen_free,
      output gen_rel,
      output rec_gen,
      output rel_valid,
      output rel_io,
      output rel_cls,
      output io_want,
      output io_cls,
      output io_valid,
      input req_ready,
      input admit,
      input gen_ok,
      input io_ok,
      input io_admit,
      input io_want_ok,
      input cls_ok
  );
  modport rty(
      input req_valid,
      input req_bad,
      input req_credit,
      input req_cls,
      input req_src,
      input req_txn,
      input req_addr,
      input gen_free,
      input gen_rel,
      input rec_gen,
      input rel_valid,
      input rel_io,
      input rel_cls,
      input io_want,
      input io_cls,
      input io_valid,
      output req_ready,
      output admit,
      output gen_ok,
      output io_ok,
      output io_admit,
      output io_want_ok,
      output cls_ok
  );
  modport mon(
      input req_valid,
      input req_bad,
      input req_credit,
      input req_cls,
      input req_src,
      input req_txn,
      input req_addr,
      input gen_free,
      input gen_rel,
      input rec_gen,
      input rel_valid,
      input rel_io,
      input rel_cls,
      input io_want,
      input io_cls,
      input io_valid,
      input req_ready,
      input admit,
      input gen_ok,
      input io_ok,
      input io_admit,
      input io_want_ok,
      input cls_ok
  );
endinterface
