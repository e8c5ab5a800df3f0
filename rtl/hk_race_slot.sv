// ============================================================================
// hk_race_slot.sv  Progress of one tracker's transaction
// ============================================================================

module hk_race_slot
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---- Allocation and P5 set-up ------------------------------------------
    input  logic    alloc,
    input  logic    set_req,
    input  logic    set_recall,
    input  logic    recall_job,
    input  logic    read_reset,
    input  logic    keep_read,
    input  logic    late_read,
    input  logic    plan_need_data,
    input  logic    plan_acks,
    input  logic    plan_fwd,
    input  logic    plan_fwd_data,
    input  logic    plan_comp_ack,
    input  logic    plan_write_data,
    input  logic    plan_wb_post,
    input  logic    plan_send,
    input  opcode_e plan_send_op,
    input  logic    plan_send_err,
    input  cstate_e plan_state,
    input  logic    plan_poison,
    input  logic    plan_exec,
    input  logic    plan_exec_fail,
    input  logic    plan_snp_post,
    input  logic    plan_io,
    input  logic    plan_io_merge,
    input  logic    plan_io_fail,
    input  logic    plan_stash,

    // ---- Events ------------------------------------------------------------
    input  logic    fwd_ack,
    input  logic    comp_ack,
    input  logic    dat_beat,
    input  opcode_e dat_opcode,
    input  logic    dat_index,
    input  logic    dat_dirty,
    input  logic    rd_done,
    input  logic    drop_now,
    input  logic    wr_posted,
    input  logic    sent,
    input  logic    atom_done,
    input  logic    io_merged,
    input  logic    merged_poison,
    input  logic    ack_zero,
    input  logic    ack_loading,
    input  logic    stash_ack,
    input  logic    stash_acc,
    input  logic    pass_done,

    // ---- Picks -------------------------------------------------------------
    input logic take_send,
    input logic take_post,
    input logic take_exec,
    input logic take_io,
    input logic take_rel,
    input logic take_vis,
    input logic take_pass,
    input logic drop_waiting,

    // ---- Requests and state ------------------------------------------------
    output logic    busy,
    output logic    want_rsp,
    output logic    want_dat,
    output logic    want_post,
    output logic    want_exec,
    output logic    want_io,
    output logic    want_drop,
    output logic    want_rel,
    output logic    want_vis,
    output logic    want_pass,
    output logic    stash_wait,
    output logic    stash_bad,
    output logic    dat_ok,
    output logic    ack_wait,
    output logic    comp_wait,
    output logic    fwd_ack_ok,
    output logic    fwd_dat_ok,
    output logic    wd_wait,
    output logic    snp_data_done,
    output logic    mem_in,
    output logic    rd_live,
    output logic    sending,
    output opcode_e send_op,
    output logic    send_err,
    output cstate_e send_state,
    output logic    send_poison,
    output logic    exec_fail,
    output logic    io_fail
);

  // ---- State ---------------------------------------------------------------
  logic need_data, need_data_d;
  logic fwd_wait, fwd_wait_d;
  logic fwd_data, fwd_data_d;
  logic comp_ack_wait, comp_ack_wait_d;
  logic write_data, write_data_d;
  logic wb_post, wb_post_d;
  logic wd_dirty, wd_dirty_d;
  logic snp_post, snp_post_d;
  logic dirty_in, dirty_in_d;
  logic [1:0] seen, seen_d;
  logic send_pend, send_pend_d;
  logic send_busy, send_busy_d;
  logic exec_pend, exec_pend_d;
  logic exec_busy, exec_busy_d;
  logic post_pend, post_pend_d;
  logic post_busy, post_busy_d;
  logic io_pend, io_pend_d;
  logic io_busy, io_busy_d;
  logic io_merge, io_merge_d;
  logic stash_live, stash_live_d;
  logic vis_done, vis_done_d;
  logic sack_wait, sack_wait_d;
  logic pass_pend, pass_pend_d;
  logic pass_busy, pass_busy_d;
  logic line_poison, line_poison_d;
  logic    busy_d;
  logic    ack_wait_d;
  logic    mem_in_d;
  logic    rd_live_d;
  opcode_e send_op_d;
  logic    send_err_d;
  cstate_e send_state_d;
  logic    send_poison_d;
  logic    exec_fail_d;
  logic    io_fail_d;

  // ---- Readiness -----------------------------------------------------------
  // Memory data still in flight can land after dirty agent data is taken, so
  // anything that reads the line waits until that read has been dropped.
  // The requests to the picks are registered from the next state, so each
  // equals its combinational form one cycle on and the picks start at flops.
  logic data_ok_d;
  logic send_ready_d;
  logic sending_d;
  logic waiting_d;
  logic working_d;
  logic settled_d;

  assign sending = send_pend || send_busy || exec_pend || exec_busy || post_pend || post_busy
                || io_pend || io_busy;

  assign data_ok_d = (mem_in_d || dirty_in_d) && !rd_live_d;
  assign send_ready_d = send_pend_d && !ack_wait_d && (!need_data_d || data_ok_d);
  assign sending_d    = send_pend_d || send_busy_d || exec_pend_d || exec_busy_d
                     || post_pend_d || post_busy_d || io_pend_d || io_busy_d;
  assign working_d    = ack_wait_d || fwd_wait_d || comp_ack_wait_d || write_data_d || rd_live_d
                     || (|seen_d);
  assign waiting_d = working_d || stash_live_d;

  // A stashing write is visible where an ordinary write would be released
  assign settled_d = !working_d && !sending_d;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      want_rsp  <= 1'b0;
      want_dat  <= 1'b0;
      want_exec <= 1'b0;
      want_post <= 1'b0;
      want_io   <= 1'b0;
      want_rel  <= 1'b0;
      want_vis  <= 1'b0;
      want_pass <= 1'b0;
    end else begin
      want_rsp  <= send_ready_d && send_op_d != OP_COMP_DATA && send_op_d != OP_STASH_DATA;
      want_dat  <= send_ready_d && (send_op_d == OP_COMP_DATA || send_op_d == OP_STASH_DATA);
      want_exec <= exec_pend_d && !ack_wait_d && (exec_fail_d || data_ok_d);
      want_post <= post_pend_d && !post_busy_d;
      want_io   <= io_pend_d && !ack_wait_d && (!need_data_d || data_ok_d);
      want_rel  <= busy_d && !waiting_d && !sending_d;
      want_vis  <= stash_live_d && !vis_done_d && settled_d;
      want_pass <= pass_pend_d;
    end
  end

  // What the tracker expects from the agents, for the sender checks
  assign comp_wait  = comp_ack_wait;
  assign fwd_ack_ok = fwd_wait && seen == '0;
  assign fwd_dat_ok = fwd_wait && fwd_data;
  assign wd_wait    = write_data;
  assign dat_ok     = write_data || ack_wait || fwd_dat_ok;
  assign stash_wait = sack_wait;

  // The I/O unit reports the poison of the line it merged, so the stash is
  // decided on exactly the data that StashData would carry.
  assign stash_bad  = line_poison;

  // ---- Data beats ----------------------------------------------------------
  logic snp_beat;
  logic fwd_beat;
  logic wd_beat;
  logic beat_taken;
  logic msg_done;

  assign snp_beat      = dat_opcode == OP_SNP_RESP_DATA && ack_wait;
  assign fwd_beat      = dat_opcode == OP_FWD_ACK_DATA && fwd_wait && fwd_data;
  assign wd_beat       = dat_opcode == OP_WRITE_DATA && write_data;
  assign beat_taken    = dat_beat && (snp_beat || fwd_beat || wd_beat) && !seen[dat_index];
  assign msg_done      = beat_taken && seen[!dat_index];
  assign snp_data_done = msg_done && snp_beat;

  // ---- Next state ----------------------------------------------------------
  always_comb begin
    busy_d          = busy;
    need_data_d     = need_data;
    ack_wait_d      = ack_wait;
    fwd_wait_d      = fwd_wait;
    fwd_data_d      = fwd_data;
    comp_ack_wait_d = comp_ack_wait;
    write_data_d    = write_data;
    wb_post_d       = wb_post;
    wd_dirty_d      = wd_dirty;
    snp_post_d      = snp_post;
    dirty_in_d      = dirty_in;
    seen_d          = seen;
    send_pend_d     = send_pend;
    send_busy_d     = send_busy;
    exec_pend_d     = exec_pend;
    exec_busy_d     = exec_busy;
    post_pend_d     = post_pend;
    post_busy_d     = post_busy;
    mem_in_d        = mem_in;
    rd_live_d       = rd_live;
    send_op_d       = send_op;
    send_err_d      = send_err;
    send_state_d    = send_state;
    send_poison_d   = send_poison;
    exec_fail_d     = exec_fail;
    io_pend_d       = io_pend;
    io_busy_d       = io_busy;
    io_merge_d      = io_merge;
    io_fail_d       = io_fail;
    stash_live_d    = stash_live;
    vis_done_d      = vis_done;
    sack_wait_d     = sack_wait;
    pass_pend_d     = pass_pend;
    pass_busy_d     = pass_busy;
    line_poison_d   = line_poison;

    // New occupant. A recall tracker is allocated in the cycle of its P5
    // set-up, which takes precedence below.
    if (alloc && !busy) begin
      need_data_d = 1'b0;
      dirty_in_d  = 1'b0;
      seen_d      = '0;
      mem_in_d    = 1'b0;
      rd_live_d   = 1'b0;
    end

    // Acks counted down
    if (ack_wait && ack_zero && !ack_loading) ack_wait_d = 1'b0;

    // P5 set-up
    if (set_req || set_recall) begin
      busy_d          = 1'b1;
      need_data_d     = set_req && plan_need_data;
      ack_wait_d      = set_req ? plan_acks : recall_job;
      fwd_wait_d      = set_req && plan_fwd;
      fwd_data_d      = set_req && plan_fwd_data;
      comp_ack_wait_d = set_req && plan_comp_ack;
      write_data_d    = set_req && plan_write_data;
      wb_post_d       = set_req && plan_wb_post;
      wd_dirty_d      = 1'b0;
      snp_post_d      = set_recall || plan_snp_post;
      dirty_in_d      = 1'b0;
      seen_d          = '0;
      send_pend_d     = set_req && plan_send;
      send_busy_d     = 1'b0;
      exec_pend_d     = set_req && plan_exec;
      exec_busy_d     = 1'b0;
      post_pend_d     = 1'b0;
      post_busy_d     = 1'b0;
      send_op_d       = plan_send_op;
      send_err_d      = plan_send_err;
      send_state_d    = plan_state;
      send_poison_d   = plan_poison;
      exec_fail_d     = set_req && plan_exec_fail;
      io_pend_d       = set_req && plan_io;
      io_busy_d       = 1'b0;
      io_merge_d      = set_req && plan_io_merge;
      io_fail_d       = set_req && plan_io_fail;
      stash_live_d    = set_req && plan_stash;
      vis_done_d      = 1'b0;
      sack_wait_d     = 1'b0;
      pass_pend_d     = 1'b0;
      pass_busy_d     = 1'b0;
      line_poison_d   = 1'b0;
      if (set_recall) begin
        mem_in_d  = 1'b0;
        rd_live_d = 1'b0;
      end
    end

    // Memory read. A rd_done in the cycle of this tracker's drop belongs to the
    // dropped read and is ignored.
    if (keep_read && !mem_in && !rd_done) rd_live_d = 1'b1;
    if (late_read) rd_live_d = 1'b1;
    if (rd_done && !drop_now) begin
      mem_in_d  = 1'b1;
      rd_live_d = 1'b0;
    end
    if (drop_now) rd_live_d = 1'b0;
    if (read_reset) begin
      mem_in_d  = 1'b0;
      rd_live_d = 1'b0;
    end

    // Responses
    if (fwd_ack && fwd_wait && seen == '0) fwd_wait_d = 1'b0;
    if (comp_ack) comp_ack_wait_d = 1'b0;

    // Sends and their completions
    if (take_send) begin
      send_pend_d = 1'b0;
      send_busy_d = 1'b1;
    end
    if (sent) send_busy_d = 1'b0;
    if (take_exec) begin
      exec_pend_d = 1'b0;
      exec_busy_d = 1'b1;
    end
    if (take_post) begin
      post_pend_d = 1'b0;
      post_busy_d = 1'b1;
    end
    if (wr_posted) post_busy_d = 1'b0;
    if (take_io) begin
      io_pend_d = 1'b0;
      io_busy_d = io_merge;
    end
    if (io_merged && io_busy) begin
      io_busy_d     = 1'b0;
      post_pend_d   = 1'b1;
      line_poison_d = merged_poison;
    end
    if (atom_done && exec_busy) begin
      exec_busy_d = 1'b0;
      if (!exec_fail) post_pend_d = 1'b1;
    end

    // Data messages
    if (beat_taken) begin
      seen_d[dat_index] = 1'b1;
      if (wd_beat && dat_dirty) wd_dirty_d = 1'b1;
    end
    if (msg_done) begin
      seen_d     = '0;
      wd_dirty_d = 1'b0;
      if (wd_beat) begin
        write_data_d = 1'b0;
        if (wb_post && (wd_dirty || dat_dirty)) post_pend_d = 1'b1;
      end
      if (snp_beat) begin
        dirty_in_d = 1'b1;
        if (snp_post) post_pend_d = 1'b1;
      end
      if (fwd_beat) begin
        fwd_wait_d  = 1'b0;
        post_pend_d = 1'b1;
      end
    end

    // Stash delivery. Once visible the write sends StashData, or for a
    // poisoned line goes straight to its release pass, as after a decline.
    if (take_vis) begin
      vis_done_d = 1'b1;
      if (stash_bad) begin
        pass_pend_d = 1'b1;
      end else begin
        send_pend_d   = 1'b1;
        send_op_d     = OP_STASH_DATA;
        send_err_d    = 1'b0;
        send_state_d  = ST_E;
        send_poison_d = 1'b0;
      end
    end
    if (take_send && stash_live) sack_wait_d = 1'b1;
    if (stash_ack) begin
      sack_wait_d = 1'b0;
      if (stash_acc) stash_live_d = 1'b0;
      else pass_pend_d = 1'b1;
    end
    if (take_pass) begin
      pass_pend_d = 1'b0;
      pass_busy_d = 1'b1;
    end
    if (pass_done && pass_busy) begin
      pass_busy_d  = 1'b0;
      stash_live_d = 1'b0;
    end

    // Release
    if (take_rel) busy_d = 1'b0;
  end

  // ---- Registers -----------------------------------------------------------
  // The drop request is registered from the next state. A tracker waiting
  // for the drop port is not offered again, and the pick is made only while
  // that port's register is empty.
  always_ff @(posedge clk) begin
    if (!rst_n) want_drop <= 1'b0;
    else want_drop <= busy_d && rd_live_d && dirty_in_d && !drop_waiting;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy          <= 1'b0;
      need_data     <= 1'b0;
      ack_wait      <= 1'b0;
      fwd_wait      <= 1'b0;
      fwd_data      <= 1'b0;
      comp_ack_wait <= 1'b0;
      write_data    <= 1'b0;
      wb_post       <= 1'b0;
      wd_dirty      <= 1'b0;
      snp_post      <= 1'b0;
      dirty_in      <= 1'b0;
      seen          <= '0;
      send_pend     <= 1'b0;
      send_busy     <= 1'b0;
      exec_pend     <= 1'b0;
      exec_busy     <= 1'b0;
      post_pend     <= 1'b0;
      post_busy     <= 1'b0;
      mem_in        <= 1'b0;
      rd_live       <= 1'b0;
      send_op       <= OP_NONE;
      send_err      <= 1'b0;
      send_state    <= ST_I;
      send_poison   <= 1'b0;
      exec_fail     <= 1'b0;
      io_pend       <= 1'b0;
      io_busy       <= 1'b0;
      io_merge      <= 1'b0;
      io_fail       <= 1'b0;
      stash_live    <= 1'b0;
      vis_done      <= 1'b0;
      sack_wait     <= 1'b0;
      pass_pend     <= 1'b0;
      pass_busy     <= 1'b0;
      line_poison   <= 1'b0;
    end else begin
      busy          <= busy_d;
      need_data     <= need_data_d;
      ack_wait      <= ack_wait_d;
      fwd_wait      <= fwd_wait_d;
      fwd_data      <= fwd_data_d;
      comp_ack_wait <= comp_ack_wait_d;
      write_data    <= write_data_d;
      wb_post       <= wb_post_d;
      wd_dirty      <= wd_dirty_d;
      snp_post      <= snp_post_d;
      dirty_in      <= dirty_in_d;
      seen          <= seen_d;
      send_pend     <= send_pend_d;
      send_busy     <= send_busy_d;
      exec_pend     <= exec_pend_d;
      exec_busy     <= exec_busy_d;
      post_pend     <= post_pend_d;
      post_busy     <= post_busy_d;
      mem_in        <= mem_in_d;
      rd_live       <= rd_live_d;
      send_op       <= send_op_d;
      send_err      <= send_err_d;
      send_state    <= send_state_d;
      send_poison   <= send_poison_d;
      exec_fail     <= exec_fail_d;
      io_pend       <= io_pend_d;
      io_busy       <= io_busy_d;
      io_merge      <= io_merge_d;
      io_fail       <= io_fail_d;
      stash_live    <= stash_live_d;
      vis_done      <= vis_done_d;
      sack_wait     <= sack_wait_d;
      pass_pend     <= pass_pend_d;
      pass_busy     <= pass_busy_d;
      line_poison   <= line_poison_d;
    end
  end

endmodule
