// ============================================================================
// hk_race_send.sv  Response, data, post, atomic and I/O picks
// ============================================================================

module hk_race_send
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---- Tracker entries and slots -----------------------------------------
    input  line_t            trk_line        [NUM_TRK],
    input  agent_t           trk_src         [NUM_TRK],
    input  txn_t             trk_txn         [NUM_TRK],
    input  atom_op_e         trk_atom_op     [NUM_TRK],
    input  logic       [2:0] trk_word        [NUM_TRK],
    input  stash_req_t       trk_stash       [NUM_TRK],
    input  opcode_e          slot_send_op    [NUM_TRK],
    input  logic             slot_send_err   [NUM_TRK],
    input  cstate_e          slot_send_state [NUM_TRK],
    input  logic             slot_send_poison[NUM_TRK],
    input  logic             slot_exec_fail  [NUM_TRK],
    input  logic             slot_io_fail    [NUM_TRK],
    input  tid_mask_t        want_rsp,
    input  tid_mask_t        want_dat,
    input  tid_mask_t        want_post,
    input  tid_mask_t        want_exec,
    input  tid_mask_t        want_io,
    input  tid_mask_t        want_vis,
    input  tid_mask_t        want_pass,
    output tid_mask_t        take_send,
    output tid_mask_t        take_post,
    output tid_mask_t        take_exec,
    output tid_mask_t        take_io,
    output tid_mask_t        take_vis,
    output tid_mask_t        take_pass,

    // ---- Comp, CompDBID and CompData ---------------------------------------
    input  logic      rsp_ready,
    output logic      rsp_valid,
    output tid_t      rsp_tid,
    output flit_hdr_t rsp_hdr,
    input  logic      dat_ready,
    output logic      dat_valid,
    output tid_t      dat_tid,
    output flit_hdr_t dat_hdr,

    // ---- Memory posts ------------------------------------------------------
    input  logic  wr_ready,
    output logic  post_valid,
    output tid_t  post_tid,
    output line_t post_line,

    // ---- Atomic start ------------------------------------------------------
    input  logic           exec_ready,
    output logic           exec_valid,
    output tid_t           exec_tid,
    output atom_op_e       exec_op,
    output logic     [2:0] exec_word,
    output agent_t         exec_dst,
    output txn_t           exec_txn,
    output addr_t          exec_addr,
    output logic           exec_fail,

    // ---- I/O events --------------------------------------------------------
    output logic io_ev_valid,
    output tid_t io_ev_tid,
    output logic io_ev_fail,

    // ---- Stash visibility and release passes -------------------------------
    output logic vis_valid,
    output tid_t vis_tid,
    output logic pass_valid,
    output tid_t pass_tid
);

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
    rsp_hdr        = '0;
    rsp_hdr.opcode = slot_send_op[rsp_tid];
    rsp_hdr.dst    = trk_src[rsp_tid];
    rsp_hdr.txn    = trk_txn[rsp_tid];
    rsp_hdr.htid   = rsp_tid;
    rsp_hdr.addr   = line_addr(trk_line[rsp_tid]);
    rsp_hdr.err    = slot_send_err[rsp_tid];
  end

  // ---- CompData and StashData -----------------------------------------------
  tid_mask_t take_dat;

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

  logic dat_stash;

  assign dat_stash = slot_send_op[dat_tid] == OP_STASH_DATA;

  always_comb begin
    dat_hdr        = '0;
    dat_hdr.opcode = dat_stash ? OP_STASH_DATA : OP_COMP_DATA;
    dat_hdr.dst    = dat_stash ? trk_stash[dat_tid].target : trk_src[dat_tid];
    dat_hdr.txn    = dat_stash ? '0 : trk_txn[dat_tid];
    dat_hdr.htid   = dat_tid;
    dat_hdr.addr   = line_addr(trk_line[dat_tid]);
    dat_hdr.state  = slot_send_state[dat_tid];
    dat_hdr.poison = slot_send_poison[dat_tid];
  end

  assign take_send = take_rsp | take_dat;

  // ---- Memory posts --------------------------------------------------------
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

  always_comb begin
    post_line_next = '0;
    for (int t = 0; t < NUM_TRK; t++) begin
      if (post_loaded[t]) post_line_next = post_line_next | trk_line[t];
    end
  end

  always_ff @(posedge clk) begin
    if (post_loaded != '0) post_line <= post_line_next;
  end

  // ---- Atomic start --------------------------------------------------------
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

  assign exec_op   = trk_atom_op[exec_tid];
  assign exec_word = trk_word[exec_tid];
  assign exec_dst  = trk_src[exec_tid];
  assign exec_txn  = trk_txn[exec_tid];
  assign exec_addr = {trk_line[exec_tid], trk_word[exec_tid], 3'b000};
  assign exec_fail = slot_exec_fail[exec_tid];

  // ---- I/O events ----------------------------------------------------------
  // The I/O unit takes an event in every cycle.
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

  assign io_ev_fail = slot_io_fail[io_ev_tid];

  // ---- Stash visibility and release passes ---------------------------------
  // The I/O unit takes a visibility pulse and the trackers a release pass
  // in every cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  tid_mask_t vis_loaded;
  tid_mask_t pass_loaded;
  /* verilator lint_on UNUSEDSIGNAL */

  hk_race_queue u_queue_vis (
      .clk      (clk),
      .rst_n    (rst_n),
      .request  (want_vis),
      .ready    (1'b1),
      .take     (take_vis),
      .load_mask(vis_loaded),
      .valid    (vis_valid),
      .tid      (vis_tid)
  );

  hk_race_queue u_queue_pass (
      .clk      (clk),
      .rst_n    (rst_n),
      .request  (want_pass),
      .ready    (1'b1),
      .take     (take_pass),
      .load_mask(pass_loaded),
      .valid    (pass_valid),
      .tid      (pass_tid)
  );

endmodule
