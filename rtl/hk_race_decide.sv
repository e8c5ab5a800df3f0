// ============================================================================
// hk_race_decide.sv  P5 protocol decision table
// ============================================================================

module hk_race_decide
  import hk_pkg::*;
(
    // ---- Lookup result -----------------------------------------------------
    input logic        valid,
    input lk_kind_e    kind,
    input mnt_op_e     mop,
    input tid_t        tid,
    input line_t       op_line,
    input opcode_e     op_opcode,
    input agent_t      op_src,
    input tid_t        aux_tid,
    input line_t       aux_line,
    input logic        hit,
    input way_t        hit_way,
    input dir_entry_t  hit_entry,
    input alloc_kind_e alloc_kind,
    input way_t        alloc_way,
    input dstate_e     alloc_state,
    input sharers_t    alloc_sharers,
    input agent_t      alloc_owner,
    input line_t       alloc_line,
    input logic        fenced,
    input stash_way_e  stash_way,
    input agent_t      stash_target,
    input way_t        claim_way,

    // ---- Tracker state -----------------------------------------------------
    input opcode_e   ent_opcode [NUM_TRK],
    input agent_t    ent_src    [NUM_TRK],
    input txn_t      ent_txn    [NUM_TRK],
    input tid_mask_t mem_in,
    input tid_mask_t rd_live,
    input logic      rd_done,
    input tid_t      rd_done_tid,
    input logic      rc_ok,
    input tid_t      rc_tid,
    input logic      cl_ok,
    input logic      wk_ok,
    input logic      wk_queued,
    input logic      snp_ready,

    // ---- Directory write ---------------------------------------------------
    output logic       wr_en,
    output way_t       wr_way,
    output dir_entry_t wr_entry,
    output logic       replay,
    output tid_t       vic_tid,

    // ---- Tracker operations ------------------------------------------------
    output logic hold_valid,
    output set_t hold_set,
    output way_t hold_way,
    output logic rc_valid,
    output logic stash_rc,
    output logic cl_valid,
    output logic park_valid,
    output logic retry_valid,
    output logic inst_valid,
    output logic wk_valid,
    output logic rec_need,

    // ---- Walk result -------------------------------------------------------
    output logic      walk_valid,
    output walk_res_e walk_res,
    output logic      owner_error,

    // ---- Stash and release pass --------------------------------------------
    output logic stash_drop,
    output logic pass_done,

    // ---- Snoop job ---------------------------------------------------------
    output logic      snp_valid,
    output tid_t      snp_tid,
    output snp_kind_e snp_kind,
    output sharers_t  snp_targets,
    output logic      snp_skip,
    output agent_t    snp_skip_id,
    output line_t     snp_line,
    output agent_t    snp_fwd_id,
    output txn_t      snp_fwd_txn,

    // ---- Memory reads ------------------------------------------------------
    output logic  read_reset,
    output logic  keep_read,
    output logic  late_read,
    output logic  drop_read,
    output line_t req_line,

    // ---- Progress set-up ---------------------------------------------------
    output logic    set_req,
    output tid_t    req_tid,
    output logic    set_recall,
    output tid_t    recall_tid,
    output logic    recall_job,
    output logic    plan_need_data,
    output logic    plan_acks,
    output logic    plan_fwd,
    output logic    plan_fwd_data,
    output logic    plan_comp_ack,
    output logic    plan_write_data,
    output logic    plan_wb_post,
    output logic    plan_send,
    output opcode_e plan_send_op,
    output logic    plan_send_err,
    output cstate_e plan_state,
    output logic    plan_poison,
    output logic    plan_exec,
    output logic    plan_exec_fail,
    output logic    plan_snp_post,
    output logic    plan_io,
    output logic    plan_io_merge,
    output logic    plan_io_fail,
    output logic    plan_stash
);

  // ---- Helpers -------------------------------------------------------------
  function automatic sharers_t holders(dstate_e state, sharers_t sharers, agent_t owner);
    if (state == DIR_E) return sh_one(owner);
    if (state == DIR_S) return sharers;
    return '0;
  endfunction

  function automatic dir_entry_t make_entry(tag_t tag, dstate_e state, sharers_t sharers,
                                            agent_t owner);
    dir_entry_t e;
    e.tag     = tag;
    e.state   = state;
    e.sharers = sharers;
    e.owner   = owner;
    return e;
  endfunction

  // ---- Operation -----------------------------------------------------------
  // A request pass decodes its own opcode and source. An install pass decides
  // the miss of the waiting request (aux_tid), whose fields come from the
  // tracker. Keeping that 64:1 select out of the control terms keeps the
  // replay and commit decisions shallow.
  logic   is_req;
  logic   is_inst;
  agent_t inst_src;
  logic   inst_clean_unique;
  agent_t fill_src;
  line_t  line;

  assign is_req  = valid && kind == LK_REQ;
  assign is_inst = valid && kind == LK_INSTALL;

  // Walk set passes carry their chosen way as an ALLOC_VICTIM. A queued walk
  // recall's own pass moves its line's entry into its tracker, or ends.
  logic is_walk;
  logic is_wrec;
  logic walk_cand;
  logic walk_now;
  logic wrec_go;
  logic wrec_wait;
  logic wrec_end;

  assign is_walk = valid && kind == LK_MAINT && mop inside {MNT_RANGE, MNT_SWEEP, MNT_CLEAR};
  assign is_wrec = valid && kind == LK_MAINT && mop == MNT_RECALL;
  assign walk_cand = is_walk && alloc_kind == ALLOC_VICTIM;
  assign wk_valid = walk_cand && snp_ready;
  assign walk_now = wk_valid && wk_ok && !wk_queued;
  assign wrec_go = is_wrec && hit && snp_ready;
  assign wrec_wait = is_wrec && hit && !snp_ready;
  assign wrec_end = is_wrec && !hit;

  assign walk_valid = is_walk;
  always_comb begin
    if (!walk_cand) walk_res = WR_NONE;
    else if (!wk_valid || !wk_ok) walk_res = WR_REFUSED;
    else if (wk_queued) walk_res = WR_QUEUED;
    else walk_res = WR_RECALLED;
  end
  assign req_tid           = is_inst ? aux_tid : tid;
  assign inst_src          = ent_src[aux_tid];
  assign inst_clean_unique = ent_opcode[aux_tid] == OP_CLEAN_UNIQUE;
  assign fill_src          = is_inst ? inst_src : op_src;
  assign line              = is_inst ? aux_line : op_line;
  assign req_line          = line;

  logic read_shared;
  logic read_unique;
  logic clean_unique;
  logic write_back;
  logic evict;
  logic atomic;
  logic is_read;

  assign read_shared  = op_opcode == OP_READ_SHARED;
  assign read_unique  = op_opcode == OP_READ_UNIQUE;
  assign clean_unique = op_opcode == OP_CLEAN_UNIQUE;
  assign write_back   = op_opcode == OP_WRITE_BACK;
  assign evict        = op_opcode == OP_EVICT;
  assign atomic       = op_opcode == OP_ATOMIC;
  assign is_read      = read_shared || read_unique || clean_unique;

  // I/O operations. An E owner gives a read its copy with SnpCopy, and a write
  // invalidates every holder. A miss in a fenced set is refused.
  logic is_io;
  logic io_read;
  logic io_part;
  logic io_write;
  logic io_fail;
  logic io_copy;
  logic io_inval;
  logic io_mem;
  logic io_data;

  assign is_io    = valid && kind == LK_IO;
  assign io_read  = is_io && op_opcode == OP_IO_READ;
  assign io_part  = is_io && op_opcode == OP_IO_PART;
  assign io_write = is_io && (op_opcode == OP_IO_FULL || op_opcode == OP_IO_PART);
  assign io_fail  = is_io && !hit && fenced;
  assign io_copy  = io_read && hit && hit_entry.state == DIR_E;
  assign io_inval = io_write && hit;
  assign io_mem   = io_read || io_part;
  assign io_data  = io_mem && !io_fail;

  // A stashing write commits E for its target in its hit way, an empty way or
  // a victim's way. A victim needs a recall tracker at once: a refusal drops
  // the stash rather than replaying the write, and so does every other way.
  logic st_hit;
  logic st_empty;
  logic st_victim;
  logic st_fill;
  logic st_take;
  logic st_keep;
  logic is_pass;

  assign st_hit    = io_write && stash_way == STASH_HIT;
  assign st_empty  = io_write && stash_way == STASH_EMPTY;
  assign stash_rc  = io_write && stash_way == STASH_VICTIM && snp_ready;
  assign st_victim = stash_rc && rc_ok;
  assign st_fill   = st_empty || stash_rc;
  assign st_take   = st_hit || st_fill;
  assign st_keep   = st_hit || st_empty || st_victim;
  assign is_pass   = valid && kind == LK_RELEASE;

  snp_kind_e fwd_kind;

  assign fwd_kind = read_shared ? SNP_FWD_S : SNP_FWD_U;

  // ---- Entry ---------------------------------------------------------------
  // A coarse entry records sharers only by group: is_sharer then means R may
  // hold the line, and only is_exact names R itself.
  logic     hit_s;
  logic     hit_e;
  logic     hit_coarse;
  logic     is_owner;
  logic     is_sharer;
  logic     is_exact;
  logic     recorded;
  sharers_t others;
  logic     others_any;

  assign hit_s      = hit && hit_entry.state == DIR_S;
  assign hit_e      = hit && hit_entry.state == DIR_E;
  assign hit_coarse = hit_s && sh_coarse(hit_entry.sharers);
  assign is_owner   = hit_e && hit_entry.owner == op_src;
  assign is_sharer  = hit_s && sh_has(hit_entry.sharers, op_src);
  assign is_exact   = hit_s && sh_exact(hit_entry.sharers, op_src);
  assign recorded   = is_owner || is_sharer;
  assign others     = sh_remove(hit_entry.sharers, op_src);
  assign others_any = !sh_empty(others);

  // ---- Actions -------------------------------------------------------------
  logic miss;
  logic a_error;
  logic a_forward;
  logic a_upgrade;
  logic a_shared;
  logic a_inval;
  logic a_poison;
  logic a_fill;
  logic a_drop;
  logic a_atomic;

  assign miss      = is_inst || (is_req && is_read && !hit);
  assign a_error   = is_req && is_read && is_owner;
  assign a_forward = is_req && is_read && hit_e && !is_owner;
  assign a_upgrade = is_req && clean_unique && is_exact;
  assign a_shared  = is_req && read_shared && hit_s;
  assign a_inval   = is_req && (read_unique || (clean_unique && !is_exact)) && hit_s;
  assign a_poison  = miss && fenced;
  assign a_fill    = miss && !fenced;
  assign a_drop    = is_req && (write_back || evict);
  assign a_atomic  = is_req && atomic;

  // ---- Snoop targets -------------------------------------------------------
  // A hit entry always has a holder, so forwards and Atomic hits always snoop.
  // An invalidation of a coarse entry leaves the requester out at expansion.
  sharers_t hit_targets;
  sharers_t vic_targets;
  logic     hit_job;
  logic     io_job;
  logic     vic_job;

  always_comb begin
    if (a_forward) hit_targets = sh_one(hit_entry.owner);
    else if (a_atomic) hit_targets = holders(hit_entry.state, hit_entry.sharers, hit_entry.owner);
    else if (io_copy) hit_targets = sh_one(hit_entry.owner);
    else if (io_inval) hit_targets = holders(hit_entry.state, hit_entry.sharers, hit_entry.owner);
    else hit_targets = others;
  end

  assign vic_targets = holders(alloc_state, alloc_sharers, alloc_owner);
  assign hit_job     = a_forward || (a_atomic && hit) || ((a_upgrade || a_inval) && others_any);
  assign io_job      = io_copy || io_inval;
  assign vic_job     = a_fill && alloc_kind == ALLOC_VICTIM;

  // ---- Way allocation ------------------------------------------------------
  // An install pass always takes its claimed way: alloc_* then says whether the
  // victim line is still there.
  logic need_snp;
  logic claimed;
  logic decided;

  assign rc_valid = is_req && vic_job && snp_ready;
  assign cl_valid = is_req && a_fill && alloc_kind == ALLOC_CLAIM;
  assign park_valid = is_req && a_fill && alloc_kind == ALLOC_NONE;
  assign need_snp = hit_job || io_job || vic_job;
  assign retry_valid = (need_snp && !snp_ready) || (rc_valid && !rc_ok) || (cl_valid && !cl_ok)
      || wrec_wait;
  assign claimed = cl_valid && cl_ok;
  assign decided = (is_req || is_inst || is_io) && !retry_valid && !park_valid && !claimed;
  assign replay = retry_valid || park_valid;
  assign inst_valid = is_inst && decided;
  assign rec_need = (is_req && vic_job) || cl_valid || walk_cand;
  assign vic_tid = (is_inst || is_wrec) ? tid : rc_tid;

  // ---- Commit --------------------------------------------------------------
  // A drop by a coarse sharer commits nothing, since no group bit can be cleared.
  logic       commit;
  tag_t       new_tag;
  dir_entry_t entry;

  assign new_tag = hit ? hit_entry.tag : line_tag(line);

  always_comb begin
    commit = 1'b1;
    entry  = '0;
    if (st_take) begin
      entry  = make_entry(new_tag, DIR_E, '0, stash_target);
      commit = st_keep;
    end else if (a_shared) begin
      entry = make_entry(new_tag, DIR_S, sh_add(hit_entry.sharers, op_src), '0);
    end else if (a_forward && read_shared) begin
      entry = make_entry(new_tag, DIR_S, sh_add(sh_one(hit_entry.owner), op_src), '0);
    end else if (a_forward || a_upgrade || a_inval || a_fill) begin
      entry = make_entry(new_tag, DIR_E, '0, fill_src);
    end else if (a_drop && is_sharer && hit_coarse) begin
      commit = 1'b0;
    end else if (a_drop && is_sharer && others_any) begin
      entry = make_entry(new_tag, DIR_S, others, '0);
    end else if (!((a_drop && recorded) || (a_atomic && hit) || io_inval)) begin
      commit = 1'b0;
    end
  end

  assign wr_en = (decided && commit) || walk_now || wrec_go;
  assign wr_way = (a_fill || is_walk || st_fill) ? alloc_way : hit_way;
  assign wr_entry = (is_walk || is_wrec) ? '0 : entry;
  assign hold_valid = (decided && (a_fill || (st_fill && st_keep)
      || (hit && !(commit && entry.state == DIR_I)))) || is_pass;
  assign hold_set = line_set(line);
  assign hold_way = is_pass ? claim_way : wr_way;
  assign stash_drop = decided && stash_way != STASH_NONE && !st_keep;
  assign pass_done = is_pass;

  // ---- Snoop job -----------------------------------------------------------
  assign snp_valid = hit_job || io_job || (vic_job && (is_inst || (rc_valid && rc_ok))) || walk_now
      || wrec_go || st_victim;
  assign snp_tid = (vic_job || stash_rc || is_walk || is_wrec) ? vic_tid : req_tid;
  assign snp_kind = io_copy ? SNP_COPY : a_forward ? fwd_kind : SNP_INV;
  assign snp_targets = (vic_job || stash_rc || is_walk) ? vic_targets : is_wrec ? holders(
      hit_entry.state, hit_entry.sharers, hit_entry.owner
  ) : hit_targets;
  assign snp_skip = a_inval && hit_coarse;
  assign snp_skip_id = op_src;
  assign snp_line = (vic_job || stash_rc || is_walk) ? alloc_line : line;
  assign snp_fwd_id = a_forward ? op_src : '0;
  assign snp_fwd_txn = a_forward ? ent_txn[tid] : '0;

  // ---- Memory reads --------------------------------------------------------
  // ReadShared, ReadUnique and Atomic passes carry a read issued in P2, and a
  // claim keeps it for the install pass. A read whose rd_done has already been
  // seen needs no drop.
  logic p2_read;
  logic other_read;
  logic fill_read;
  logic atomic_read;
  logic uses_read;
  logic read_done;
  logic req_late;
  logic inst_late;
  logic req_drop;
  logic inst_drop;

  assign p2_read = (is_req && (read_shared || read_unique || atomic)) || io_mem;
  assign fill_read = a_fill && is_req && !clean_unique;
  assign atomic_read = a_atomic && (hit || !fenced);
  assign other_read = atomic_read || io_data;
  assign uses_read = a_shared || (a_inval && read_unique) || fill_read || other_read;
  assign read_done = rd_done && rd_done_tid == req_tid;
  assign keep_read = p2_read && ((decided && uses_read) || claimed);
  assign read_reset = (is_req || is_io) && replay;
  assign req_late = clean_unique && (a_inval || a_fill);
  assign inst_late = a_fill && inst_clean_unique;
  assign late_read = decided && (is_inst ? inst_late : req_late);
  assign req_drop = p2_read && !keep_read && !mem_in[tid];
  assign inst_drop = is_inst && decided && a_poison && rd_live[aux_tid];
  assign drop_read = !read_done && (req_drop || inst_drop);

  // ---- Progress set-up -----------------------------------------------------
  assign set_req = decided;
  assign set_recall      = (decided && (is_inst || vic_job)) || st_victim || walk_now || wrec_go
      || wrec_end;
  assign recall_tid = vic_tid;
  assign recall_job = vic_job || stash_rc || walk_now || wrec_go;
  assign owner_error = decided && a_error;
  assign plan_need_data = a_shared || a_inval || a_fill || atomic_read || io_data;
  assign plan_acks = (hit_job && !a_forward) || io_job;
  assign plan_fwd = a_forward;
  assign plan_fwd_data = a_forward && read_shared;
  assign plan_comp_ack = miss || (is_read && !a_error);
  assign plan_write_data = a_drop && write_back;
  assign plan_wb_post = is_owner || (!recorded && fenced);
  assign plan_send = miss || (is_read && !a_forward) || a_drop;
  assign plan_send_err = a_error;
  assign plan_state = a_poison ? ST_I : a_shared ? ST_S : ST_E;
  assign plan_poison = a_poison;
  assign plan_exec = a_atomic;
  assign plan_exec_fail = a_atomic && !hit && fenced;
  assign plan_snp_post = !a_atomic && !is_io;
  assign plan_io = is_io;
  assign plan_io_merge = io_write && !io_fail;
  assign plan_io_fail = io_fail;
  assign plan_stash = st_keep;

  always_comb begin
    if (a_drop && write_back) plan_send_op = OP_COMP_DBID;
    else if (a_error || a_upgrade || a_drop) plan_send_op = OP_COMP;
    else plan_send_op = OP_COMP_DATA;
  end

endmodule
