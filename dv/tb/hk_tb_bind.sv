// ============================================================================
// hk_tb_bind.sv  Testbench monitors bound into the design
// ============================================================================

// The monitors in the units take their enable from the unit's checker enable
// (rtl/chk/hk_bind.sv), which waits for the unit's first reset.

bind hk_dir_pipe hk_tb_commit_mon u_tb_commit_mon (
    .clk      (clk),
    .rst_n    (u_arm.armed),
    .valid    (commit.valid),
    .tid      (commit.tid),
    .line     (commit.line),
    .entry    (commit.entry),
    .vic_valid(commit.vic_valid),
    .vic_tid  (commit.vic_tid),
    .vic_line (commit.vic_line),
    .vic_entry(commit.vic_entry)
);

// ---- Port checkers --------------------------------------------------------------
bind hk_top hk_tb_reset_chk u_tb_reset_chk (.*);
bind hk_top hk_tb_io_turn_chk #(
    .IO_ID_W(IO_ID_W)
) u_tb_io_turn_chk (
    .*
);

// The recall queue has no checker of its own, so the ticket monitor gets an
// enable of its own, armed from the first reset as the checkers are.
bind hk_tracker_recall hk_chk_arm u_tb_arm (
    .clk    (clk),
    .rst_n  (rst_n),
    .port_on(1'b1)
);

bind hk_tracker_recall hk_tb_ticket_mon #(
    .TICKETS(hk_pkg::NUM_TICKET)
) u_tb_ticket_mon (
    .clk  (clk),
    .rst_n(u_tb_arm.armed),
    .take (tkt_take_m),
    .give (tkt_give_m),
    .pass (tkt_pass_m),
    .leave(tkt_end_m),
    .stop (tkt_stop_m)
);

// ---- Cover points --------------------------------------------------------------
bind hk_top hk_tb_cov_top #(
    .IO_ID_W(IO_ID_W)
) u_tb_cov_top (
    .*
);

bind hk_race hk_tb_cov_race u_tb_cov_race (
    .clk           (clk),
    .rst_n         (u_arm.armed),
    .dec_valid     (decide.valid),
    .dec_op        (decide.op),
    .dec_hit       (decide.hit),
    .dec_hit_entry (decide.hit_entry),
    .dec_alloc_kind(decide.alloc_kind),
    .dec_fenced    (decide.fenced),
    .wr_en         (decide.wr_en),
    .wr_entry      (decide.wr_entry),
    .replay        (decide.replay),
    .ent_valid     (trk.ent_valid),
    .ent_line      (trk.ent_line),
    .ent_opcode    (trk.ent_opcode),
    .rc_valid      (trk.rc_valid),
    .rc_ok         (trk.rc_ok),
    .rc_tid        (trk.rc_tid),
    .rc_line       (trk.rc_line),
    .cl_valid      (trk.cl_valid),
    .cl_ok         (trk.cl_ok),
    .inst_valid    (trk.inst_valid),
    .wk_valid      (trk.wk_valid),
    .wk_ok         (trk.wk_ok),
    .wk_queued     (trk.wk_queued),
    .rel0_valid    (trk.rel_valid[0]),
    .rel0_tid      (trk.rel_tid[0]),
    .rel1_valid    (trk.rel_valid[1]),
    .rel1_tid      (trk.rel_tid[1]),
    .exec_valid    (atom.exec_valid),
    .exec_ready    (atom.exec_ready),
    .exec_op       (atom.exec_op),
    .exec_fail     (atom.exec_fail),
    .io_ev_valid   (io.ev_valid),
    .io_ev_fail    (io.ev_fail),
    .rd_live       (rd_live),
    .rd_done       (rd_done),
    .rd_done_tid   (rd_done_tid),
    .drop_waiting  (drop_waiting)
);

bind hk_tracker hk_tb_cov_trk u_tb_cov_trk (
    .clk      (clk),
    .rst_n    (u_arm.armed),
    .req_valid(req.valid),
    .req_hdr  (req.hdr),
    .n_valid  (lookup.n_valid),
    .n_op     (lookup.n_op),
    .cl_valid (trk.cl_valid),
    .cl_line  (trk.cl_line),
    .rel_valid(trk.rel_valid),
    .rel_tid  (trk.rel_tid),
    .ent_line (trk.ent_line)
);

// The log's own inputs, so the walk's FENCE reports are counted as well
bind hk_maint hk_tb_cov_log #(
    .SOURCES(NUM_SRC)
) u_tb_cov_log (
    .clk      (clk),
    .rst_n    (u_arm.armed),
    .rpt_valid(rpt_valid),
    .rpt_rec  (rpt_rec)
);

bind hk_retry hk_tb_cov_retry u_tb_cov_retry (
    .clk       (clk),
    .rst_n     (u_arm.armed),
    .req_valid (ctl.req_valid),
    .req_credit(ctl.req_credit),
    .req_cls   (ctl.req_cls),
    .gen_free  (ctl.gen_free),
    .admit     (ctl.admit),
    .unc_admit (unc_admit),
    .retry     (retry),
    .cred_err  (cred_err),
    .err_spend (err_spend),
    .grant     (grant),
    .pick_cls  (pick_cls),
    .rec_gen   (ctl.rec_gen),
    .rsp_valid (rsp_out.valid),
    .rsp_ready (rsp_out.ready),
    .rsp_opcode(rsp_out.hdr.opcode),
    .elig_any  (elig_any),
    .kept_ok   (u_chk.kept_ok_c),
    .shared_ok (shared_ok),
    .shared_gt0(shared_gt0),
    .queued    (queued),
    .reserve   (qos.reserve),
    .limit     (qos.limit)
);
