// ============================================================================
// hk_race.sv  Protocol decisions and transaction progress
// ============================================================================

module hk_race
  import hk_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             rst_progress_n,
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
          hk_stash_if.race  stash,
          hk_err_if.src     err_owner,
          hk_err_if.src     err_out
);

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
  tid_mask_t ack_wait;
  tid_t      dat_tid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_lookup = ^{decide.op.skip, decide.op.stash.valid, decide.alloc_entry.tag, evt.dat_hdr};
  assign unused_memory = ^{mem.rd_poison, mem.rd_err, mem.wr_err, mem.err_line};
  assign unused_tracker = ^{trk.ent_valid, rsp_out.done, rsp_out.done_tid};
  assign snp_done = snpjob.done;

  // ---- P5 decision ---------------------------------------------------------
  logic       hold_valid;
  set_t       hold_set;
  way_t       hold_way;
  logic       rc_valid;
  logic       stash_rc;
  logic       stash_drop;
  logic       pass_done;
  logic       plan_stash;
  logic       cl_valid;
  logic       park_valid;
  logic       retry_valid;
  logic       inst_valid;
  logic       wk_valid;
  logic       rec_need;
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
      .stash_way      (decide.stash_way),
      .stash_target   (decide.op.stash.target),
      .claim_way      (decide.op.claim_way),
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
      .hold_way       (hold_way),
      .rc_valid       (rc_valid),
      .stash_rc       (stash_rc),
      .cl_valid       (cl_valid),
      .park_valid     (park_valid),
      .retry_valid    (retry_valid),
      .inst_valid     (inst_valid),
      .wk_valid       (wk_valid),
      .rec_need       (rec_need),
      .walk_valid     (walk_valid),
      .walk_res       (walk_res),
      .owner_error    (owner_error),
      .stash_drop     (stash_drop),
      .pass_done      (pass_done),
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
      .plan_io_fail   (plan_io_fail),
      .plan_stash     (plan_stash)
  );

  // ---- Directory write and tracker operations ------------------------------
  assign decide.wr_en    = wr_en;
  assign decide.wr_way   = wr_way;
  assign decide.wr_entry = wr_entry;
  assign decide.replay   = replay;
  assign decide.vic_tid  = vic_tid;

  assign trk.rc_valid    = rc_valid || stash_rc;
  assign trk.rc_line     = dec_alloc_line;
  assign trk.cl_valid    = cl_valid;
  assign trk.cl_tid      = dec_tid;
  assign trk.cl_set      = line_set(dec_line);
  assign trk.cl_way      = dec_alloc_way;
  assign trk.cl_line     = dec_alloc_line;
  assign trk.wk_valid    = wk_valid;
  assign trk.wk_line     = dec_alloc_line;
  assign trk.tk_need     = rec_need;
  assign trk.tk_park     = park_valid;

  // ---- Snoop job -----------------------------------------------------------
  assign snpjob.valid    = snp_valid;
  assign snpjob.tid      = snp_tid;
  assign snpjob.kind     = snp_kind;
  assign snpjob.targets  = snp_targets;
  assign snpjob.skip     = snp_skip;
  assign snpjob.skip_id  = snp_skip_id;
  assign snpjob.line     = snp_line;
  assign snpjob.fwd_id   = snp_fwd_id;
  assign snpjob.fwd_txn  = snp_fwd_txn;

  // ---- Registered P5 side effects ------------------------------------------
  logic      load_valid;
  tid_t      load_tid;
  logic      loaded_valid;
  tid_t      loaded_tid;
  logic      rd1_valid;
  logic      drop_valid;
  tid_t      drop_tid;
  tid_mask_t want_drop;
  tid_mask_t drop_waiting;
  tid_t      op_tid_q;

  hk_race_effect u_effect (
      .clk            (clk),
      .rst_n          (rst_n),
      .dec_tid        (dec_tid),
      .dec_aux_tid    (dec_aux_tid),
      .dec_line       (dec_line),
      .dec_src        (dec_src),
      .hold_valid     (hold_valid),
      .hold_set       (hold_set),
      .wr_way         (hold_way),
      .park_valid     (park_valid),
      .retry_valid    (retry_valid),
      .inst_valid     (inst_valid),
      .owner_error    (owner_error),
      .snp_valid      (snp_valid),
      .snp_ready      (snp_ready),
      .snp_tid        (snp_tid),
      .snp_kind       (snp_kind),
      .snp_targets    (snp_targets),
      .snp_skip       (snp_skip),
      .snp_skip_id    (snp_skip_id),
      .late_read      (late_read),
      .drop_read      (drop_read),
      .req_tid        (req_tid),
      .req_line       (req_line),
      .want_drop      (want_drop),
      .rd_live        (rd_live),
      .rd_done        (rd_done),
      .rd_done_tid    (rd_done_tid),
      .op_hold_q      (trk.hold_valid),
      .op_park_q      (trk.park_valid),
      .op_replay_q    (trk.replay_valid),
      .op_inst_q      (trk.inst_valid),
      .op_tid_q       (op_tid_q),
      .op_req_tid_q   (trk.hold_tid),
      .op_aux_q       (trk.inst_aux),
      .op_set_q       (trk.hold_set),
      .op_way_q       (trk.hold_way),
      .load_valid     (load_valid),
      .load_tid       (load_tid),
      .loaded_valid   (loaded_valid),
      .loaded_tid     (loaded_tid),
      .ack_cnt        (trk.ack_cnt),
      .rd1_valid      (rd1_valid),
      .rd1_tid        (mem.rd1_tid),
      .rd1_line       (mem.rd1_line),
      .drop_valid     (drop_valid),
      .drop_tid       (drop_tid),
      .drop_grant     (drop_grant),
      .drop_waiting   (drop_waiting),
      .owner_err_valid(err_owner.valid),
      .owner_err_rec  (err_owner.rec)
  );

  assign trk.ack_load_valid = load_valid;
  assign trk.ack_load_tid   = load_tid;
  assign mem.rd1_valid      = rd1_valid;
  assign mem.drop_valid     = drop_valid;
  assign mem.drop_tid       = drop_tid;
  assign trk.park_tid       = op_tid_q;
  assign trk.replay_tid     = op_tid_q;
  assign trk.inst_tid       = op_tid_q;

  // ---- Tracker progress ----------------------------------------------------
  tid_mask_t want_rsp;
  tid_mask_t want_dat;
  tid_mask_t want_post;
  tid_mask_t want_exec;
  tid_mask_t want_io;
  tid_mask_t want_vis;
  tid_mask_t want_pass;
  tid_mask_t take_send;
  tid_mask_t take_post;
  tid_mask_t take_exec;
  tid_mask_t take_io;
  tid_mask_t take_vis;
  tid_mask_t take_pass;
  opcode_e   send_op    [NUM_TRK];
  logic      send_err   [NUM_TRK];
  cstate_e   send_state [NUM_TRK];
  logic      send_poison[NUM_TRK];
  logic      exec_fail  [NUM_TRK];
  logic      io_fail    [NUM_TRK];
  logic      rsp_valid;
  tid_t      rsp_tid;
  logic      rel_valid  [      2];
  tid_t      rel_tid    [      2];

  hk_race_progress u_progress (
      .clk            (clk),
      .rst_n          (rst_progress_n),
      .alloc_valid    (alloc_valid),
      .alloc_tid      (alloc_tid),
      .set_req        (set_req),
      .req_tid        (req_tid),
      .set_recall     (set_recall),
      .recall_tid     (recall_tid),
      .recall_job     (recall_job),
      .read_reset     (read_reset),
      .keep_read      (keep_read),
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
      .plan_io_fail   (plan_io_fail),
      .plan_stash     (plan_stash),
      .stash_drop_in  (stash_drop),
      .pass_done      (pass_done),
      .rd1_valid      (rd1_valid),
      .load_valid     (load_valid),
      .load_tid       (load_tid),
      .loaded_valid   (loaded_valid),
      .loaded_tid     (loaded_tid),
      .job_valid      (snp_valid && snp_ready),
      .job_tid        (snp_tid),
      .job_targets    (snp_targets),
      .job_skip       (snp_skip),
      .job_skip_id    (snp_skip_id),
      .ent_src        (trk.ent_src),
      .ent_line       (trk.ent_line),
      .ent_stash      (trk.ent_stash),
      .rsp_valid_in   (rsp_valid_in),
      .rsp_hdr        (evt.rsp_hdr),
      .rsp_hot        (evt.rsp_hot),
      .probe_valid    (evt.probe_valid),
      .probe_hdr      (evt.probe_hdr),
      .dat_valid_in   (dat_valid_in),
      .dat_opcode     (dat_opcode),
      .dat_htid       (dat_htid),
      .dat_beat       (dat_beat),
      .dat_state      (dat_state),
      .rd_done        (rd_done),
      .rd_done_tid    (rd_done_tid),
      .drop_valid     (drop_valid),
      .drop_tid       (drop_tid),
      .wr_posted      (wr_posted),
      .wr_posted_tid  (wr_posted_tid),
      .rsp_valid      (rsp_valid),
      .rsp_ready      (rsp_ready),
      .rsp_tid        (rsp_tid),
      .dat_done       (dat_done),
      .dat_done_tid   (dat_done_tid),
      .atom_done      (atom_done),
      .atom_done_tid  (atom_done_tid),
      .io_merged_valid(io.merged_valid),
      .io_merged_tid  (io.merged_tid),
      .io_line_poison (io.merged_poison),
      .ack_zero       (trk.ack_zero),
      .take_send      (take_send),
      .take_post      (take_post),
      .take_exec      (take_exec),
      .take_io        (take_io),
      .take_vis       (take_vis),
      .take_pass      (take_pass),
      .drop_waiting   (drop_waiting),
      .busy           (busy),
      .want_rsp       (want_rsp),
      .want_dat       (want_dat),
      .want_post      (want_post),
      .want_exec      (want_exec),
      .want_io        (want_io),
      .want_vis       (want_vis),
      .want_pass      (want_pass),
      .want_drop      (want_drop),
      .dat_ok         (dat_ok),
      .ack_wait       (ack_wait),
      .mem_in         (mem_in),
      .rd_live        (rd_live),
      .sending        (sending),
      .send_op        (send_op),
      .send_err       (send_err),
      .send_state     (send_state),
      .send_poison    (send_poison),
      .exec_fail      (exec_fail),
      .io_fail        (io_fail),
      .dat_keep       (evt.dat_keep),
      .dat_hold       (evt.dat_hold),
      .err_valid      (err_out.valid),
      .err_rec        (err_out.rec),
      .ack_dec_valid  (trk.ack_dec_valid),
      .ack_dec_tid    (trk.ack_dec_tid),
      .rel_hold       (trk.rel_hold),
      .rel_valid      (rel_valid),
      .rel_tid        (rel_tid),
      .stash_acc      (stash.acc),
      .stash_dec      (stash.dec),
      .stash_drop     (stash.drop)
  );

  // ---- Outbound messages, posts, atomics and I/O events --------------------
  logic dat_valid;
  logic post_valid;
  tid_t post_tid;
  logic exec_valid;
  tid_t exec_tid;

  hk_race_send u_send (
      .clk             (clk),
      .rst_n           (rst_n),
      .trk_line        (trk.ent_line),
      .trk_src         (trk.ent_src),
      .trk_txn         (trk.ent_txn),
      .trk_atom_op     (trk.ent_atom_op),
      .trk_word        (trk.ent_word),
      .trk_stash       (trk.ent_stash),
      .slot_send_op    (send_op),
      .slot_send_err   (send_err),
      .slot_send_state (send_state),
      .slot_send_poison(send_poison),
      .slot_exec_fail  (exec_fail),
      .slot_io_fail    (io_fail),
      .want_rsp        (want_rsp),
      .want_dat        (want_dat),
      .want_post       (want_post),
      .want_exec       (want_exec),
      .want_io         (want_io),
      .want_vis        (want_vis),
      .want_pass       (want_pass),
      .take_send       (take_send),
      .take_post       (take_post),
      .take_exec       (take_exec),
      .take_io         (take_io),
      .take_vis        (take_vis),
      .take_pass       (take_pass),
      .rsp_ready       (rsp_ready),
      .rsp_valid       (rsp_valid),
      .rsp_tid         (rsp_tid),
      .rsp_hdr         (rsp_out.hdr),
      .dat_ready       (dat_ready),
      .dat_valid       (dat_valid),
      .dat_tid         (dat_tid),
      .dat_hdr         (dat_out.hdr),
      .wr_ready        (wr_ready),
      .post_valid      (post_valid),
      .post_tid        (post_tid),
      .post_line       (mem.wr_line),
      .exec_ready      (exec_ready),
      .exec_valid      (exec_valid),
      .exec_tid        (exec_tid),
      .exec_op         (atom.exec_op),
      .exec_word       (atom.exec_word),
      .exec_dst        (atom.exec_dst),
      .exec_txn        (atom.exec_txn),
      .exec_addr       (atom.exec_addr),
      .exec_fail       (atom.exec_fail),
      .io_ev_valid     (io.ev_valid),
      .io_ev_tid       (io.ev_tid),
      .io_ev_fail      (io.ev_fail),
      .vis_valid       (io.vis_valid),
      .vis_tid         (io.vis_tid),
      .pass_valid      (trk.rel_pass_valid),
      .pass_tid        (trk.rel_pass_tid)
  );

  assign rsp_out.valid      = rsp_valid;
  assign rsp_out.data       = '0;
  assign dat_out.valid      = dat_valid;
  assign dat_out.data       = '0;
  assign mem.wr_valid       = post_valid;
  assign mem.wr_tid         = post_tid;
  assign atom.exec_valid    = exec_valid;
  assign atom.exec_tid      = exec_tid;

  // ---- Maintenance view ----------------------------------------------------
  assign maint.res_valid    = walk_valid;
  assign maint.res          = walk_res;
  assign maint.res_way      = dec_alloc_way;
  assign maint.res_tid      = trk.rc_tid;
  assign maint.rel_valid[0] = rel_valid[0];
  assign maint.rel_valid[1] = rel_valid[1];
  assign maint.rel_tid[0]   = rel_tid[0];
  assign maint.rel_tid[1]   = rel_tid[1];

  // ---- Releases ------------------------------------------------------------
  assign trk.rel_valid[0]   = rel_valid[0];
  assign trk.rel_valid[1]   = rel_valid[1];
  assign trk.rel_tid[0]     = rel_tid[0];
  assign trk.rel_tid[1]     = rel_tid[1];
  assign io.rel_valid[0]    = rel_valid[0];
  assign io.rel_valid[1]    = rel_valid[1];
  assign io.rel_tid[0]      = rel_tid[0];
  assign io.rel_tid[1]      = rel_tid[1];

endmodule
