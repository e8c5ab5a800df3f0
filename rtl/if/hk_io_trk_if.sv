// ============================================================================
// hk_io_trk_if.sv  I/O unit to tracker allocation
// ============================================================================

// req_*: an I/O operation asks for a general tracker; it holds the request
// until admit, which comes with the tracker's index in tid. opcode is
// OP_IO_READ, OP_IO_FULL or OP_IO_PART, and slot names the I/O slot. free
// returns the tracker of an I/O read once its R data has left; it is never
// given before that tracker's release. req_stash is the stash request of a
// write, already cleared when stashing is disabled or the burst is refused.
// req_qos is the operation's AxQOS and req_cls its class through the map.
// cls_ok (registered) says an I/O operation of each class may take a shared
// general tracker, so the I/O unit offers one of a class that can proceed.
// cls_wait (registered) says an operation of each class waits for a tracker
// and the same-ID rules let it ask, whether or not cls_ok lets it be offered.
interface hk_io_trk_if;
  import hk_pkg::*;

  logic       req_valid;
  line_t      req_line;
  opcode_e    req_opcode;
  io_slot_t   req_slot;
  stash_req_t req_stash;
  qos_t       req_qos;
  cls_t       req_cls;
  logic       cls_ok     [NUM_CLS];
  logic       cls_wait   [NUM_CLS];
  logic       admit;
  tid_t       tid;
  logic       free_valid;
  tid_t       free_tid;

  modport io(
      output req_valid,
      output req_line,
      output req_opcode,
      output req_slot,
      output req_stash,
      output req_qos,
      output req_cls,
      input cls_ok,
      output cls_wait,
      input admit,
      input tid,
      output free_valid,
      output free_tid
  );
  modport trk(
      input req_valid,
      input req_line,
      input req_opcode,
      input req_slot,
      input req_stash,
      input req_qos,
      input req_cls,
      output cls_ok,
      input cls_wait,
      output admit,
      output tid,
      input free_valid,
      input free_tid
  );
  modport mon(
      input req_valid,
      input req_line,
      input req_opcode,
      input req_slot,
      input req_stash,
      input req_qos,
      input req_cls,
      input cls_ok,
      input cls_wait,
      input admit,
      input tid,
      input free_valid,
      input free_tid
  );
endinterface
