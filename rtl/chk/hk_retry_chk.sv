// ============================================================================
// hk_retry_chk.sv  Class partition, Retry and credit grant assertions
// ============================================================================

module hk_retry_chk
  import hk_pkg::*;
#(
    parameter int GRANT_DEPTH = NUM_AGENTS * MAX_AGENT_REQ,
    parameter int QCNT_W      = $clog2(GRANT_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // ---- Registered counts and permissions ----------------------------------------
    input trk_cnt_t                gen_free,
    input trk_cnt_t                reserve   [   NUM_CLS],
    input trk_cnt_t                limit     [   NUM_CLS],
    input trk_cnt_t                promised  [   NUM_CLS],
    input trk_cnt_t                held_agent[   NUM_CLS],
    input trk_cnt_t                held_io   [   NUM_CLS],
    input logic       [QCNT_W-1:0] queued    [   NUM_CLS],
    input grant_cnt_t              unspent   [NUM_AGENTS][NUM_CLS],
    input logic                    shared_ok [   NUM_CLS],
    input logic                    elig      [   NUM_CLS],
    input logic                    alloc_ok  [   NUM_CLS],
    input logic                    elig_any,
    input logic                    shared_gt0,
    input logic                    shared_gt1,
    input trk_cnt_t                held      [   NUM_CLS],

    // ---- Decisions ------------------------------------------------------------------
    input logic   req_valid,
    input logic   req_credit,
    input logic   req_bad,
    input cls_t   req_cls,
    input agent_t req_src,
    input logic   retry,
    input logic   admit,
    input logic   unc_admit,
    input logic   take,
    input logic   cred_err,
    input logic   err_spend,
    input cls_t   spend_cls,
    input logic   grant,
    input logic   io_admit,
    input cls_t   io_cls,
    input logic   io_want   [NUM_CLS],
    input logic   io_turn,
    input logic   gen_ok,
    input logic   answer_push,
    input logic   pick_valid,
    input agent_t pick_src,
    input cls_t   pick_cls,

    // ---- Grant queue ------------------------------------------------------------------
    input logic   [GRANT_DEPTH-1:0] ent_v,
    input agent_t                   ent_src[GRANT_DEPTH],
    input cls_t                     ent_cls[GRANT_DEPTH],
    input logic   [GRANT_DEPTH-1:0] ins_m,
    input logic   [GRANT_DEPTH-1:0] shift_m,

    // ---- Response queue ---------------------------------------------------------------
    input logic      [2:0] rspq_count,
    input logic            rsp_valid,
    input logic            rsp_ready,
    input flit_hdr_t       rsp_hdr
);

  localparam int RSPQ_DEPTH = 4;

  // Cycles a grant may take while its class is eligible and the response
  // channel moves: one I/O turn of up to 16 cycles, then a full response queue.
  localparam int GRANT_STEP = 20;
  localparam int GW_W = 16;

  typedef logic [TID_W+1:0] sum_t;

  // ---- Reserves and limits in use ---------------------------------------------
  // The permissions of a cycle were formed from the registers of the cycle
  // before.
  trk_cnt_t res_used[NUM_CLS];
  trk_cnt_t lim_used[NUM_CLS];

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLS; c++) begin
      res_used[c] <= reserve[c];
      lim_used[c] <= limit[c];
    end
  end

  // ---- Partition recomputed from the registered counts ------------------------
  sum_t p_sum;
  sum_t unpromised;
  sum_t kept       [NUM_CLS];
  sum_t kept_sum;
  sum_t shared;
  sum_t hold_kept  [NUM_CLS];
  logic kept_ok_c  [NUM_CLS];
  logic shared_ok_c[NUM_CLS];
  logic elig_c     [NUM_CLS];
  logic any_c;
  logic alloc_ok_c [NUM_CLS];

  always_comb begin
    p_sum    = '0;
    kept_sum = '0;
    for (int c = 0; c < NUM_CLS; c++) begin
      p_sum = p_sum + sum_t'(promised[c]);
      kept[c] = res_used[c] > held_agent[c] ? sum_t'(res_used[c]) - sum_t'(held_agent[c]) : '0;
      kept_sum = kept_sum + kept[c];
    end
    unpromised = sum_t'(gen_free) > p_sum ? sum_t'(gen_free) - p_sum : '0;
    shared     = unpromised > kept_sum ? unpromised - kept_sum : '0;
    any_c      = 1'b0;
    for (int c = 0; c < NUM_CLS; c++) begin
      hold_kept[c]   = sum_t'(held_agent[c]) + sum_t'(held_io[c]) + kept[c];
      kept_ok_c[c]   = kept[c] != '0 && unpromised != '0;
      shared_ok_c[c] = shared != '0 && hold_kept[c] < sum_t'(lim_used[c]);
      elig_c[c]      = queued[c] != '0 && (kept_ok_c[c] || shared_ok_c[c]);
      any_c          = any_c | elig_c[c];
    end
    for (int c = 0; c < NUM_CLS; c++)
    alloc_ok_c[c] = queued[c] == '0 && (kept_ok_c[c] || shared_ok_c[c]) && !any_c;
  end

  logic flags_ok;

  always_comb begin
    flags_ok = elig_any == any_c && shared_gt0 == (shared > sum_t'(0))
        && shared_gt1 == (shared > sum_t'(1));
    for (int c = 0; c < NUM_CLS; c++) begin
      if (shared_ok[c] != shared_ok_c[c] || elig[c] != elig_c[c] || alloc_ok[c] != alloc_ok_c[c])
        flags_ok = 1'b0;
    end
  end

  a_partition_flags :
  assert property (@(posedge clk) disable iff (!rst_n) flags_ok)
  else $error("partition permissions differ from the registered counts");

  // ---- Promised trackers ------------------------------------------------------
  logic promise_ok;

  always_comb begin
    promise_ok = p_sum <= sum_t'(gen_free);
    for (int c = 0; c < NUM_CLS; c++) begin
      int u;
      u = 0;
      for (int a = 0; a < NUM_AGENTS; a++) u += int'(unspent[a][c]);
      if (u != int'(promised[c]) || promised[c] > held_agent[c]) promise_ok = 1'b0;
      if (int'(held[c]) != int'(held_agent[c]) + int'(held_io[c])) promise_ok = 1'b0;
    end
  end

  a_promised_unspent :
  assert property (@(posedge clk) disable iff (!rst_n) promise_ok)
  else $error("promised counts differ from the unspent grants, or exceed the free trackers");

  // ---- Held plus kept ---------------------------------------------------------
  // Recomputed with the reserve of the previous cycle, held plus kept grows
  // only while below the limit, and never past it.
  sum_t     hk_prev  [NUM_CLS];
  sum_t     lim_prev [NUM_CLS];
  trk_cnt_t res_prev [NUM_CLS];
  logic     limit_ok;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLS; c++) begin
      hk_prev[c]  <= hold_kept[c];
      lim_prev[c] <= sum_t'(lim_used[c]);
      res_prev[c] <= res_used[c];
    end
  end

  always_comb begin
    limit_ok = 1'b1;
    for (int c = 0; c < NUM_CLS; c++) begin
      sum_t k;
      sum_t hk;
      k  = res_prev[c] > held_agent[c] ? sum_t'(res_prev[c]) - sum_t'(held_agent[c]) : '0;
      hk = sum_t'(held_agent[c]) + sum_t'(held_io[c]) + k;
      if (hk > hk_prev[c] && hk > lim_prev[c]) limit_ok = 1'b0;
    end
  end

  a_held_limit :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> limit_ok)
  else $error("held plus kept grew past the limit");

  // ---- Decisions ----------------------------------------------------------------
  a_admit_excl :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(unc_admit) + 32'(io_admit) + 32'(grant) <= 1 && !(admit && retry))
  else $error("more than one tracker taken from the free ones, or a request admitted and retried");

  a_unc_admit :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_credit && !req_bad |-> unc_admit == alloc_ok_c[req_cls] && retry == !unc_admit)
  else $error("uncredited request decided against the partition");

  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && req_credit |-> cred_err == (unspent[req_src][req_cls] == '0)
        && take == (!cred_err && !req_bad) && !retry)
  else $error("credited request decided against its unspent grants");

  logic spend_low;

  always_comb begin
    spend_low = unspent[req_src][spend_cls] != '0;
    for (int d = 0; d < NUM_CLS; d++) begin
      if (cls_t'(d) < spend_cls && unspent[req_src][d] != '0) spend_low = 1'b0;
    end
  end

  a_err_spend :
  assert property (@(posedge clk) disable iff (!rst_n) err_spend |-> spend_low)
  else $error("wrong-class request spent a grant it does not hold, or not the lowest");

  a_io_shared :
  assert property (@(posedge clk) disable iff (!rst_n) io_admit |-> shared_ok_c[io_cls])
  else $error("I/O operation admitted to a kept tracker");

  a_gen_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    gen_ok |-> !any_c && shared > sum_t'(32'(unc_admit) + 32'(io_admit)))
  else $error("recall offered a tracker that is not shared");

  // ---- I/O turn ---------------------------------------------------------------------
  // An I/O operation waits when the I/O unit reports one of a class with
  // shared_ok, whether or not its offer is up.
  logic io_waits;

  always_comb begin
    io_waits = 1'b0;
    for (int c = 0; c < NUM_CLS; c++) if (io_want[c] && shared_ok_c[c]) io_waits = 1'b1;
  end

  a_io_turn_hold :
  assert property (@(posedge clk) disable iff (!rst_n) io_turn && io_waits |-> !grant)
  else $error("grant given while the I/O unit has the turn and an I/O operation waits");

  a_io_turn_pass :
  assert property (@(posedge clk) disable iff (!rst_n) grant && io_waits |=> io_turn)
  else $error("grant given while an I/O operation waits did not pass the turn");

  a_io_turn_back :
  assert property (@(posedge clk) disable iff (!rst_n) io_admit |=> !io_turn)
  else $error("I/O allocation did not return the turn");

  a_io_turn_kept :
  assert property (@(posedge clk) disable iff (!rst_n) io_turn && !io_admit |=> io_turn)
  else $error("I/O turn lost without an I/O allocation");

  a_io_turn_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !io_turn && !(grant && io_waits) |=> !io_turn)
  else $error("I/O turn taken without a grant given while an I/O operation waits");

  // A grant follows whenever a head may take a free unpromised tracker and the
  // response queue has room, unless it is the I/O unit's turn.
  a_grant_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    any_c && 32'(rspq_count) < RSPQ_DEPTH && !(io_turn && io_waits) |-> grant)
  else $error("a queue head may take a free tracker and no grant was sent");

  a_grant_elig :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> pick_valid && elig_c[pick_cls])
  else $error("grant to a class that may not take a tracker");

  // ---- Grant queue ----------------------------------------------------------------
  // Entries are checked against a stamp of their Retry, moved as the entries
  // move. The grant goes to the oldest entry of an eligible class.
  int unsigned stamp      [GRANT_DEPTH];
  int unsigned seq;
  logic        queue_ok;
  int          first_elig;
  int          count;

  always_ff @(posedge clk) begin
    if (!rst_n) seq <= 0;
    else if (retry) seq <= seq + 1;
    for (int i = 0; i < GRANT_DEPTH; i++) begin
      if (ins_m[i]) stamp[i] <= seq;
      else if (shift_m[i]) stamp[i] <= (i < GRANT_DEPTH - 1) ? stamp[(i+1)%GRANT_DEPTH] : 0;
    end
  end

  always_comb begin
    int n[NUM_CLS];
    queue_ok   = 1'b1;
    first_elig = -1;
    count      = 0;
    for (int c = 0; c < NUM_CLS; c++) n[c] = 0;
    for (int i = 0; i < GRANT_DEPTH; i++) begin
      if (ent_v[i]) begin
        count++;
        n[ent_cls[i]]++;
        if (i > 0 && (!ent_v[i-1] || stamp[i-1] >= stamp[i])) queue_ok = 1'b0;
        if (first_elig < 0 && elig_c[ent_cls[i]]) first_elig = i;
      end
    end
    for (int c = 0; c < NUM_CLS; c++) if (n[c] != int'(queued[c])) queue_ok = 1'b0;
  end

  a_queue :
  assert property (@(posedge clk) disable iff (!rst_n) queue_ok)
  else $error("grant queue out of Retry order, or its class counts are wrong");

  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) retry && !grant |-> count < GRANT_DEPTH)
  else $error("grant queue overflow");

  a_grant_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant |-> first_elig >= 0 && pick_src == ent_src[first_elig]
        && pick_cls == ent_cls[first_elig])
  else $error("grant not to the oldest eligible queue head");

  // ---- Response queue ---------------------------------------------------------------
  a_rspq_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(rspq_count) + 32'(answer_push) + 32'(grant) <= RSPQ_DEPTH + 32'(rsp_valid && rsp_ready))
  else $error("response queue overflow");

  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp_hdr
  ))
  else $error("response withdrawn or changed while not accepted");

  // ---- Wait of a queue head -----------------------------------------------------------
  // Counted in cycles in which the head's class may take a tracker and the
  // response channel is ready. Each older head of another class takes at most
  // one step before it, and the head itself one more.
  logic [GW_W-1:0] head_wait [NUM_CLS];
  int              head_ahead[NUM_CLS];
  logic            head_fresh[NUM_CLS];
  int              head_pos  [NUM_CLS];

  always_comb begin
    for (int c = 0; c < NUM_CLS; c++) begin
      head_pos[c] = -1;
      for (int i = GRANT_DEPTH - 1; i >= 0; i--)
      if (ent_v[i] && ent_cls[i] == cls_t'(c)) head_pos[c] = i;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLS; c++) begin
      if (!rst_n || queued[c] == '0 || (grant && pick_cls == cls_t'(c))) begin
        head_wait[c]  <= '0;
        head_fresh[c] <= 1'b1;
      end else begin
        if (head_fresh[c]) head_ahead[c] <= head_pos[c];
        head_fresh[c] <= 1'b0;
        if (elig_c[c] && rsp_ready && head_wait[c] != '1) head_wait[c] <= head_wait[c] + 1'b1;
      end
    end
  end

  logic wait_ok;

  always_comb begin
    wait_ok = 1'b1;
    for (int c = 0; c < NUM_CLS; c++) begin
      if (!head_fresh[c] && int'(head_wait[c]) > (head_ahead[c] + 1) * GRANT_STEP) wait_ok = 1'b0;
    end
  end

  a_grant_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_ok)
  else $error("queue head waited past its bound while its class could take a tracker");

endmodule
