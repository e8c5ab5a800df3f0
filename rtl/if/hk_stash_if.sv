// ============================================================================
// hk_stash_if.sv  Stash enable and outcome counts
// ============================================================================
// enable is STASH_CTRL.ENABLE, sampled by the I/O unit at each AW handshake.
// Outcome pulses, one per stash request: drop_io for a request the I/O unit
// clears (stashing disabled, burst refused); acc, dec and drop from hk_race
// for an accepted, declined or dropped stash.
interface hk_stash_if;
  logic enable;
  logic drop_io;
  logic acc;
  logic dec;
  logic drop;
  modport maint(output enable, input drop_io, input acc, input dec, input drop);
  modport io(input enable, output drop_io);
  modport race(output acc, output dec, output drop);
  modport mon(input enable, input drop_io, input acc, input dec, input drop);
endinterface
