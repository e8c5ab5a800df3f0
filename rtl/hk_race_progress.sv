// ============================================================================
// hk_race_progress.sv  Transaction progress, sender checks and release
// ============================================================================

module hk_race_progress
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic alloc_valid,
    input tid_t alloc_tid,

    // ---- P5 decision -------------------------------------------------------
    input logic    set_req,
    input tid_t    req_tid,
    input logic    set_recall,
    input tid_t    recall_tid,
    input logic    recall_job,
    input logic    read_reset,
    input logic    keep_read,
    input logic    plan_need_data,
    input logic    plan_acks,
    input logic    plan_fwd,
    input logic    plan_fwd_data,
    input logic    plan_comp_ack,
    input logic    plan_write_data,
    input logic    plan_wb_post,
    input logic    plan_send,
    input opcode_e plan_send_op,
    input logic    plan_send_err,
    input cstate_e plan_state,
    input logic    plan_poison,
    input logic    plan_exec,
    input logic    plan_exec_fail,
    input logic    plan_snp_post,
    input logic    plan_io,
    input logic    plan_io_merge,
    input logic    plan_io_fail,
    input logic    plan_stash,
    input logic    stash_drop_in,
    input logic    pass_done,

    // ---- Registered side effects and snoop jobs ----------------------------
    input logic       rd1_valid,
    input logic       load_valid,
    input tid_t       load_tid,
    input logic       loaded_valid,
    input tid_t       loaded_tid,
    input logic       job_valid,
    input tid_t       job_tid,
    input sharers_t   job_targets,
    input logic       job_skip,
    input agent_t     job_skip_id,
    input agent_t     ent_src     [NUM_TRK],
    input line_t      ent_line    [NUM_TRK],
    input stash_req_t ent_stash   [NUM_TRK],

    // ---- Events ------------------------------------------------------------
    input logic      rsp_valid_in,
    input flit_hdr_t rsp_hdr,
    input tid_mask_t rsp_hot,
    input logic      probe_valid,
    input flit_hdr_t probe_hdr,
    input logic      dat_valid_in,
    input opcode_e   dat_opcode,
    input tid_t      dat_htid,
    input logic      dat_beat,
    input cstate_e   dat_state,
    input logic      rd_done,
    input tid_t      rd_done_tid,
    input logic      drop_valid,
    input tid_t      drop_tid,
    input logic      wr_posted,
    input tid_t      wr_posted_tid,
    input logic      rsp_valid,
    input logic      rsp_ready,
    input tid_t      rsp_tid,
    input logic      dat_done,
    input tid_t      dat_done_tid,
    input logic      atom_done,
    input tid_t      atom_done_tid,
    input logic      io_merged_valid,
    input tid_t      io_merged_tid,
    input logic      io_line_poison,
    input tid_mask_t ack_zero,

    // ---- Picks -------------------------------------------------------------
    input tid_mask_t take_send,
    input tid_mask_t take_post,
    input tid_mask_t take_exec,
    input tid_mask_t take_io,
    input tid_mask_t take_vis,
    input tid_mask_t take_pass,
    input tid_mask_t drop_waiting,

    // ---- Requests and state ------------------------------------------------
    output tid_mask_t busy,
    output tid_mask_t want_rsp,
    output tid_mask_t want_dat,
    output tid_mask_t want_post,
    output tid_mask_t want_exec,
    output tid_mask_t want_io,
    output tid_mask_t want_vis,
    output tid_mask_t want_pass,
    output tid_mask_t want_drop,
    output tid_mask_t dat_ok,
    output tid_mask_t ack_wait,
    output tid_mask_t mem_in,
    output tid_mask_t rd_live,
    output tid_mask_t sending,
    output opcode_e   send_op    [NUM_TRK],
    output logic      send_err   [NUM_TRK],
    output cstate_e   send_state [NUM_TRK],
    output logic      send_poison[NUM_TRK],
    output logic      exec_fail  [NUM_TRK],
    output logic      io_fail    [NUM_TRK],

    // ---- Sender check results, ack counters and release --------------------
    output logic     dat_keep,
    output logic     dat_hold,
    output logic     err_valid,
    output err_rec_t err_rec,
    output logic     ack_dec_valid[2],
    output tid_t     ack_dec_tid  [2],
    input  logic     rel_hold,
    output logic     rel_valid    [2],
    output tid_t     rel_tid      [2],

    // ---- Stash outcomes ----------------------------------------------------
    output logic stash_acc,
    output logic stash_dec,
    output logic stash_drop
);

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
  logic    setup_stash;
  logic    setup_stash_drop;
  logic    setup_pass;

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
      setup_stash      <= 1'b0;
      setup_stash_drop <= 1'b0;
      setup_pass       <= 1'b0;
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
      setup_stash      <= plan_stash;
      setup_stash_drop <= stash_drop_in;
      setup_pass       <= pass_done;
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
  tid_mask_t stash_ack_hit;
  tid_mask_t pass_done_hit;
  tid_mask_t ack_loading;
  logic      rsp_take;
  opcode_e   rsp_take_op;
  tid_t      rsp_take_tid;
  logic      rsp_take_acc;
  logic      rsp_moved;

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
  assign io_merged_hit  = tid_bit(io_merged_valid, io_merged_tid);
  assign stash_ack_hit  = tid_bit(rsp_take && rsp_take_op == OP_STASH_ACK, rsp_take_tid);
  assign pass_done_hit  = setup_pass ? setup_req_hot : '0;
  assign ack_loading    = tid_bit(load_valid, load_tid) | tid_bit(loaded_valid, loaded_tid);
  assign rsp_moved      = rsp_valid && rsp_ready;

  // ---- Tracker progress ----------------------------------------------------
  tid_mask_t want_rel;
  tid_mask_t comp_wait;
  tid_mask_t fwd_ack_ok;
  tid_mask_t fwd_dat_ok;
  tid_mask_t wd_wait;
  tid_mask_t snp_data_done;
  tid_mask_t take_rel;
  tid_mask_t stash_wait;
  tid_mask_t stash_bad;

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
        .plan_stash     (setup_stash),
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
        .merged_poison  (io_line_poison),
        .ack_zero       (ack_zero[t]),
        .ack_loading    (ack_loading[t]),
        .stash_ack      (stash_ack_hit[t]),
        .stash_acc      (rsp_take_acc),
        .pass_done      (pass_done_hit[t]),
        .take_send      (take_send[t]),
        .take_post      (take_post[t]),
        .take_exec      (take_exec[t]),
        .take_io        (take_io[t]),
        .take_rel       (take_rel[t]),
        .take_vis       (take_vis[t]),
        .take_pass      (take_pass[t]),
        .drop_waiting   (drop_waiting[t]),
        .busy           (busy[t]),
        .want_rsp       (want_rsp[t]),
        .want_dat       (want_dat[t]),
        .want_post      (want_post[t]),
        .want_exec      (want_exec[t]),
        .want_io        (want_io[t]),
        .want_drop      (want_drop[t]),
        .want_rel       (want_rel[t]),
        .want_vis       (want_vis[t]),
        .want_pass      (want_pass[t]),
        .stash_wait     (stash_wait[t]),
        .stash_bad      (stash_bad[t]),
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
      .job_valid   (job_valid),
      .job_tid     (job_tid),
      .job_targets (job_targets),
      .job_skip    (job_skip),
      .job_skip_id (job_skip_id),
      .ent_src     (ent_src),
      .ent_line    (ent_line),
      .ent_stash   (ent_stash),
      .stash_wait  (stash_wait),
      .ack_wait    (ack_wait),
      .ack_zero    (ack_zero),
      .ack_loading (ack_loading),
      .comp_wait   (comp_wait),
      .fwd_ack_ok  (fwd_ack_ok),
      .fwd_dat_ok  (fwd_dat_ok),
      .wd_wait     (wd_wait),
      .rsp_valid   (rsp_valid_in),
      .rsp_hdr     (rsp_hdr),
      .rsp_hot     (rsp_hot),
      .rsp_take    (rsp_take),
      .rsp_take_op (rsp_take_op),
      .rsp_take_tid(rsp_take_tid),
      .rsp_take_acc(rsp_take_acc),
      .probe_valid (probe_valid),
      .probe_hdr   (probe_hdr),
      .dat_keep    (dat_keep),
      .dat_hold    (dat_hold),
      .err_valid   (err_valid),
      .err_rec     (err_rec)
  );

  // ---- Ack counting --------------------------------------------------------
  // SnpResp counts once it is checked, SnpRespData on its second beat.
  assign ack_dec_valid[0] = rsp_take && rsp_take_op == OP_SNP_RESP;
  assign ack_dec_tid[0]   = rsp_take_tid;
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

  assign ack_dec_valid[1] = ack_data_q;
  assign ack_dec_tid[1]   = ack_data_tid_q;

  // ---- Stash outcomes ------------------------------------------------------
  // A stash dropped at its lookup and a poisoned one may end in one cycle, so
  // drops are counted out one per cycle.
  localparam int DROP_OWED_W = IO_SLOT_W + 2;

  typedef logic [DROP_OWED_W-1:0] drop_owed_t;

  logic       poison_drop;
  drop_owed_t drop_owed;
  drop_owed_t drop_sum;

  assign poison_drop = (take_vis & stash_bad) != '0;
  assign drop_sum    = drop_owed + drop_owed_t'(setup_stash_drop) + drop_owed_t'(poison_drop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stash_acc  <= 1'b0;
      stash_dec  <= 1'b0;
      stash_drop <= 1'b0;
      drop_owed  <= '0;
    end else begin
      stash_acc  <= rsp_take && rsp_take_op == OP_STASH_ACK && rsp_take_acc;
      stash_dec  <= rsp_take && rsp_take_op == OP_STASH_ACK && !rsp_take_acc;
      stash_drop <= drop_sum != '0;
      drop_owed  <= (drop_sum != '0) ? drop_sum - drop_owed_t'(1) : '0;
    end
  end

  // ---- Release -------------------------------------------------------------
  // Two round-robin picks, one over even and one over odd trackers, so the two
  // ports never meet on a tracker and neither pick waits on the other. A pass
  // holding a recall tracker holds the releases of its decision cycle, so its
  // line's head cannot leave under it.
  localparam int HALF_TRK = NUM_TRK / 2;

  typedef logic [HALF_TRK-1:0] half_mask_t;

  half_mask_t rel_req  [2];
  half_mask_t rel_grant[2];
  tid_t       rel_pick [2];
  logic       rel_any  [2];

  for (genvar k = 0; k < 2; k++) begin : g_rel_pick
    logic [TID_W-2:0] half_index;

    for (genvar i = 0; i < HALF_TRK; i++) begin : g_half
      assign rel_req[k][i]   = want_rel[2*i+k] & ~rel_hold;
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

endmodule
