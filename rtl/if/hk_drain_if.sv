// ============================================================================
// hk_drain_if.sv  Write buffer occupancy for walk completion
// ============================================================================

// pending: write buffer entries that hold a write. retire: entries whose
// write response is taken in this cycle.
interface hk_drain_if;
  localparam int ENTRIES = 16;

  logic [ENTRIES-1:0] pending;
  logic [ENTRIES-1:0] retire;

  modport src(output pending, output retire);
  modport dst(input pending, input retire);
endinterface
