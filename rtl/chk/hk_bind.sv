// ============================================================================
// hk_bind.sv  Checker modules bound into the units
// ============================================================================

// ---- Checker enables ----------------------------------------------------------
// Each checker runs once its unit has been reset and while the unit is out of
// reset.
bind hk_ingress hk_chk_arm u_arm (
    .clk    (clk),
    .rst_n  (rst_n),
    .port_on(1'b1)
);

bind hk_snoop hk_chk_arm u_arm (
    .clk    (clk),
    .rst_n  (rst_n),
    .port_on(1'b1)
);

bind hk_egress hk_chk_arm u_arm (
    .clk    (clk),
    .rst_n  (rst_n),
    .port_on(1'b1)
);

bind hk_mem hk_chk_arm u_arm (
    .clk    (clk),
    .rst_n  (rst_n),
    .port_on(1'b1)
);

bind hk_dbuf hk_chk_arm u_arm (
    .clk    (clk),
    .rst_n  (rst_n),
    .port_on(1'b1)
);

bind hk_atomic hk_chk_arm u_arm (
    .clk    (clk),
    .rst_n  (rst_n),
    .port_on(1'b1)
);

bind hk_dir_pipe hk_chk_arm u_arm (
    .clk    (clk),
    .rst_n  (rst_n),
    .port_on(1'b1)
);

bind hk_tracker hk_chk_arm u_arm (
    .clk    (clk),
    .rst_n  (rst_n),
    .port_on(1'b1)
);

bind hk_retry hk_chk_arm u_arm (
    .clk    (clk),
    .rst_n  (rst_n),
    .port_on(1'b1)
);

bind hk_race hk_chk_arm u_arm (
    .clk    (clk),
    .rst_n  (rst_n),
    .port_on(1'b1)
);

bind hk_race_effect hk_chk_arm u_arm (
    .clk    (clk),
    .rst_n  (rst_n),
    .port_on(1'b1)
);

bind hk_io hk_chk_arm u_arm (
    .clk    (clk),
    .rst_n  (rst_n),
    .port_on(hk_top.io_on)
);

bind hk_maint hk_chk_arm u_arm (
    .clk    (clk),
    .rst_n  (rst_n),
    .port_on(hk_top.apb_on)
);

// ---- Checkers ------------------------------------------------------------------

bind hk_ingress hk_ingress_chk u_chk (
    .*,
    .rst_n        (u_arm.armed),
    .req_valid    (req.valid),
    .req_ready    (req.ready),
    .req_hdr      (req.hdr),
    .req_opnd     (req.opnd),
    .req_bad      (req.bad),
    .dbuf_wr_valid(dbuf_wr.valid),
    .dbuf_wr_ready(dbuf_wr.ready),
    .dbuf_wr_tid  (dbuf_wr.tid),
    .dbuf_wr_beat (dbuf_wr.beat)
);

bind hk_snoop hk_snoop_chk u_chk (
    .*,
    .rst_n         (u_arm.armed),
    .job_valid     (job.valid),
    .job_tid       (job.tid),
    .job_kind      (job.kind),
    .job_targets   (job.targets),
    .job_skip      (job.skip),
    .job_skip_id   (job.skip_id),
    .job_line      (job.line),
    .job_fwd_id    (job.fwd_id),
    .job_fwd_txn   (job.fwd_txn),
    .active_kind   (active_info_q.kind),
    .active_line   (active_info_q.line),
    .active_fwd_id (active_info_q.fwd_id),
    .active_fwd_txn(active_info_q.fwd_txn),
    .snp_valid     (snp_out.valid),
    .snp_ready     (snp_out.ready),
    .snp_hdr       (snp_out.hdr)
);

bind hk_egress hk_egress_chk u_chk (
    .*,
    .rst_n          (u_arm.armed),
    .rsp_race_valid (rsp_race.valid),
    .rsp_race_ready (rsp_race.ready),
    .rsp_retry_valid(rsp_retry.valid),
    .rsp_retry_ready(rsp_retry.ready),
    .snp_valid      (snp.valid),
    .snp_ready      (snp.ready),
    .dbuf_rd_valid  (dbuf_rd.valid),
    .dbuf_rd_ready  (dbuf_rd.ready),
    .dbuf_rd_tid    (dbuf_rd.tid),
    .dbuf_rd_beat   (dbuf_rd.beat),
    .dbuf_rd_rvalid (dbuf_rd.rvalid),
    .dat_race_push  (race_push),
    .dat_race_opcode(dat_race.hdr.opcode)
);

bind hk_mem hk_mem_chk u_chk (
    .*,
    .rst_n      (u_arm.armed),
    .wr_fire    (u_wbuf.wr_fire),
    .wr_replace (u_wbuf.replace),
    .wr_target  (u_wbuf.target),
    .entry_valid(u_wbuf.entry_valid),
    .queue_count(u_rd.queue_count),
    .queue_push0(u_rd.push0),
    .queue_push1(u_rd.push1),
    .queue_pop  (u_rd.pop),
    .rd0_valid  (cmd.rd0_valid),
    .rd0_tid    (cmd.rd0_tid),
    .rd0_line   (cmd.rd0_line),
    .rd1_valid  (cmd.rd1_valid),
    .rd1_tid    (cmd.rd1_tid),
    .rd1_line   (cmd.rd1_line),
    .trk_line   (trk.ent_line),
    .drop_valid (cmd.drop_valid),
    .drop_tid   (cmd.drop_tid),
    .rd_done    (cmd.rd_done),
    .rd_done_tid(cmd.rd_done_tid)
);

bind hk_dbuf hk_dbuf_chk u_chk (
    .*,
    .rst_n(u_arm.armed)
);

bind hk_atomic hk_atomic_chk u_chk (
    .*,
    .rst_n      (u_arm.armed),
    .exec_fire  (ctl.exec_valid && ctl.exec_ready),
    .done       (ctl.done),
    .res_valid  (res_out.valid),
    .res_ready  (res_out.ready),
    .res_hdr    (res_out.hdr),
    .res_data   (res_out.data),
    .read_due   (rd_valid[hk_pkg::DBUF_RD_LAT-1] && !last_job.fail),
    .read_rvalid(dbuf_rd.rvalid)
);

bind hk_dir_pipe hk_dir_pipe_chk u_chk (
    .*,
    .rst_n(u_arm.armed)
);

bind hk_tracker hk_tracker_chk u_chk (
    .*,
    .rst_n         (u_arm.armed),
    .req_valid     (req.valid),
    .req_ready     (req.ready),
    .req_hdr       (req.hdr),
    .rel_valid     (trk.rel_valid),
    .rel_tid       (trk.rel_tid),
    .rc_valid      (trk.rc_valid),
    .q_op_tid      (q_op_q.tid),
    .tkt_v         (u_recall.tkt_v),
    .tkt_asg       (u_recall.tkt_asg),
    .spare         (u_recall.spare),
    .s5_held       (u_recall.s5_held),
    .s5_asg        (u_recall.s5_asg),
    .ev_v          (u_recall.ev_v),
    .ev_asg        (u_recall.ev_asg),
    .ev_tkt        (u_recall.ev_tkt),
    .tkt_take_m    (u_recall.tkt_take_m),
    .tkt_give_m    (u_recall.tkt_give_m),
    .tkt_pass_m    (u_recall.tkt_pass_m),
    .tkt_end_m     (u_recall.tkt_end_m),
    .tkt_stop_m    (u_recall.tkt_stop_m),
    .req_bad       (req.bad),
    .rsp_valid     (rsp_out.valid),
    .rsp_ready     (rsp_out.ready),
    .rsp_hdr       (rsp_out.hdr),
    .n_valid       (lookup.n_valid),
    .n_op          (lookup.n_op),
    .n_take        (lookup.n_take),
    .n_kill        (lookup.n_kill),
    .rc_line       (trk.rc_line),
    .rc_ok         (trk.rc_ok),
    .rc_tid        (trk.rc_tid),
    .cl_valid      (trk.cl_valid),
    .cl_tid        (trk.cl_tid),
    .cl_line       (trk.cl_line),
    .cl_ok         (trk.cl_ok),
    .wk_valid      (trk.wk_valid),
    .wk_line       (trk.wk_line),
    .wk_ok         (trk.wk_ok),
    .wk_queued     (trk.wk_queued),
    .io_free_valid (io.free_valid),
    .io_free_tid   (io.free_tid),
    .q_valid       (lookup.q_valid),
    .q_op          (lookup.q_op),
    .q_take        (lookup.q_take),
    .hold_valid    (trk.hold_valid),
    .hold_tid      (trk.hold_tid),
    .replay_valid  (trk.replay_valid),
    .replay_tid    (trk.replay_tid),
    .park_valid    (trk.park_valid),
    .park_tid      (trk.park_tid),
    .inst_valid    (trk.inst_valid),
    .inst_tid      (trk.inst_tid),
    .inst_aux      (trk.inst_aux),
    .rel_pass_valid(trk.rel_pass_valid),
    .rel_pass_tid  (trk.rel_pass_tid),
    .ent_valid     (trk.ent_valid),
    .ent_line      (trk.ent_line),
    .ent_stash     (trk.ent_stash),
    .held_agent    (u_retry.held_agent),
    .held_io       (u_retry.held_io),
    .promised      (u_retry.promised)
);

bind hk_retry hk_retry_chk u_chk (
    .*,
    .rst_n     (u_arm.armed),
    .gen_free  (ctl.gen_free),
    .reserve   (qos.reserve),
    .limit     (qos.limit),
    .held      (qos.held),
    .req_valid (ctl.req_valid),
    .req_credit(ctl.req_credit),
    .req_bad   (ctl.req_bad),
    .req_cls   (ctl.req_cls),
    .req_src   (ctl.req_src),
    .io_cls    (ctl.io_cls),
    .io_want   (ctl.io_want),
    .gen_ok    (ctl.gen_ok),
    .ent_v     (u_queue.ent_v),
    .ent_src   (u_queue.ent_src),
    .ent_cls   (u_queue.ent_cls),
    .ins_m     (u_queue.ins_m),
    .shift_m   (u_queue.shift_m)
);

bind hk_race hk_race_chk u_chk (
    .*,
    .rst_n(u_arm.armed),
    .ack_load_cnt(trk.ack_cnt)
);

bind hk_race hk_stash_chk u_stash_chk (
    .clk           (clk),
    .rst_n         (u_arm.armed),
    .dec_valid     (decide.valid),
    .dec_op        (decide.op),
    .dec_hit       (decide.hit),
    .dec_hit_way   (decide.hit_way),
    .stash_way     (decide.stash_way),
    .snp_ready     (snp_ready),
    .stash_rc      (stash_rc),
    .rc_ok         (trk.rc_ok),
    .rc_hit        (hk_top.u_tracker.rc_hit),
    .set_req       (set_req),
    .req_tid       (req_tid),
    .plan_stash    (plan_stash),
    .lookup_drop   (stash_drop),
    .wr_way        (wr_way),
    .pipe_wr_en    (hk_top.u_dir_pipe.race_wr_en),
    .pipe_wr_way   (hk_top.u_dir_pipe.race_wr_way),
    .pipe_wr_entry (hk_top.u_dir_pipe.race_wr_entry),
    .take_vis      (take_vis),
    .stash_bad     (u_progress.stash_bad),
    .ack_take      (u_progress.rsp_take && u_progress.rsp_take_op == hk_pkg::OP_STASH_ACK),
    .ack_tid       (u_progress.rsp_take_tid),
    .ack_acc       (u_progress.rsp_take_acc),
    .dat_valid     (dat_out.valid),
    .dat_ready     (dat_out.ready),
    .dat_hdr       (dat_out.hdr),
    .rel_valid     (rel_valid),
    .rel_tid       (rel_tid),
    .line_poison   (hk_top.u_dbuf.line_poison),
    .stash_acc     (stash.acc),
    .stash_dec     (stash.dec),
    .stash_drop    (stash.drop),
    .drop_owed_full(&u_progress.drop_owed),
    .hold_v        (hk_top.u_tracker.hold_v),
    .hold_set      (hk_top.u_tracker.hold_set_q),
    .hold_way      (hk_top.u_tracker.hold_way_q)
);

bind hk_race_effect hk_race_effect_chk u_chk (
    .*,
    .rst_n(u_arm.armed)
);

// The I/O and APB checkers also stop while their port is gated. The masters
// sample rst_n with the block-edge register and may drop a transfer in the
// next cycle, while the units behind run on until their own reset.
bind hk_io hk_io_chk #(
    .IO_ID_W(IO_ID_W)
) u_chk (
    .*,
    .rst_n         (u_arm.port_armed),
    .w_last_exp    (u_wr.w_last),
    .awuser_valid  (awuser.valid),
    .aw_bad        (aw_burst.bad),
    .drop_io       (stash.drop_io),
    .stash_enable  (stash.enable),
    .trk_admit     (trk.admit),
    .trk_tid       (trk.tid),
    .trk_opcode    (trk.req_opcode),
    .trk_free_valid(trk.free_valid),
    .trk_free_tid  (trk.free_tid),
    .rel_valid     (race.rel_valid),
    .rel_tid       (race.rel_tid),
    .qos_map       (qos.map),
    .trk_req_valid (trk.req_valid),
    .trk_req_slot  (trk.req_slot),
    .trk_req_qos   (trk.req_qos),
    .trk_req_cls   (trk.req_cls),
    .cls_ok        (trk.cls_ok),
    .cls_wait      (trk.cls_wait)
);

bind hk_maint hk_maint_chk u_chk (
    .*,
    .rst_n        (u_arm.port_armed),
    .pass_valid   (walk.valid),
    .pass_take    (walk_take),
    .slot_take    (walk.take),
    .urgent       (walk.urgent),
    .init_done    (walk.init_done),
    .walk_busy    (walk_status[0]),
    .walk_done    (walk_status[1]),
    .walk_offer   (u_walk.state == u_walk.WS_OFFER || scrub_valid),
    .walk_result  (u_walk.state == u_walk.WS_RESULT),
    .walk_passing (u_walk.state == u_walk.WS_OFFER || u_walk.state == u_walk.WS_RESULT),
    .walk_idle    (u_walk.state == u_walk.WS_IDLE),
    .walk_drain   (u_walk.state == u_walk.WS_DRAIN),
    .res_q        (u_walk.res_q),
    .res_kind_q   (u_walk.res_kind_q),
    .walk_trk     (u_walk.walk_trk),
    .drain_wait   (u_walk.drain_wait),
    .wb_pending   (drain.pending),
    .skip         (u_walk.skip),
    .life_a       (hk_top.u_tracker.u_chk.a_now),
    .life_l       (hk_top.u_tracker.u_chk.l_now),
    .walk_held    (hk_top.u_tracker.u_chk.walk_held),
    .walk_k       (hk_top.u_tracker.u_chk.walk_k),
    .stash_acc    (stash.acc),
    .stash_dec    (stash.dec),
    .stash_drop   (stash.drop),
    .stash_drop_io(stash.drop_io)
);

bind hk_top hk_top_chk u_chk (
    .*,
    .ingress_rst_n(unit_rst_n[RST_INGRESS]),
    .egress_rst_n (unit_rst_n[RST_EGRESS]),
    .mem_rst_n    (unit_rst_n[RST_MEM]),
    .io_rst_n     (unit_rst_n[RST_IO]),
    .maint_rst_n  (unit_rst_n[RST_MAINT]),
    .crd_q        (u_egress.crd_q),
    .crd_rtn_q    (u_egress.crd_rtn_q)
);
