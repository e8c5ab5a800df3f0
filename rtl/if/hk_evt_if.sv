// ============================================================================
// hk_evt_if.sv  Inbound response and data events
// ============================================================================

// Ingress to hk_race. rsp: one RSP-channel message (SnpResp, FwdAck, CompAck).
// dat: one data beat that has just been written into hk_dbuf. Both always
// accepted. probe: the data beat at the head of the inbound buffer, with a
// data opcode. hk_race answers in the same cycle: dat_keep to write it into
// hk_dbuf, else it is dropped unwritten, but not while dat_hold is set.
interface hk_evt_if;
  import hk_pkg::*;

  logic      rsp_valid;
  flit_hdr_t rsp_hdr;
  logic      dat_valid;
  flit_hdr_t dat_hdr;
  logic      probe_valid;
  flit_hdr_t probe_hdr;
  logic      dat_keep;
  logic      dat_hold;

  modport src(
      output rsp_valid,
      output rsp_hdr,
      output dat_valid,
      output dat_hdr,
      output probe_valid,
      output probe_hdr,
      input dat_keep,
      input dat_hold
  );
  modport dst(
      input rsp_valid,
      input rsp_hdr,
      input dat_valid,
      input dat_hdr,
      input probe_valid,
      input probe_hdr,
      output dat_keep,
      output dat_hold
  );
  modport mon(
      input rsp_valid,
      input rsp_hdr,
      input dat_valid,
      input dat_hdr,
      input probe_valid,
      input probe_hdr,
      input dat_keep,
      input dat_hold
  );
endinterface
