// ============================================================================
// hk_err_if.sv  Error reports from a unit to the error log
// ============================================================================

// One record per cycle at most, never held off: the log counts every report
// and queues what fits.
interface hk_err_if;
  import hk_pkg::*;

  logic     valid;
  err_rec_t rec;

  modport src(output valid, output rec);
  modport dst(input valid, input rec);
  modport mon(input valid, input rec);
endinterface
