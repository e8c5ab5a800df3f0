// ============================================================================
// hk_msg_if.sv  Outbound message handshake into hk_egress
// ============================================================================

// A message header moves when valid and ready are both high. data carries the
// payload of messages that have one inline (AtomicResult); CompData takes its
// beats from hk_dbuf line hdr.htid. done pulses with done_tid when the last
// flit of a data message has left the block.
interface hk_msg_if;
  import hk_pkg::*;

  logic      valid;
  logic      ready;
  flit_hdr_t hdr;
  word_t     data;
  logic      done;
  tid_t      done_tid;

  modport src(output valid, output hdr, output data, input ready, input done, input done_tid);
  modport dst(input valid, input hdr, input data, output ready, output done, output done_tid);
  modport mon(input valid, input hdr, input data, input ready, input done, input done_tid);
endinterface
