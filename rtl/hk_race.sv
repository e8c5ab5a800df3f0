// ============================================================================
// hk_race.sv  Protocol decisions and transaction progress
// ============================================================================

module hk_race
  import hk_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             alloc_valid,
    input tid_t             alloc_tid,
          hk_decide_if.race decide,
          hk_trk_if.race    trk,
          hk_evt_if.dst     evt,
          hk_snpjob_if.race snpjob,
          hk_msg_if.src     rsp_out,
          hk_msg_if.src     dat_out,
          hk_mem_if.race    mem,
          hk_atom_if.race   atom,
          hk_ioev_if.race   io,
          hk_maint_if.race  maint,
          hk_err_if.src     err_owner,
          hk_err_if.src     err_out
);

  function automatic tid_mask_t tid_bit(logic valid, tid_t tid);
    return valid ? tid_mask_t'(1) << tid : '0;
  endfunction

  // Log-depth prefix OR: every bit at or above the lowest set bit
  function automatic tid_mask_t tid_spread(tid_mask_t x);
    tid_mask_t r;
    r = x;
    for (int k = 1; k < NUM_TRK; k = k * 2) r = r | (r << k);
    return r;
  endfunction

  // ---- Interface inputs ----------------------------------------------------
  logic        dec_valid;
  lk_kind_e    dec_kind;
  tid_t        dec_tid;
  line_t       dec_line;
  opcode_e     dec_opcode;
  agent_t      dec_src;
  tid_t        dec_aux_tid;
  line_t       dec_aux_line;
  logic        dec_hit;
  way_t        dec_hit_way;
  dir_entry_t  dec_hit_entry;
  alloc_kind_e dec_alloc_kind;
  way_t        dec_alloc_way;
  dstate_e     dec_alloc_state;
  sharers_t    dec_alloc_sharers;
  agent_t      dec_alloc_owner;
  line_t       dec_alloc_line;
  logic        dec_fenced;
  logic        snp_ready;
  logic        rsp_valid_in;
  logic        dat_valid_in;
  opcode_e     dat_opcode;
  tid_t        dat_htid;
  logic        dat_beat;
  cstate_e     dat_state;
  logic        rsp_ready;
  logic        dat_ready;
  logic        dat_done;
  tid_t        dat_done_tid;
  logic        rd_done;
  tid_t        rd_done_tid;
  logic        wr_ready;
  logic        wr_posted;
  tid_t        wr_posted_tid;
  logic        exec_ready;
  logic        atom_done;
  tid_t        atom_done_tid;

  assign dec_valid         = decide.valid;
  assign dec_kind          = decide.op.kind;
  assign dec_tid           = decide.op.tid;
  assign dec_line          = decide.op.line;
  assign dec_opcode        = decide.op.opcode;
  assign dec_src           = decide.op.src;
  assign dec_aux_tid       = decide.op.aux_tid;
  assign dec_aux_line      = decide.op.aux_line;
  assign dec_hit           = decide.hit;
  assign dec_hit_way       = decide.hit_way;
  assign dec_hit_entry     = decide.hit_entry;
  assign dec_alloc_kind    = decide.alloc_kind;
  assign dec_alloc_way     = decide.alloc_way;
  assign dec_alloc_state   = decide.alloc_entry.state;
  assign dec_alloc_sharers = decide.alloc_entry.sharers;
  assign dec_alloc_owner   = decide.alloc_entry.owner;
  assign dec_alloc_line    = decide.alloc_line;
  assign dec_fenced        = decide.fenced;
  assign snp_ready         = snpjob.ready;
  assign rsp_valid_in      = evt.rsp_valid;
  assign dat_valid_in      = evt.dat_valid;
  assign dat_opcode        = evt.dat_hdr.opcode;
  assign dat_htid          = evt.dat_hdr.htid;
  assign dat_beat          = evt.dat_hdr.beat;
  assign dat_state         = evt.dat_hdr.state;
  assign rsp_ready         = rsp_out.ready;
  assign dat_ready         = dat_out.ready;
  assign dat_done          = dat_out.done;
  assign dat_done_tid      = dat_out.done_tid;
  assign rd_done           = mem.rd_done;
  assign rd_done_tid       = mem.rd_done_tid;
  assign wr_ready          = mem.wr_ready;
  assign wr_posted         = mem.wr_posted;
  assign wr_posted_tid     = mem.wr_posted_tid;
  assign exec_ready        = atom.exec_ready;
  assign atom_done         = atom.done;
  assign atom_done_tid     = atom.done_tid;

  // ---- Unused inputs and checker view --------------------------------------
  // Read errors belong to the error log and the line's poison to hk_dbuf. The
  // claimed way comes back as alloc_way, and a Comp needs no departure notice.
  /* verilator lint_off UNUSEDSIGNAL */
  logic      unused_lookup;
  logic      unused_memory;
  logic      unused_tracker;
  tid_mask_t busy;
  tid_mask_t sending;
  tid_mask_t dat_ok;
  tid_mask_t snp_done;
  tid_mask_t drop_grant;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_lookup = ^{decide.op.claim_way, decide.op.skip, decide.alloc_entry.tag, evt.dat_hdr};
  assign unused_memory = ^{mem.rd_poison, mem.rd_err, mem.wr_err, mem.err_line};
  assign unused_tracker = ^{trk.ent_valid, rsp_out.done, rsp_out.done_tid};
  assign snp_done = snpjob.done;

  // ---- P5 decision ---------------------------------------------------------
  logic       hold_valid;
  set_t       hold_set;
  logic       rc_valid;
  logic       cl_valid;
  logic       park_valid;
  logic       retry_valid;
  logic       inst_valid;
  logic       wk_valid;
  logic       walk_valid;
  walk_res_e  walk_res;
  logic       owner_error;
  logic       wr_en;
  way_t       wr_way;
  dir_entry_t wr_entry;
  logic       replay;
  tid_t       vic_tid;
  logic       snp_valid;
  tid_t       snp_tid;
  snp_kind_e  snp_kind;
  sharers_t   snp_targets;
  logic       snp_skip;
  agent_t     snp_skip_id;
  line_t      snp_line;
  agent_t     snp_fwd_id;
  txn_t       snp_fwd_txn;
  logic       read_reset;
  logic       keep_read;
  logic       late_read;
  logic       drop_read;
  line_t      req_line;
  logic       set_req;
  tid_t       req_tid;
  logic       set_recall;
  tid_t       recall_tid;
  logic       recall_job;
  logic       plan_need_data;
  logic       plan_acks;
  logic       plan_fwd;
  logic       plan_fwd_data;
  logic       plan_comp_ack;
  logic       plan_write_data;
  logic       plan_wb_post;
  logic       plan_send;
  opcode_e    plan_send_op;
  logic       plan_send_err;
  cstate_e    plan_state;
  logic       plan_poison;
  logic       plan_exec;
  logic       plan_exec_fail;
  logic       plan_snp_post;
  logic       plan_io;
  logic       plan_io_merge;
  logic       plan_io_fail;

  tid_mask_t  mem_in;
  tid_mask_t  rd_live;
  tid_mask_t  ack_wait;

  hk_race_decide u_decide (
      .valid          (dec_valid),
      .kind           (dec_kind),
      .mop            (decide.op.mop),
      .tid            (dec_tid),
      .op_line        (dec_line),
      .op_opcode      (dec_opcode),
      .op_src         (dec_src),
      .aux_tid        (dec_aux_tid),
      .aux_line       (dec_aux_line),
      .hit            (dec_hit),
      .hit_way        (dec_hit_way),
      .hit_entry      (dec_hit_entry),
      .alloc_kind     (dec_alloc_kind),
      .alloc_way      (dec_alloc_way),
      .alloc_state    (dec_alloc_state),
      .alloc_sharers  (dec_alloc_sharers),
      .alloc_owner    (dec_alloc_owner),
      .alloc_line     (dec_alloc_line),
      .fenced         (dec_fenced),
      .ent_opcode     (trk.ent_opcode),
      .ent_src        (trk.ent_src),
      .ent_txn        (trk.ent_txn),
      .mem_in         (mem_in),
      .rd_live        (rd_live),
      .rd_done        (rd_done),
      .rd_done_tid    (rd_done_tid),
      .rc_ok          (trk.rc_ok),
      .rc_tid         (trk.rc_tid),
      .cl_ok          (trk.cl_ok),
      .wk_ok          (trk.wk_ok),
      .wk_queued      (trk.wk_queued),
      .snp_ready      (snp_ready),
      .wr_en          (wr_en),
      .wr_way         (wr_way),
      .wr_entry       (wr_entry),
      .replay         (replay),
      .vic_tid        (vic_tid),
      .hold_valid     (hold_valid),
      .hold_set       (hold_set),
      .rc_valid       (rc_valid),
      .cl_valid       (cl_valid),
      .park_valid     (park_valid),
      .retry_valid    (retry_valid),
      .inst_valid     (inst_valid),
      .wk_valid       (wk_valid),
      .walk_valid     (walk_valid),
      .walk_res       (walk_res),
      .owner_error    (owner_error),
      .snp_valid      (snp_valid),
      .snp_tid        (snp_tid),
      .snp_kind       (snp_kind),
      .snp_targets    (snp_targets),
      .snp_skip       (snp_skip),
      .snp_skip_id    (snp_skip_id),
      .snp_line       (snp_line),
      .snp_fwd_id     (snp_fwd_id),
      .snp_fwd_txn    (snp_fwd_txn),
      .read_reset     (read_reset),
      .keep_read      (keep_read),
      .late_read      (late_read),
      .drop_read      (drop_read),
      .req_line       (req_line),
      .set_req        (set_req),
      .req_tid        (req_tid),
      .set_recall     (set_recall),
      .recall_tid     (recall_tid),
      .recall_job     (recall_job),
      .plan_need_data (plan_need_data),
      .plan_acks      (plan_acks),
      .plan_fwd       (plan_fwd),
      .plan_fwd_data  (plan_fwd_data),
      .plan_comp_ack  (plan_comp_ack),
      .plan_write_data(plan_write_data),
      .plan_wb_post   (plan_wb_post),
      .plan_send      (plan_send),
      .plan_send_op   (plan_send_op),
      .plan_send_err  (plan_send_err),
      .plan_state     (plan_state),
      .plan_poison    (plan_poison),
      .plan_exec      (plan_exec),
      .plan_exec_fail (plan_exec_fail),
      .plan_snp_post  (plan_snp_post),
      .plan_io        (plan_io),
      .plan_io_merge  (plan_io_merge),
      .plan_io_fail   (plan_io_fail)
  );

  // ---- Directory write and tracker operations ------------------------------
  assign decide.wr_en    = wr_en;
  assign decide.wr_way   = wr_way;
  assign decide.wr_entry = wr_entry;
  assign decide.replay   = replay;
  assign decide.vic_tid  = vic_tid;

  // Holds, replays, parks and install ends reach the tracker a cycle after
  // P5, which keeps the decision off the tracker's phase registers. Recalls
  // and claims allocate in P5, because their answers feed the decision.
  logic op_hold_q;
  logic op_park_q;
  logic op_replay_q;
  logic op_inst_q;
  tid_t op_tid_q;
  tid_t op_req_tid_q;
  tid_t op_aux_q;
  set_t op_set_q;
  way_t op_way_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_hold_q    <= 1'b0;
      op_park_q    <= 1'b0;
      op_replay_q  <= 1'b0;
      op_inst_q    <= 1'b0;
      op_tid_q     <= '0;
      op_req_tid_q <= '0;
      op_aux_q     <= '0;
      op_set_q     <= '0;
      op_way_q     <= '0;
    end else begin
      op_hold_q    <= hold_valid;
      op_park_q    <= park_valid;
      op_replay_q  <= retry_valid;
      op_inst_q    <= inst_valid;
      op_tid_q     <= dec_tid;
      op_req_tid_q <= req_tid;
      op_aux_q     <= dec_aux_tid;
      op_set_q     <= hold_set;
      op_way_q     <= wr_way;
    end
  end

  assign trk.hold_valid   = op_hold_q;
  assign trk.hold_tid     = op_req_tid_q;
  assign trk.hold_set     = op_set_q;
  assign trk.hold_way     = op_way_q;
  assign trk.rc_valid     = rc_valid;
  assign trk.rc_line      = dec_alloc_line;
  assign trk.cl_valid     = cl_valid;
  assign trk.cl_tid       = dec_tid;
  assign trk.cl_set       = line_set(dec_line);
  assign trk.cl_way       = dec_alloc_way;
  assign trk.cl_line      = dec_alloc_line;
  assign trk.park_valid   = op_park_q;
  assign trk.park_tid     = op_tid_q;
  assign trk.replay_valid = op_replay_q;
  assign trk.replay_tid   = op_tid_q;
  assign trk.wk_valid     = wk_valid;
  assign trk.wk_line      = dec_alloc_line;
  assign trk.inst_valid   = op_inst_q;
  assign trk.inst_tid     = op_tid_q;
  assign trk.inst_aux     = op_aux_q;

  // ---- Snoop job -----------------------------------------------------------
  assign snpjob.valid     = snp_valid;
  assign snpjob.tid       = snp_tid;
  assign snpjob.kind      = snp_kind;
  assign snpjob.targets   = snp_targets;
  assign snpjob.skip      = snp_skip;
  assign snpjob.skip_id   = snp_skip_id;
  assign snpjob.line      = snp_line;
  assign snpjob.fwd_id    = snp_fwd_id;
  assign snpjob.fwd_txn   = snp_fwd_txn;

  // ---- Registered P5 side effects ------------------------------------------
  // The ack count is loaded one cycle after the job, before any ack can arrive
  // (the first snoop leaves hk_egress two cycles after the job). ack_zero is
  // ignored for two cycles after a load, so a zero flag that trails the
  // counter by a cycle cannot end the wait early.
  logic      load_valid;
  tid_t      load_tid;
  logic      loaded_valid;
  tid_t      loaded_tid;
  sharers_t  load_targets;
  logic      load_skip;
  agent_t    load_skip_id;
  logic      rd1_valid;
  tid_t      rd1_tid;
  line_t     rd1_line;
  logic      drop_valid;
  tid_t      drop_tid;
  logic      drop_any;
  tid_t      drop_pick;
  logic      drop_load;
  logic      drop_pend;
  tid_t      drop_pend_tid;
  logic      drop_pend_ok;
  tid_mask_t want_drop;
  tid_mask_t drop_waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_valid    <= 1'b0;
      load_tid      <= '0;
      load_targets  <= '0;
      load_skip     <= 1'b0;
      load_skip_id  <= '0;
      loaded_valid  <= 1'b0;
      loaded_tid    <= '0;
      rd1_valid     <= 1'b0;
      rd1_tid       <= '0;
      rd1_line      <= '0;
      drop_valid    <= 1'b0;
      drop_tid      <= '0;
      drop_pend     <= 1'b0;
      drop_pend_tid <= '0;
    end else begin
      load_valid   <= snp_valid && snp_ready && snp_kind == SNP_INV;
      load_tid     <= snp_tid;
      load_targets <= snp_targets;
      load_skip    <= snp_skip;
      load_skip_id <= snp_skip_id;
      loaded_valid <= load_valid;
      loaded_tid   <= load_tid;
      rd1_valid    <= late_read;
      rd1_tid      <= req_tid;
      rd1_line     <= req_line;
      drop_valid   <= drop_read || drop_pend_ok;
      drop_tid     <= drop_read ? req_tid : drop_pend_tid;
      drop_pend    <= drop_load || (drop_pend && drop_read && drop_pend_ok);
      if (drop_load) drop_pend_tid <= drop_pick;
      // SnpCopy waits for its one ack like an invalidation
      if (snp_valid && snp_ready && snp_kind == SNP_COPY) load_valid <= 1'b1;
    end
  end

  assign trk.ack_load_valid = load_valid;
  assign trk.ack_load_tid   = load_tid;
  assign trk.ack_cnt        = sh_target_count(load_targets, load_skip, load_skip_id);

  assign mem.rd1_valid      = rd1_valid;
  assign mem.rd1_tid        = rd1_tid;
  assign mem.rd1_line       = rd1_line;
  assign mem.drop_valid     = drop_valid;
  assign mem.drop_tid       = drop_tid;

  // A read whose data is replaced by dirty snoop data is dropped when the P5
  // drop leaves the port free. The pick waits in a register for that, so the
  // P5 decision stays off the pick. A waiting drop whose read has finished
  // is discarded, because its tracker may be released and reused. The lowest
  // tracker goes first: a drop only saves time, and a read left waiting
  // still ends with its rd_done.
  tid_mask_t drop_first;

  assign drop_any     = want_drop != '0;
  assign drop_first   = want_drop & ~(tid_spread(want_drop) << 1);
  assign drop_grant   = drop_first;
  assign drop_load    = drop_any && !drop_pend;
  assign drop_waiting = tid_bit(drop_pend, drop_pend_tid);

  always_comb begin
    drop_pick = '0;
    for (int t = 0; t < NUM_TRK; t++) begin
      if (drop_first[t]) drop_pick = drop_pick | tid_t'(unsigned'(t));
    end
  end

  assign drop_pend_ok = drop_pend && rd_live[drop_pend_tid]
      && !(rd_done && rd_done_tid == drop_pend_tid);

  // ---- P5 set-up register --------------------------------------------------
  // Progress starts one cycle after P5 to keep the decision off the slot
  // inputs. Nothing but rd_done can reach the transaction that early, and
  // rd_done is recorded in any state.
  logic    setup_req;
  logic    setup_recall;
  logic    setup_recall_job;
  logic    setup_read_reset;
  logic    setup_keep_read;
  logic    setup_need_data;
  logic    setup_acks;
  logic    setup_fwd;
  logic    setup_fwd_data;
  logic    setup_comp_ack;
  logic    setup_write_data;
  logic    setup_wb_post;
  logic    setup_send;
  opcode_e setup_send_op;
  logic    setup_send_err;
  cstate_e setup_state;
  logic    setup_poison;
  logic    setup_exec;
  logic    setup_exec_fail;
  logic    setup_snp_post;
  logic    setup_io;
  logic    setup_io_merge;
  logic    setup_io_fail;

  // The set-up trackers are also kept one-hot, so no decoder sits in front of
  // the 64 slots. A late read always names the set-up request's tracker.
  tid_mask_t setup_req_hot;
  tid_mask_t setup_recall_hot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_req_hot    <= '0;
      setup_recall_hot <= '0;
    end else begin
      setup_req_hot    <= tid_bit(1'b1, req_tid);
      setup_recall_hot <= tid_bit(1'b1, recall_tid);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_req        <= 1'b0;
      setup_recall     <= 1'b0;
      setup_recall_job <= 1'b0;
      setup_read_reset <= 1'b0;
      setup_keep_read  <= 1'b0;
      setup_need_data  <= 1'b0;
      setup_acks       <= 1'b0;
      setup_fwd        <= 1'b0;
      setup_fwd_data   <= 1'b0;
      setup_comp_ack   <= 1'b0;
      setup_write_data <= 1'b0;
      setup_wb_post    <= 1'b0;
      setup_send       <= 1'b0;
      setup_send_op    <= OP_NONE;
      setup_send_err   <= 1'b0;
      setup_state      <= ST_I;
      setup_poison     <= 1'b0;
      setup_exec       <= 1'b0;
      setup_exec_fail  <= 1'b0;
      setup_snp_post   <= 1'b0;
      setup_io         <= 1'b0;
      setup_io_merge   <= 1'b0;
      setup_io_fail    <= 1'b0;
    end else begin
      setup_req        <= set_req;
      setup_recall     <= set_recall;
      setup_recall_job <= recall_job;
      setup_read_reset <= read_reset;
      setup_keep_read  <= keep_read;
      setup_need_data  <= plan_need_data;
      setup_acks       <= plan_acks;
      setup_fwd        <= plan_fwd;
      setup_fwd_data   <= plan_fwd_data;
      setup_comp_ack   <= plan_comp_ack;
      setup_write_data <= plan_write_data;
      setup_wb_post    <= plan_wb_post;
      setup_send       <= plan_send;
      setup_send_op    <= plan_send_op;
      setup_send_err   <= plan_send_err;
      setup_state      <= plan_state;
      setup_poison     <= plan_poison;
      setup_exec       <= plan_exec;
      setup_exec_fail  <= plan_exec_fail;
      setup_snp_post   <= plan_snp_post;
      setup_io         <= plan_io;
      setup_io_merge   <= plan_io_merge;
      setup_io_fail    <= plan_io_fail;
    end
  end

  // ---- Event decode --------------------------------------------------------
  // Allocation reaches the slots a cycle late, which keeps the recall CAM off
  // them. A recall's P5 set-up lands in the same cycle and takes precedence.
  logic alloc_seen;
  tid_t alloc_seen_tid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_seen     <= 1'b0;
      alloc_seen_tid <= '0;
    end else begin
      alloc_seen     <= alloc_valid;
      alloc_seen_tid <= alloc_tid;
    end
  end

  tid_mask_t alloc_hit;
  tid_mask_t set_req_hit;
  tid_mask_t set_recall_hit;
  tid_mask_t read_reset_hit;
  tid_mask_t keep_read_hit;
  tid_mask_t late_read_hit;
  tid_mask_t fwd_ack_hit;
  tid_mask_t comp_ack_hit;
  tid_mask_t dat_hit;
  tid_mask_t rd_done_hit;
  tid_mask_t drop_hit;
  tid_mask_t posted_hit;
  tid_mask_t sent_hit;
  tid_mask_t atom_done_hit;
  tid_mask_t io_merged_hit;
  tid_mask_t loading_hit;
  logic      rsp_take;
  opcode_e   rsp_take_op;
  tid_t      rsp_take_tid;
  logic      rsp_moved;
  logic      rsp_valid;
  tid_t      rsp_tid;

  assign alloc_hit      = tid_bit(alloc_seen, alloc_seen_tid);
  assign set_req_hit    = setup_req ? setup_req_hot : '0;
  assign set_recall_hit = setup_recall ? setup_recall_hot : '0;
  assign read_reset_hit = setup_read_reset ? setup_req_hot : '0;
  assign keep_read_hit  = setup_keep_read ? setup_req_hot : '0;
  assign late_read_hit  = rd1_valid ? setup_req_hot : '0;
  assign fwd_ack_hit    = tid_bit(rsp_take && rsp_take_op == OP_FWD_ACK, rsp_take_tid);
  assign comp_ack_hit   = tid_bit(rsp_take && rsp_take_op == OP_COMP_ACK, rsp_take_tid);
  assign dat_hit        = tid_bit(dat_valid_in, dat_htid);
  assign rd_done_hit    = tid_bit(rd_done, rd_done_tid);
  assign drop_hit       = tid_bit(drop_valid, drop_tid);
  assign posted_hit     = tid_bit(wr_posted, wr_posted_tid);
  assign sent_hit       = tid_bit(rsp_moved, rsp_tid) | tid_bit(dat_done, dat_done_tid);
  assign atom_done_hit  = tid_bit(atom_done, atom_done_tid);
  assign io_merged_hit  = tid_bit(io.merged_valid, io.merged_tid);
  assign loading_hit    = tid_bit(load_valid, load_tid) | tid_bit(loaded_valid, loaded_tid);
  assign rsp_moved      = rsp_valid && rsp_ready;

  // ---- Tracker progress ----------------------------------------------------
  tid_mask_t want_rsp;
  tid_mask_t want_dat;
  tid_mask_t want_post;
  tid_mask_t want_exec;
  tid_mask_t want_io;
  tid_mask_t want_rel;
  tid_mask_t comp_wait;
  tid_mask_t fwd_ack_ok;
  tid_mask_t fwd_dat_ok;
  tid_mask_t wd_wait;
  tid_mask_t snp_data_done;
  tid_mask_t take_send;
  tid_mask_t take_post;
  tid_mask_t take_exec;
  tid_mask_t take_io;
  tid_mask_t take_rel;
  opcode_e   send_op       [NUM_TRK];
  logic      send_err      [NUM_TRK];
  cstate_e   send_state    [NUM_TRK];
  logic      send_poison   [NUM_TRK];
  logic      exec_fail     [NUM_TRK];
  logic      io_fail       [NUM_TRK];

  for (genvar t = 0; t < NUM_TRK; t++) begin : g_slot
    hk_race_slot u_slot (
        .clk            (clk),
        .rst_n          (rst_n),
        .alloc          (alloc_hit[t]),
        .set_req        (set_req_hit[t]),
        .set_recall     (set_recall_hit[t]),
        .recall_job     (setup_recall_job),
        .read_reset     (read_reset_hit[t]),
        .keep_read      (keep_read_hit[t]),
        .late_read      (late_read_hit[t]),
        .plan_need_data (setup_need_data),
        .plan_acks      (setup_acks),
        .plan_fwd       (setup_fwd),
        .plan_fwd_data  (setup_fwd_data),
        .plan_comp_ack  (setup_comp_ack),
        .plan_write_data(setup_write_data),
        .plan_wb_post   (setup_wb_post),
        .plan_send      (setup_send),
        .plan_send_op   (setup_send_op),
        .plan_send_err  (setup_send_err),
        .plan_state     (setup_state),
        .plan_poison    (setup_poison),
        .plan_exec      (setup_exec),
        .plan_exec_fail (setup_exec_fail),
        .plan_snp_post  (setup_snp_post),
        .plan_io        (setup_io),
        .plan_io_merge  (setup_io_merge),
        .plan_io_fail   (setup_io_fail),
        .fwd_ack        (fwd_ack_hit[t]),
        .comp_ack       (comp_ack_hit[t]),
        .dat_beat       (dat_hit[t]),
        .dat_opcode     (dat_opcode),
        .dat_index      (dat_beat),
        .dat_dirty      (dat_state == ST_M),
        .rd_done        (rd_done_hit[t]),
        .drop_now       (drop_hit[t]),
        .wr_posted      (posted_hit[t]),
        .sent           (sent_hit[t]),
        .atom_done      (atom_done_hit[t]),
        .io_merged      (io_merged_hit[t]),
        .ack_zero       (trk.ack_zero[t]),
        .ack_loading    (loading_hit[t]),
        .take_send      (take_send[t]),
        .take_post      (take_post[t]),
        .take_exec      (take_exec[t]),
        .take_io        (take_io[t]),
        .take_rel       (take_rel[t]),
        .drop_waiting   (drop_waiting[t]),
        .busy           (busy[t]),
        .want_rsp       (want_rsp[t]),
        .want_dat       (want_dat[t]),
        .want_post      (want_post[t]),
        .want_exec      (want_exec[t]),
        .want_io        (want_io[t]),
        .want_drop      (want_drop[t]),
        .want_rel       (want_rel[t]),
        .dat_ok         (dat_ok[t]),
        .ack_wait       (ack_wait[t]),
        .comp_wait      (comp_wait[t]),
        .fwd_ack_ok     (fwd_ack_ok[t]),
        .fwd_dat_ok     (fwd_dat_ok[t]),
        .wd_wait        (wd_wait[t]),
        .snp_data_done  (snp_data_done[t]),
        .mem_in         (mem_in[t]),
        .rd_live        (rd_live[t]),
        .sending        (sending[t]),
        .send_op        (send_op[t]),
        .send_err       (send_err[t]),
        .send_state     (send_state[t]),
        .send_poison    (send_poison[t]),
        .exec_fail      (exec_fail[t]),
        .io_fail        (io_fail[t])
    );
  end

  // ---- Sender checks -------------------------------------------------------
  // A response or data beat is taken only from a sender its tracker expects.
  // Everything else is dropped and reported as a protocol error.
  hk_race_check u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_valid   (snp_valid && snp_ready),
      .job_tid     (snp_tid),
      .job_targets (snp_targets),
      .job_skip    (snp_skip),
      .job_skip_id (snp_skip_id),
      .ent_src     (trk.ent_src),
      .ack_wait    (ack_wait),
      .ack_zero    (trk.ack_zero),
      .ack_loading (loading_hit),
      .comp_wait   (comp_wait),
      .fwd_ack_ok  (fwd_ack_ok),
      .fwd_dat_ok  (fwd_dat_ok),
      .wd_wait     (wd_wait),
      .rsp_valid   (rsp_valid_in),
      .rsp_hdr     (evt.rsp_hdr),
      .rsp_hot     (evt.rsp_hot),
      .rsp_take    (rsp_take),
      .rsp_take_op (rsp_take_op),
      .rsp_take_tid(rsp_take_tid),
      .probe_valid (evt.probe_valid),
      .probe_hdr   (evt.probe_hdr),
      .dat_keep    (evt.dat_keep),
      .dat_hold    (evt.dat_hold),
      .err_valid   (err_out.valid),
      .err_rec     (err_out.rec)
  );

  // ---- Ack counting --------------------------------------------------------
  // SnpResp counts once it is checked, SnpRespData on its second beat.
  assign trk.ack_dec_valid[0] = rsp_take && rsp_take_op == OP_SNP_RESP;
  assign trk.ack_dec_tid[0]   = rsp_take_tid;
  // The data ack is counted a cycle late, which keeps the beat bookkeeping of
  // the slots off the counters. The wait it ends only gets longer.
  logic ack_data_q;
  tid_t ack_data_tid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_data_q     <= 1'b0;
      ack_data_tid_q <= '0;
    end else begin
      ack_data_q     <= |snp_data_done;
      ack_data_tid_q <= dat_htid;
    end
  end

  assign trk.ack_dec_valid[1] = ack_data_q;
  assign trk.ack_dec_tid[1]   = ack_data_tid_q;

  // ---- Comp, CompDBID and error Comp ---------------------------------------
  tid_mask_t take_rsp;
  tid_mask_t post_loaded;

  // Only the memory post needs its pick in the cycle it is made
  /* verilator lint_off UNUSEDSIGNAL */
  tid_mask_t rsp_loaded;
  tid_mask_t dat_loaded;
  tid_mask_t exec_loaded;
  /* verilator lint_on UNUSEDSIGNAL */

  hk_race_queue u_queue_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .request  (want_rsp),
      .ready    (rsp_ready),
      .take     (take_rsp),
      .load_mask(rsp_loaded),
      .valid    (rsp_valid),
      .tid      (rsp_tid)
  );

  always_comb begin
    rsp_out.hdr        = '0;
    rsp_out.hdr.opcode = send_op[rsp_tid];
    rsp_out.hdr.dst    = trk.ent_src[rsp_tid];
    rsp_out.hdr.txn    = trk.ent_txn[rsp_tid];
    rsp_out.hdr.htid   = rsp_tid;
    rsp_out.hdr.addr   = line_addr(trk.ent_line[rsp_tid]);
    rsp_out.hdr.err    = send_err[rsp_tid];
  end

  assign rsp_out.valid = rsp_valid;
  assign rsp_out.data  = '0;

  // ---- CompData ------------------------------------------------------------
  tid_mask_t take_dat;
  logic      dat_valid;
  tid_t      dat_tid;

  hk_race_queue u_queue_dat (
      .clk      (clk),
      .rst_n    (rst_n),
      .request  (want_dat),
      .ready    (dat_ready),
      .take     (take_dat),
      .load_mask(dat_loaded),
      .valid    (dat_valid),
      .tid      (dat_tid)
  );

  always_comb begin
    dat_out.hdr        = '0;
    dat_out.hdr.opcode = OP_COMP_DATA;
    dat_out.hdr.dst    = trk.ent_src[dat_tid];
    dat_out.hdr.txn    = trk.ent_txn[dat_tid];
    dat_out.hdr.htid   = dat_tid;
    dat_out.hdr.addr   = line_addr(trk.ent_line[dat_tid]);
    dat_out.hdr.state  = send_state[dat_tid];
    dat_out.hdr.poison = send_poison[dat_tid];
  end

  assign dat_out.valid = dat_valid;
  assign dat_out.data  = '0;
  assign take_send     = take_rsp | take_dat;

  // ---- Memory posts --------------------------------------------------------
  logic post_valid;
  tid_t post_tid;

  hk_race_queue u_queue_post (
      .clk      (clk),
      .rst_n    (rst_n),
      .request  (want_post),
      .ready    (wr_ready),
      .take     (take_post),
      .load_mask(post_loaded),
      .valid    (post_valid),
      .tid      (post_tid)
  );

  // The line is taken with the pick, which keeps the tracker select out of
  // the write buffer's line compare.
  line_t post_line_next;
  line_t post_line;

  always_comb begin
    post_line_next = '0;
    for (int t = 0; t < NUM_TRK; t++) begin
      if (post_loaded[t]) post_line_next = post_line_next | trk.ent_line[t];
    end
  end

  always_ff @(posedge clk) begin
    if (post_loaded != '0) post_line <= post_line_next;
  end

  assign mem.wr_valid = post_valid;
  assign mem.wr_tid   = post_tid;
  assign mem.wr_line  = post_line;

  // ---- Atomic start --------------------------------------------------------
  logic exec_valid;
  tid_t exec_tid;

  hk_race_queue u_queue_exec (
      .clk      (clk),
      .rst_n    (rst_n),
      .request  (want_exec),
      .ready    (exec_ready),
      .take     (take_exec),
      .load_mask(exec_loaded),
      .valid    (exec_valid),
      .tid      (exec_tid)
  );

  assign atom.exec_valid = exec_valid;
  assign atom.exec_tid   = exec_tid;
  assign atom.exec_op    = trk.ent_atom_op[exec_tid];
  assign atom.exec_word  = trk.ent_word[exec_tid];
  assign atom.exec_dst   = trk.ent_src[exec_tid];
  assign atom.exec_txn   = trk.ent_txn[exec_tid];
  assign atom.exec_addr  = {trk.ent_line[exec_tid], trk.ent_word[exec_tid], 3'b000};
  assign atom.exec_fail  = exec_fail[exec_tid];

  // ---- I/O events ------------------------------------------------------------
  // The I/O unit takes an event in every cycle.
  logic io_ev_valid;
  tid_t io_ev_tid;

  /* verilator lint_off UNUSEDSIGNAL */
  tid_mask_t io_loaded;
  /* verilator lint_on UNUSEDSIGNAL */

  hk_race_queue u_queue_io (
      .clk      (clk),
      .rst_n    (rst_n),
      .request  (want_io),
      .ready    (1'b1),
      .take     (take_io),
      .load_mask(io_loaded),
      .valid    (io_ev_valid),
      .tid      (io_ev_tid)
  );

  assign io.ev_valid = io_ev_valid;
  assign io.ev_tid   = io_ev_tid;
  assign io.ev_fail  = io_fail[io_ev_tid];

  // ---- Release ---------------------------------------------------------------
  // Two round-robin picks, one over even and one over odd trackers, so the two
  // ports never meet on a tracker and neither pick waits on the other.
  localparam int HALF_TRK = NUM_TRK / 2;

  typedef logic [HALF_TRK-1:0] half_mask_t;

  half_mask_t rel_req  [2];
  half_mask_t rel_grant[2];
  tid_t       rel_pick [2];
  logic       rel_any  [2];
  logic       rel_valid[2];
  tid_t       rel_tid  [2];

  for (genvar k = 0; k < 2; k++) begin : g_rel_pick
    logic [TID_W-2:0] half_index;

    for (genvar i = 0; i < HALF_TRK; i++) begin : g_half
      assign rel_req[k][i]   = want_rel[2*i+k];
      assign take_rel[2*i+k] = rel_grant[k][i];
    end

    hk_race_pick #(
        .WIDTH(HALF_TRK),
        .IDX_W(TID_W - 1)
    ) u_pick_rel (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(rel_req[k]),
        .take   (rel_any[k]),
        .grant  (rel_grant[k]),
        .index  (half_index),
        .any    (rel_any[k])
    );

    assign rel_pick[k] = {half_index, k[0]};
  end

  // Releases leave registered. A picked tracker is already idle in its slot,
  // so it cannot be picked again in the next cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rel_valid[0] <= 1'b0;
      rel_valid[1] <= 1'b0;
      rel_tid[0]   <= '0;
      rel_tid[1]   <= '0;
    end else begin
      rel_valid[0] <= rel_any[0];
      rel_valid[1] <= rel_any[1];
      rel_tid[0]   <= rel_pick[0];
      rel_tid[1]   <= rel_pick[1];
    end
  end

  // ---- Maintenance view ----------------------------------------------------
  assign maint.res_valid    = walk_valid;
  assign maint.res          = walk_res;
  assign maint.res_way      = dec_alloc_way;
  assign maint.res_tid      = trk.rc_tid;
  assign maint.rel_valid[0] = rel_valid[0];
  assign maint.rel_valid[1] = rel_valid[1];
  assign maint.rel_tid[0]   = rel_tid[0];
  assign maint.rel_tid[1]   = rel_tid[1];
  assign trk.wk_pass        = walk_valid;

  // ---- Owner error report --------------------------------------------------
  logic   owner_err_q;
  line_t  owner_err_line;
  agent_t owner_err_src;

  always_ff @(posedge clk) begin
    if (!rst_n) owner_err_q <= 1'b0;
    else owner_err_q <= owner_error;
  end

  always_ff @(posedge clk) begin
    if (owner_error) begin
      owner_err_line <= dec_line;
      owner_err_src  <= dec_src;
    end
  end

  always_comb begin
    err_owner.rec           = '0;
    err_owner.rec.cls       = ERR_PROTO;
    err_owner.rec.detail    = PE_OWNER;
    err_owner.rec.line      = owner_err_line;
    err_owner.rec.src_valid = 1'b1;
    err_owner.rec.src       = ERR_SRC_W'(owner_err_src);
  end

  assign err_owner.valid  = owner_err_q;

  assign trk.rel_valid[0] = rel_valid[0];
  assign trk.rel_valid[1] = rel_valid[1];
  assign trk.rel_tid[0]   = rel_tid[0];
  assign trk.rel_tid[1]   = rel_tid[1];
  assign io.rel_valid[0]  = rel_valid[0];
  assign io.rel_valid[1]  = rel_valid[1];
  assign io.rel_tid[0]    = rel_tid[0];
  assign io.rel_tid[1]    = rel_tid[1];

endmodule
