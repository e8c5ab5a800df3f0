// ============================================================================
// hk_atom_if.sv  Atomic execution requests
// ============================================================================

// opnd_*: the tracker stores an Atomic's operands when it allocates it.
// exec_*: hk_race starts the operation on hk_dbuf line exec_tid once the line
// is complete and every ack is in. hk_atomic writes the new word, sends the
// AtomicResult to hk_egress itself, and pulses done with done_tid when the
// new line is in hk_dbuf. exec_fail asks for a poisoned result of 0 with no
// change to the line (a miss in a fenced set).
interface hk_atom_if;
  import hk_pkg::*;

  logic           opnd_valid;
  tid_t           opnd_tid;
  opnd_t          opnd;

  logic           exec_valid;
  logic           exec_ready;
  tid_t           exec_tid;
  atom_op_e       exec_op;
  logic     [2:0] exec_word;
  agent_t         exec_dst;
  txn_t           exec_txn;
  addr_t          exec_addr;
  logic           exec_fail;
  logic           done;
  tid_t           done_tid;

  modport trk(output opnd_valid, output opnd_tid, output opnd);
  modport race(
      output exec_valid,
      output exec_tid,
      output exec_op,
      output exec_word,
      output exec_dst,
      output exec_txn,
      output exec_addr,
      output exec_fail,
      input exec_ready,
      input done,
      input done_tid
  );
  modport atom(
      input opnd_valid,
      input opnd_tid,
      input opnd,
      input exec_valid,
      input exec_tid,
      input exec_op,
      input exec_word,
      input exec_dst,
      input exec_txn,
      input exec_addr,
      input exec_fail,
      output exec_ready,
      output done,
      output done_tid
  );
endinterface
