// ============================================================================
// hk_evt_if.sv  Inbound response and data events
// ============================================================================

// Ingress to hk_race. rsp: one RSP-channel message (SnpResp, FwdAck, CompAck,
// StashAck), with its htid also one-hot in rsp_hot.
// dat: one data beat that has just been written into hk_dbuf. Both always
// accepted. probe: a beat with a data opcode that leaves the inbound buffer
// in this cycle. hk_race answers in the same cycle with dat_keep, and a beat
// without it is dropped unwritten. dat_hold keeps beats in the buffer.
interface hk_evt_if;
  import hk_pkg::*;

  logic      rsp_valid;
  flit_hdr_t rsp_hdr;
  tid_mask_t rsp_hot;
  logic      dat_valid;
  flit_hdr_t dat_hdr;
  logic      probe_valid;
  flit_hdr_t probe_hdr;
  logic      dat_keep;
  logic      dat_hold;

  modport src(
      output rsp_valid,
      output rsp_hdr,
      output rsp_hot,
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
      input rsp_hot,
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
      input rsp_hot,
      input dat_valid,
      input dat_hdr,
      input probe_valid,
      input probe_hdr,
      input dat_keep,
      input dat_hold
  );
endinterface
