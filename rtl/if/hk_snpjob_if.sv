// ============================================================================
// hk_snpjob_if.sv  Snoop jobs from hk_race to hk_snoop
// ============================================================================

// One job per tracker at a time. targets is in the sharer field's encoding
// (sh_targets expands it), and skip leaves out agent skip_id, the requester,
// where the field cannot drop it. For forwards and SnpCopy targets holds
// exactly one agent. Where they are used, line equals tracker tid's line,
// fwd_id and skip_id its src and fwd_txn its txn, and these hold until the
// job is done, so hk_snoop may read them from the tracker instead. done[t]
// pulses when the last snoop of tracker t's job has left for hk_egress.
interface hk_snpjob_if;
  import hk_pkg::*;

  logic      valid;
  logic      ready;
  tid_t      tid;
  snp_kind_e kind;
  sharers_t  targets;
  logic      skip;
  agent_t    skip_id;
  line_t     line;
  agent_t    fwd_id;
  txn_t      fwd_txn;
  tid_mask_t done;

  modport race(
      output valid,
      output tid,
      output kind,
      output targets,
      output skip,
      output skip_id,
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
      input skip,
      input skip_id,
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
      input skip,
      input skip_id,
      input line,
      input fwd_id,
      input fwd_txn,
      input ready,
      input done
  );
endinterface
