// ============================================================================
// hk_dir_entry_fv.sv  Formal harness of the committed directory entry
// ============================================================================

module hk_dir_entry_fv
  import hk_pkg::*;
(
    input logic        clk,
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
    input opcode_e     aux_opcode,
    input agent_t      aux_src,
    input tid_mask_t   mem_in,
    input tid_mask_t   rd_live,
    input logic        rd_done,
    input tid_t        rd_done_tid,
    input logic        rc_ok,
    input tid_t        rc_tid,
    input logic        cl_ok,
    input logic        wk_ok,
    input logic        wk_queued,
    input logic        snp_ready
);

  // ---- Well-formed fields ---------------------------------------------------------
  // Unused sharer bits are zero, an invalid pointer slot is all zero, and a
  // coarse field has a group set.
  function automatic logic sharers_ok(sharers_t s);
    logic ok;
    if (!LP64) return 1'b1;
    ok = 1'b1;
    if (s[MODE_BIT]) begin
      for (int b = NUM_GROUPS; b < MODE_BIT; b++) if (s[b]) ok = 1'b0;
      if (sh_groups(s) == '0) ok = 1'b0;
    end else begin
      for (int k = 0; k < NUM_PTRS; k++) begin
        if (!slot_valid(s, k) && s[k*PTR_SLOT_W+:PTR_SLOT_W] != '0) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // E: one owner and an empty sharer field. S: sharers, no owner. I: empty.
  function automatic logic entry_ok(dir_entry_t e);
    case (e.state)
      DIR_E:   return e.sharers == '0;
      DIR_S:   return e.owner == '0 && !sh_empty(e.sharers) && sharers_ok(e.sharers);
      DIR_I:   return e.sharers == '0 && e.owner == '0;
      default: return 1'b0;
    endcase
  endfunction

  // ---- Decision -----------------------------------------------------------------
  // The tracker fields are the same for every tracker, so the install pass
  // reads aux_opcode and aux_src whichever tracker it names.
  opcode_e    ent_opcode[NUM_TRK];
  agent_t     ent_src   [NUM_TRK];
  txn_t       ent_txn   [NUM_TRK];
  logic       wr_en;
  way_t       wr_way;
  dir_entry_t wr_entry;

  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      ent_opcode[i] = aux_opcode;
      ent_src[i]    = aux_src;
      ent_txn[i]    = '0;
    end
  end

  hk_race_decide u_decide (
      .valid          (valid),
      .kind           (kind),
      .mop            (mop),
      .tid            (tid),
      .op_line        (op_line),
      .op_opcode      (op_opcode),
      .op_src         (op_src),
      .aux_tid        (aux_tid),
      .aux_line       (aux_line),
      .hit            (hit),
      .hit_way        (hit_way),
      .hit_entry      (hit_entry),
      .alloc_kind     (alloc_kind),
      .alloc_way      (alloc_way),
      .alloc_state    (alloc_state),
      .alloc_sharers  (alloc_sharers),
      .alloc_owner    (alloc_owner),
      .alloc_line     (alloc_line),
      .fenced         (fenced),
      .stash_way      (stash_way),
      .stash_target   (stash_target),
      .claim_way      (claim_way),
      .ent_opcode     (ent_opcode),
      .ent_src        (ent_src),
      .ent_txn        (ent_txn),
      .mem_in         (mem_in),
      .rd_live        (rd_live),
      .rd_done        (rd_done),
      .rd_done_tid    (rd_done_tid),
      .rc_ok          (rc_ok),
      .rc_tid         (rc_tid),
      .cl_ok          (cl_ok),
      .wk_ok          (wk_ok),
      .wk_queued      (wk_queued),
      .snp_ready      (snp_ready),
      .wr_en          (wr_en),
      .wr_way         (wr_way),
      .wr_entry       (wr_entry),
      .replay         (),
      .vic_tid        (),
      .hold_valid     (),
      .hold_set       (),
      .hold_way       (),
      .stash_rc       (),
      .stash_drop     (),
      .pass_done      (),
      .rc_valid       (),
      .cl_valid       (),
      .park_valid     (),
      .retry_valid    (),
      .inst_valid     (),
      .wk_valid       (),
      .walk_valid     (),
      .walk_res       (),
      .owner_error    (),
      .snp_valid      (),
      .snp_tid        (),
      .snp_kind       (),
      .snp_targets    (),
      .snp_skip       (),
      .snp_skip_id    (),
      .snp_line       (),
      .snp_fwd_id     (),
      .snp_fwd_txn    (),
      .read_reset     (),
      .keep_read      (),
      .late_read      (),
      .drop_read      (),
      .req_line       (),
      .set_req        (),
      .req_tid        (),
      .set_recall     (),
      .recall_tid     (),
      .recall_job     (),
      .plan_need_data (),
      .plan_acks      (),
      .plan_fwd       (),
      .plan_fwd_data  (),
      .plan_comp_ack  (),
      .plan_write_data(),
      .plan_wb_post   (),
      .plan_send      (),
      .plan_send_op   (),
      .plan_send_err  (),
      .plan_state     (),
      .plan_poison    (),
      .plan_exec      (),
      .plan_exec_fail (),
      .plan_snp_post  (),
      .plan_io        (),
      .plan_io_merge  (),
      .plan_io_fail   (),
      .plan_stash     ()
  );

  // ---- Stash way ----------------------------------------------------------------
  // The way class of a stashing write, as P4 of the pipeline finds it
  logic       io_write;
  stash_way_e pipe_way;

  assign io_write = kind == LK_IO && (op_opcode == OP_IO_FULL || op_opcode == OP_IO_PART);

  always_comb begin
    if (hit) pipe_way = STASH_HIT;
    else if (fenced) pipe_way = STASH_FENCED;
    else begin
      unique case (alloc_kind)
        ALLOC_EMPTY:  pipe_way = STASH_EMPTY;
        ALLOC_VICTIM: pipe_way = STASH_VICTIM;
        ALLOC_CLAIM:  pipe_way = STASH_BUSY;
        default:      pipe_way = STASH_NO_WAY;
      endcase
    end
  end

  m_stash_way :
  assume property (@(posedge clk) stash_way == STASH_NONE || (io_write && stash_way == pipe_way));

  // ---- Properties ---------------------------------------------------------------
  // A hit finds a well-formed S or E entry. Every written entry is well formed,
  // and an entry written in E is owned by the requester alone, or by the target
  // of a stashing write that keeps its stash.
  agent_t requester;
  logic   stash_keep;

  assign stash_keep = io_write && stash_way inside {STASH_HIT, STASH_EMPTY, STASH_VICTIM};
  assign requester = (valid && kind == LK_INSTALL) ? aux_src : stash_keep ? stash_target : op_src;

  m_hit :
  assume property (@(posedge clk)
    !hit || ((hit_entry.state == DIR_S || hit_entry.state == DIR_E) && entry_ok(hit_entry)));

  p_entry :
  assert property (@(posedge clk) !wr_en || entry_ok(wr_entry));
  p_exclusive :
  assert property (@(posedge clk)
    !wr_en || wr_entry.state != DIR_E || (wr_entry.owner == requester && wr_entry.sharers == '0));

endmodule
