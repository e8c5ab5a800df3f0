// ============================================================================
// hk_race_check.sv  Sender checks on inbound responses and data
// ============================================================================

module hk_race_check
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---- Snoop jobs ----------------------------------------------------------
    input logic       job_valid,
    input tid_t       job_tid,
    input agent_vec_t job_targets,

    // ---- Tracker expectations ------------------------------------------------
    input agent_t    ent_src    [NUM_TRK],
    input tid_mask_t ack_wait,
    input tid_mask_t ack_zero,
    input tid_mask_t ack_loading,
    input tid_mask_t comp_wait,
    input tid_mask_t fwd_ack_ok,
    input tid_mask_t fwd_dat_ok,
    input tid_mask_t wd_wait,

    // ---- Messages --------------------------------------------------------------
    input  logic      rsp_valid,
    input  flit_hdr_t rsp_hdr,
    output logic      rsp_ok,
    input  logic      probe_valid,
    input  flit_hdr_t probe_hdr,
    output logic      dat_keep,
    output logic      dat_hold,

    // ---- Error reports ---------------------------------------------------------
    output logic     err_valid,
    output err_rec_t err_rec
);

  localparam int GROUP_SIZE = NUM_AGENTS / NUM_GROUPS;
  localparam int GROUP_SHIFT = $clog2(GROUP_SIZE);
  localparam int GROUP_IDX_W = $clog2(NUM_GROUPS);
  localparam int CODE_W = 8;

  typedef logic [NUM_GROUPS-1:0] group_mask_t;
  typedef logic [CODE_W-1:0] code_t;

  if (AGENT_W > CODE_W || NUM_GROUPS > CODE_W) begin : g_bad_code
    $error("hk_race_check: an agent or a group mask does not fit the target code");
  end

  // Header fields that take no part in the checks
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{rsp_hdr, probe_hdr};
  /* verilator lint_on UNUSEDSIGNAL */

  // ---- Snoop targets -------------------------------------------------------
  // Each tracker keeps the agent of a job with one target, or the groups of
  // the agents of a job with several. The record is written the cycle after
  // the job, well before the first answer can arrive.
  logic        job_q;
  tid_t        job_tid_q;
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
      job_targets_q <= '0;
    end else begin
      job_q         <= job_valid;
      job_tid_q     <= job_tid;
      job_targets_q <= job_targets;
    end
  end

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

  function automatic logic target_ok(logic single, code_t code, agent_t src);
    group_mask_t groups;
    groups = group_mask_t'(code);
    if (single) return src == agent_t'(code);
    return groups[GROUP_IDX_W'(src>>GROUP_SHIFT)];
  endfunction

  // An invalidation expects acks while its count is not zero. The zero flag
  // trails a load by a cycle, so it is not trusted while the count loads.
  function automatic logic acks_owed(tid_t t);
    return ack_wait[t] && (ack_loading[t] || !ack_zero[t]);
  endfunction

  // ---- Responses -----------------------------------------------------------
  tid_t rsp_tid;
  logic rsp_expect;
  logic rsp_sender;

  assign rsp_tid = rsp_hdr.htid;

  always_comb begin
    rsp_expect = 1'b0;
    rsp_sender = 1'b0;
    case (rsp_hdr.opcode)
      OP_COMP_ACK: begin
        rsp_expect = comp_wait[rsp_tid];
        rsp_sender = rsp_hdr.src == ent_src[rsp_tid];
      end
      OP_FWD_ACK: begin
        rsp_expect = fwd_ack_ok[rsp_tid];
        rsp_sender = tgt_single[rsp_tid] && rsp_hdr.src == agent_t'(tgt_code[rsp_tid]);
      end
      OP_SNP_RESP: begin
        rsp_expect = acks_owed(rsp_tid);
        rsp_sender = target_ok(tgt_single[rsp_tid], tgt_code[rsp_tid], rsp_hdr.src);
      end
      default: ;
    endcase
  end

  assign rsp_ok = rsp_valid && rsp_expect && rsp_sender;

  // ---- Data at the inbound buffer head ---------------------------------------
  // Data is judged before it is written into hk_dbuf. A dropped beat waits
  // while an earlier data report is still held, so no report is lost.
  tid_t probe_tid;
  logic dat_expect;
  logic dat_sender;
  logic dat_drop;
  logic dat_rep_q;

  assign probe_tid = probe_hdr.htid;

  always_comb begin
    dat_expect = 1'b0;
    dat_sender = 1'b0;
    case (probe_hdr.opcode)
      OP_WRITE_DATA: begin
        dat_expect = wd_wait[probe_tid];
        dat_sender = probe_hdr.src == ent_src[probe_tid];
      end
      OP_FWD_ACK_DATA: begin
        dat_expect = fwd_dat_ok[probe_tid];
        dat_sender = tgt_single[probe_tid] && probe_hdr.src == agent_t'(tgt_code[probe_tid]);
      end
      OP_SNP_RESP_DATA: begin
        dat_expect = acks_owed(probe_tid);
        dat_sender = target_ok(tgt_single[probe_tid], tgt_code[probe_tid], probe_hdr.src);
      end
      default: ;
    endcase
  end

  assign dat_keep = dat_expect && dat_sender;
  assign dat_hold = dat_rep_q;
  assign dat_drop = probe_valid && !dat_keep && !dat_hold;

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
      if (dat_drop && !probe_hdr.beat) begin
        dat_rep_q <= 1'b1;
        dat_rec_q <= stray_rec(probe_hdr.addr, probe_hdr.src, dat_expect);
      end else if (!rsp_rep_q) begin
        dat_rep_q <= 1'b0;
      end
    end
  end

  assign err_valid = rsp_rep_q || dat_rep_q;
  assign err_rec   = rsp_rep_q ? rsp_rec_q : dat_rec_q;

endmodule
