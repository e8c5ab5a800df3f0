// ============================================================================
// hk_dbuf_rd_if.sv  Data buffer read port
// ============================================================================

// A request is taken when valid and ready are both high. rvalid, rdata and
// rpoison come exactly DBUF_RD_LAT cycles later. rpoison is the line's poison
// bit as the read sees it.
interface hk_dbuf_rd_if;
  import hk_pkg::*;

  logic  valid;
  logic  ready;
  tid_t  tid;
  logic  beat;
  logic  rvalid;
  beat_t rdata;
  logic  rpoison;

  modport src(
      output valid,
      output tid,
      output beat,
      input ready,
      input rvalid,
      input rdata,
      input rpoison
  );
  modport dst(
      input valid,
      input tid,
      input beat,
      output ready,
      output rvalid,
      output rdata,
      output rpoison
  );
  modport mon(
      input valid,
      input tid,
      input beat,
      input ready,
      input rvalid,
      input rdata,
      input rpoison
  );
endinterface
