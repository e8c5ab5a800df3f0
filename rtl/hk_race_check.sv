// ============================================================================
// hk_race_check.sv  Sender checks on inbound responses and data
// ============================================================================

module hk_race_check
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---- Snoop jobs ----------------------------------------------------------
    input logic     job_valid,
    input tid_t     job_tid,
    input sharers_t job_targets,
    input logic     job_skip,
    input agent_t   job_skip_id,

    // ---- Tracker expectations ------------------------------------------------
    input agent_t     ent_src    [NUM_TRK],
    input line_t      ent_line   [NUM_TRK],
    input stash_req_t ent_stash  [NUM_TRK],
    input tid_mask_t  stash_wait,
    input tid_mask_t  ack_wait,
    input tid_mask_t  ack_zero,
    input tid_mask_t  ack_loading,
    input tid_mask_t  comp_wait,
    input tid_mask_t  fwd_ack_ok,
    input tid_mask_t  fwd_dat_ok,
    input tid_mask_t  wd_wait,

    // ---- Messages --------------------------------------------------------------
    input  logic      rsp_valid,
    input  flit_hdr_t rsp_hdr,
    input  tid_mask_t rsp_hot,
    output logic      rsp_take,
    output opcode_e   rsp_take_op,
    output tid_t      rsp_take_tid,
    output logic      rsp_take_acc,
    input  logic      probe_valid,
    input  flit_hdr_t probe_hdr,
    output logic      dat_keep,
    output logic      dat_hold,

    // ---- Error reports ---------------------------------------------------------
    output logic     err_valid,
    output err_rec_t err_rec
);

  // Group geometry comes from the package's sharer helpers
  localparam int CODE_W = 8;

  typedef logic [NUM_GROUPS-1:0] group_mask_t;
  typedef logic [CODE_W-1:0] code_t;

  if (AGENT_W > CODE_W || NUM_GROUPS > CODE_W) begin : g_bad_code
    $error("hk_race_check: an agent or a group mask does not fit the target code");
  end

  // ---- Snoop targets -------------------------------------------------------
  // Each tracker keeps the agent of a job with one target, or the groups of
  // the agents of a job with several. The record is written the cycle after
  // the job, well before the first answer can arrive. The job's compact
  // targets are expanded after their register.
  logic        job_q;
  tid_t        job_tid_q;
  sharers_t    job_code_q;
  logic        job_skip_q;
  agent_t      job_skip_id_q;
  agent_vec_t  job_targets_q;
  logic        job_single;
  agent_t      job_agent;
  group_mask_t job_groups;
  tid_mask_t   tgt_single;
  code_t       tgt_code      [NUM_TRK];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_q         <= 1'b0;
      job_tid_q     <= '0;
      job_code_q    <= '0;
      job_skip_q    <= 1'b0;
      job_skip_id_q <= '0;
    end else begin
      job_q         <= job_valid;
      job_tid_q     <= job_tid;
      job_code_q    <= job_targets;
      job_skip_q    <= job_skip;
      job_skip_id_q <= job_skip_id;
    end
  end

  assign job_targets_q = sh_targets(job_code_q, job_skip_q, job_skip_id_q);

  assign job_single = (job_targets_q & (job_targets_q - agent_vec_t'(1))) == '0;

  always_comb begin
    job_agent = '0;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      if (job_targets_q[a]) job_agent = job_agent | agent_t'(unsigned'(a));
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      job_groups[g] = job_targets_q[g*GROUP_SIZE+:GROUP_SIZE] != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tgt_single <= '0;
      for (int t = 0; t < NUM_TRK; t++) tgt_code[t] <= '0;
    end else if (job_q) begin
      tgt_single[job_tid_q] <= job_single;
      tgt_code[job_tid_q]   <= job_single ? code_t'(job_agent) : code_t'(job_groups);
    end
  end

  // ---- Tracker view ----------------------------------------------------------
  // What a message's tracker expects, selected one-hot, so an index bit does
  // not drive a whole select tree. An invalidation expects acks while its
  // count is not zero. The zero flag trails a load by a cycle, so it is not
  // trusted while the count loads.
  typedef struct packed {
    logic   comp;
    logic   fwd_ack;
    logic   fwd_dat;
    logic   wd;
    logic   owed;
    logic   single;
    code_t  code;
    agent_t src;
    logic   stash;
    agent_t target;
    line_t  line;
  } view_t;

  tid_mask_t owed;

  assign owed = ack_wait & (ack_loading | ~ack_zero);

  view_t trk_view[NUM_TRK];

  always_comb begin
    for (int t = 0; t < NUM_TRK; t++) begin
      trk_view[t].comp    = comp_wait[t];
      trk_view[t].fwd_ack = fwd_ack_ok[t];
      trk_view[t].fwd_dat = fwd_dat_ok[t];
      trk_view[t].wd      = wd_wait[t];
      trk_view[t].owed    = owed[t];
      trk_view[t].single  = tgt_single[t];
      trk_view[t].code    = tgt_code[t];
      trk_view[t].src     = ent_src[t];
      trk_view[t].stash   = stash_wait[t];
      trk_view[t].target  = ent_stash[t].target;
      trk_view[t].line    = ent_line[t];
    end
  end

  function automatic view_t select_view(tid_mask_t hot, view_t views[NUM_TRK]);
    view_t v;
    v = '0;
    for (int t = 0; t < NUM_TRK; t++) begin
      if (hot[t]) v = v | views[t];
    end
    return v;
  endfunction

  function automatic logic target_ok(logic single, code_t code, agent_t src);
    group_mask_t groups;
    groups = group_mask_t'(code);
    if (single) return src == agent_t'(code);
    return groups[GROUP_IDX_W'(src>>GROUP_SHIFT)];
  endfunction

  // ---- Responses -----------------------------------------------------------
  tid_t  rsp_tid;
  view_t rsp_view;
  logic  rsp_expect;
  logic  rsp_sender;

  assign rsp_tid  = rsp_hdr.htid;
  assign rsp_view = select_view(rsp_hot, trk_view);

  always_comb begin
    rsp_expect = 1'b0;
    rsp_sender = 1'b0;
    case (rsp_hdr.opcode)
      OP_COMP_ACK: begin
        rsp_expect = rsp_view.comp;
        rsp_sender = rsp_hdr.src == rsp_view.src;
      end
      OP_FWD_ACK: begin
        rsp_expect = rsp_view.fwd_ack;
        rsp_sender = rsp_view.single && rsp_hdr.src == agent_t'(rsp_view.code);
      end
      OP_SNP_RESP: begin
        rsp_expect = rsp_view.owed;
        rsp_sender = target_ok(rsp_view.single, rsp_view.code, rsp_hdr.src);
      end
      OP_STASH_ACK: begin
        rsp_expect = rsp_view.stash;
        rsp_sender = rsp_hdr.src == rsp_view.target && addr_line(rsp_hdr.addr) == rsp_view.line;
      end
      default: ;
    endcase
  end

  // A response is taken the cycle after it is checked, which keeps the
  // tracker selects off the progress state and the ack counters.
  logic rsp_ok;

  assign rsp_ok = rsp_valid && rsp_expect && rsp_sender;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_take     <= 1'b0;
      rsp_take_op  <= OP_NONE;
      rsp_take_tid <= '0;
      rsp_take_acc <= 1'b0;
    end else begin
      rsp_take     <= rsp_ok;
      rsp_take_op  <= rsp_hdr.opcode;
      rsp_take_tid <= rsp_tid;
      rsp_take_acc <= rsp_hdr.state == ST_E;
    end
  end

  // ---- Data at the inbound buffer head ---------------------------------------
  // A beat is judged as it leaves the inbound buffer, and the verdict travels
  // with it to the hk_dbuf write. Beats are held in the buffer while a data
  // report is still held, so no report is lost.
  tid_t  probe_tid;
  view_t probe_view;
  logic  dat_expect;
  logic  dat_sender;
  logic  dat_drop;
  logic  dat_rep_q;

  assign probe_tid  = probe_hdr.htid;
  assign probe_view = select_view(tid_mask_t'(1) << probe_tid, trk_view);

  always_comb begin
    dat_expect = 1'b0;
    dat_sender = 1'b0;
    case (probe_hdr.opcode)
      OP_WRITE_DATA: begin
        dat_expect = probe_view.wd;
        dat_sender = probe_hdr.src == probe_view.src;
      end
      OP_FWD_ACK_DATA: begin
        dat_expect = probe_view.fwd_dat;
        dat_sender = probe_view.single && probe_hdr.src == agent_t'(probe_view.code);
      end
      OP_SNP_RESP_DATA: begin
        dat_expect = probe_view.owed;
        dat_sender = target_ok(probe_view.single, probe_view.code, probe_hdr.src);
      end
      default: ;
    endcase
  end

  assign dat_keep = dat_expect && dat_sender;
  assign dat_hold = dat_rep_q;
  assign dat_drop = probe_valid && !dat_keep;

  // ---- Error reports -------------------------------------------------------
  // A response report leaves the next cycle. A data message is reported once,
  // for its beat 0, and its report waits while a response report leaves.
  function automatic err_rec_t stray_rec(addr_t addr, agent_t src, logic expected);
    err_rec_t r;
    r           = '0;
    r.cls       = ERR_PROTO;
    r.detail    = expected ? PE_SENDER : PE_STRAY;
    r.line      = addr_line(addr);
    r.src_valid = 1'b1;
    r.src       = ERR_SRC_W'(src);
    return r;
  endfunction

  logic     rsp_rep_q;
  err_rec_t rsp_rec_q;
  err_rec_t dat_rec_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_rep_q <= 1'b0;
      dat_rep_q <= 1'b0;
      rsp_rec_q <= '0;
      dat_rec_q <= '0;
    end else begin
      rsp_rep_q <= rsp_valid && !rsp_ok;
      rsp_rec_q <= stray_rec(rsp_hdr.addr, rsp_hdr.src, rsp_expect);
      if (!dat_rep_q) dat_rec_q <= stray_rec(probe_hdr.addr, probe_hdr.src, dat_expect);
      if (dat_drop && !probe_hdr.beat) dat_rep_q <= 1'b1;
      else if (!rsp_rep_q) dat_rep_q <= 1'b0;
    end
  end

  assign err_valid = rsp_rep_q || dat_rep_q;
  assign err_rec   = rsp_rep_q ? rsp_rec_q : dat_rec_q;

  // Header and view fields that take no part in the checks
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{
    rsp_hdr, probe_hdr, rsp_view.fwd_dat, rsp_view.wd, probe_view.comp, probe_view.fwd_ack,
    probe_view.stash, probe_view.target, probe_view.line
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
