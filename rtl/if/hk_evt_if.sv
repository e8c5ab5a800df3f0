// ============================================================================
// hk_evt_if.sv  Inbound response and data events
// ============================================================================

// Ingress to hk_race. rsp: one RSP-channel message (SnpResp, FwdAck, CompAck).
// dat: one data beat that has just been written into hk_dbuf. Both always
// accepted. dat_ok[t] says tracker t expects data: ingress drops beats for
// trackers that do not, and writes nothing for them.
interface hk_evt_if;
  import hk_pkg::*;

  logic      rsp_valid;
  flit_hdr_t rsp_hdr;
  logic      dat_valid;
  flit_hdr_t dat_hdr;
  tid_mask_t dat_ok;

  modport src(output rsp_valid, output rsp_hdr, output dat_valid, output dat_hdr, input dat_ok);
  modport dst(input rsp_valid, input rsp_hdr, input dat_valid, input dat_hdr, output dat_ok);
  modport mon(input rsp_valid, input rsp_hdr, input dat_valid, input dat_hdr, input dat_ok);
endinterface
