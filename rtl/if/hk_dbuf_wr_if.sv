// ============================================================================
// hk_dbuf_wr_if.sv  Data buffer write port
// ============================================================================

// A beat is written when valid and ready are both high. kind orders writers:
// DW_MEM never overwrites a beat written with DW_AGENT since the line was
// opened. line_open clears that mark and the line's poison for tracker tid.
interface hk_dbuf_wr_if;
  import hk_pkg::*;

  logic     valid;
  logic     ready;
  tid_t     tid;
  logic     beat;
  beat_t    data;
  logic     poison;
  dw_kind_e kind;

  modport src(
      output valid,
      output tid,
      output beat,
      output data,
      output poison,
      output kind,
      input ready
  );
  modport dst(
      input valid,
      input tid,
      input beat,
      input data,
      input poison,
      input kind,
      output ready
  );
  modport mon(
      input valid,
      input tid,
      input beat,
      input data,
      input poison,
      input kind,
      input ready
  );
endinterface
