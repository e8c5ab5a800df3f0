// ============================================================================
// hk_snpjob_if.sv  Snoop jobs from hk_race to hk_snoop
// ============================================================================

// One job per tracker at a time. targets is the expanded agent vector. For
// forwards and SnpCopy targets has exactly one bit set. done[t] pulses when
// the last snoop of tracker t's job has left for hk_egress.
interface hk_snpjob_if;
  import hk_pkg::*;

  logic       valid;
  logic       ready;
  tid_t       tid;
  snp_kind_e  kind;
  agent_vec_t targets;
  line_t      line;
  agent_t     fwd_id;
  txn_t       fwd_txn;
  tid_mask_t  done;

  modport race(
      output valid,
      output tid,
      output kind,
      output targets,
      output line,
      output fwd_id,
      output fwd_txn,
      input ready,
      input done
  );
  modport snp(
      input valid,
      input tid,
      input kind,
      input targets,
      input line,
      input fwd_id,
      input fwd_txn,
      output ready,
      output done
  );
  modport mon(
      input valid,
      input tid,
      input kind,
      input targets,
      input line,
      input fwd_id,
      input fwd_txn,
      input ready,
      input done
  );
endinterface
