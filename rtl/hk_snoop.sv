// ============================================================================
// hk_snoop.sv  Snoop fan-out and forwarding
// ============================================================================

module hk_snoop
  import hk_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          hk_snpjob_if.snp job,
          hk_trk_if.snp    trk,
          hk_msg_if.src    snp_out
);

  // A stored or prefetched job keeps only its kind and compact targets. Its
  // line, requester and txn are read from its tracker when it moves to the
  // issue slot. The tracker holds them until the job is done, and a job
  // reaches the issue slot through the prefetch slot at least a cycle after
  // hk_race issued it, when a recall tracker's fields are written.
  typedef struct packed {
    snp_kind_e kind;
    sharers_t  targets;
    logic      skip;
  } job_code_t;

  typedef struct packed {
    snp_kind_e kind;
    line_t     line;
    agent_t    fwd_id;
    txn_t      fwd_txn;
  } job_info_t;

  // ---- Helpers -------------------------------------------------------------
  function automatic agent_vec_t agent_prefix_or(agent_vec_t x);
    agent_vec_t p;
    p = x;
    for (int s = 1; s < NUM_AGENTS; s = s * 2) p = p | (p << s);
    return p;
  endfunction

  // At most one agent left
  function automatic logic agent_single(agent_vec_t x);
    return (x & (agent_prefix_or(x) << 1)) == '0;
  endfunction

  function automatic opcode_e snoop_opcode(snp_kind_e kind);
    case (kind)
      SNP_FWD_S: return OP_SNP_FWD_SHARED;
      SNP_FWD_U: return OP_SNP_FWD_UNIQUE;
      SNP_COPY:  return OP_SNP_COPY;
      SNP_INV:   return OP_SNP_INV;
      default:   return OP_SNP_INV;
    endcase
  endfunction

  // peer is the requester: the agent a forward names, or the one an
  // invalidation leaves out. Only forwards carry it.
  function automatic job_info_t make_info(snp_kind_e kind, line_t line, agent_t peer, txn_t txn);
    logic fwd;
    job_info_t info;
    fwd          = kind inside {SNP_FWD_S, SNP_FWD_U};
    info.kind    = kind;
    info.line    = line;
    info.fwd_id  = fwd ? peer : '0;
    info.fwd_txn = fwd ? txn : '0;
    return info;
  endfunction

  // ---- Incoming job --------------------------------------------------------
  job_code_t  job_code;
  agent_t     job_peer;
  agent_vec_t job_targets;
  logic       job_live;
  logic       job_empty;

  assign job_code.kind    = job.kind;
  assign job_code.targets = job.targets;
  assign job_code.skip    = job.skip;
  assign job_peer         = (job.kind inside {SNP_FWD_S, SNP_FWD_U}) ? job.fwd_id : job.skip_id;
  assign job_targets      = sh_targets(job.targets, job.skip, job.skip_id);

  assign job_live         = job.valid && !sh_empty(job.targets);
  assign job_empty        = job.valid && sh_empty(job.targets);
  assign job.ready        = 1'b1;

  // ---- Job slots -----------------------------------------------------------
  // active_*: the job being sent, one target per cycle, with its targets
  // expanded. next_*: a job already taken from the store, still compact, so
  // the store's 64-way pick never sits in front of the tracker select or the
  // target expansion. next_hot_q names its tracker one-hot.
  logic       active_valid_q;
  tid_t       active_tid_q;
  job_info_t  active_info_q;
  agent_vec_t active_targets_q;
  logic       active_last_q;

  logic       next_valid_q;
  tid_t       next_tid_q;
  tid_mask_t  next_hot_q;
  job_code_t  next_code_q;

  tid_mask_t  stored_q;
  job_code_t  store_code_q     [NUM_TRK];
  tid_mask_t  done_q;

  // ---- Active job ----------------------------------------------------------
  // active_last_q marks the job's last target. It is kept as a flag, so the
  // link's ready does not wait for a search of the remaining targets.
  agent_vec_t active_first;
  agent_vec_t active_rest;
  agent_t     active_dst;
  logic       active_sent;
  logic       active_finish;
  logic       active_free;

  assign active_first = active_targets_q & ~(agent_prefix_or(active_targets_q) << 1);
  assign active_rest  = active_targets_q & ~active_first;

  always_comb begin
    active_dst = '0;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      if (active_first[a]) active_dst = active_dst | agent_t'(a);
    end
  end

  assign active_sent   = snp_out.valid && snp_out.ready;
  assign active_finish = active_sent && active_last_q;
  assign active_free   = !active_valid_q || active_finish;

  always_comb begin
    snp_out.hdr         = '0;
    snp_out.hdr.opcode  = snoop_opcode(active_info_q.kind);
    snp_out.hdr.dst     = active_dst;
    snp_out.hdr.htid    = active_tid_q;
    snp_out.hdr.addr    = line_addr(active_info_q.line);
    snp_out.hdr.fwd_id  = active_info_q.fwd_id;
    snp_out.hdr.fwd_txn = active_info_q.fwd_txn;
  end

  assign snp_out.valid = active_valid_q;
  assign snp_out.data  = '0;

  // ---- Store pick ----------------------------------------------------------
  // Round-robin over the stored jobs, with the grouped search of the tracker
  // picks. The pick is held in a select register, and the job is moved from
  // the store by that register, so the search and the 64-way job select do
  // not meet in one cycle.
  logic      stored_any;
  tid_mask_t pick;
  tid_t      pick_tid;
  logic      pick_any;
  logic      sel_valid_q;
  tid_mask_t sel_q;
  tid_t      sel_tid_q;
  logic      sel_load;
  job_code_t sel_code;
  logic      store_to_next;
  logic      job_to_store;

  hk_race_pick u_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(stored_q & ~sel_q),
      .take   (sel_load),
      .grant  (pick),
      .index  (pick_tid),
      .any    (pick_any)
  );

  assign stored_any = stored_q != '0;
  assign sel_load   = !sel_valid_q || store_to_next;

  // A job entering an empty store goes straight into the select register, so
  // a stored job is always selected and the prefetch slot never waits for
  // the search.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_valid_q <= 1'b0;
      sel_q       <= '0;
      sel_tid_q   <= '0;
    end else if (sel_load) begin
      if (pick_any) begin
        sel_valid_q <= 1'b1;
        sel_q       <= pick;
        sel_tid_q   <= pick_tid;
      end else begin
        sel_valid_q <= job_to_store;
        sel_q       <= job_to_store ? tid_mask_t'(1) << job.tid : '0;
        sel_tid_q   <= job.tid;
      end
    end
  end

  always_comb begin
    sel_code = '0;
    for (int t = 0; t < NUM_TRK; t++) begin
      if (sel_q[t]) sel_code = sel_code | store_code_q[t];
    end
  end

  // ---- Prefetched job's tracker fields -------------------------------------
  line_t      next_line;
  agent_t     next_peer;
  txn_t       next_txn;
  agent_vec_t next_targets;

  always_comb begin
    next_line = '0;
    next_peer = '0;
    next_txn  = '0;
    for (int t = 0; t < NUM_TRK; t++) begin
      if (next_hot_q[t]) begin
        next_line = next_line | trk.ent_line[t];
        next_peer = next_peer | trk.ent_src[t];
        next_txn  = next_txn | trk.ent_txn[t];
      end
    end
  end

  assign next_targets = sh_targets(next_code_q.targets, next_code_q.skip, next_peer);

  // ---- Moves ---------------------------------------------------------------
  // A new job skips the store only when nothing older waits, which keeps the
  // unloaded path at one cycle from job to snoop.
  logic next_to_active;
  logic next_free;
  logic job_to_active;
  logic job_to_next;

  assign next_to_active = active_free && next_valid_q;
  assign next_free      = !next_valid_q || next_to_active;
  assign store_to_next  = next_free && sel_valid_q;
  assign job_to_active  = job_live && active_free && !next_valid_q && !stored_any;
  assign job_to_next    = job_live && !job_to_active && next_free && !stored_any;
  assign job_to_store   = job_live && !job_to_active && !job_to_next;

  // ---- Store and completion ------------------------------------------------
  // A job with no target completes at once.
  tid_mask_t stored_next;
  tid_mask_t done_next;

  always_comb begin
    stored_next = stored_q;
    if (store_to_next) stored_next = stored_next & ~sel_q;
    if (job_to_store) stored_next[job.tid] = 1'b1;

    done_next = '0;
    if (active_finish) done_next[active_tid_q] = 1'b1;
    if (job_empty) done_next[job.tid] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_valid_q <= 1'b0;
      next_valid_q   <= 1'b0;
      stored_q       <= '0;
      done_q         <= '0;
    end else begin
      active_valid_q <= !active_free || next_valid_q || job_to_active;
      next_valid_q   <= !next_free || store_to_next || job_to_next;
      stored_q       <= stored_next;
      done_q         <= done_next;
    end
  end

  always_ff @(posedge clk) begin
    if (next_to_active) begin
      active_tid_q     <= next_tid_q;
      active_info_q    <= make_info(next_code_q.kind, next_line, next_peer, next_txn);
      active_targets_q <= next_targets;
      active_last_q    <= agent_single(next_targets);
    end else if (job_to_active) begin
      active_tid_q     <= job.tid;
      active_info_q    <= make_info(job.kind, job.line, job_peer, job.fwd_txn);
      active_targets_q <= job_targets;
      active_last_q    <= agent_single(job_targets);
    end else if (active_sent) begin
      active_targets_q <= active_rest;
      active_last_q    <= agent_single(active_rest);
    end

    if (store_to_next) begin
      next_tid_q  <= sel_tid_q;
      next_hot_q  <= sel_q;
      next_code_q <= sel_code;
    end else if (job_to_next) begin
      next_tid_q  <= job.tid;
      next_hot_q  <= tid_mask_t'(1) << job.tid;
      next_code_q <= job_code;
    end

    if (job_to_store) store_code_q[job.tid] <= job_code;
  end

  assign job.done = done_q;

endmodule
