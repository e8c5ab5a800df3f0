// ============================================================================
// hk_maint_chk.sv  APB protocol and walk state assertions
// ============================================================================

module hk_maint_chk
  import hk_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            psel,
    input logic                            penable,
    input logic                            pwrite,
    input logic      [               11:0] paddr,
    input logic      [               31:0] pwdata,
    input logic                            pready,
    input logic                            pslverr,
    input logic                            irq,
    input logic                            pass_valid,
    input logic                            pass_take,
    input logic                            walk_busy,
    input logic                            walk_done,
    input logic                            walk_offer,
    input logic                            walk_result,
    input logic                            walk_passing,
    input logic                            walk_idle,
    input logic                            walk_drain,
    input logic                            res_q,
    input walk_res_e                       res_kind_q,
    input tid_mask_t                       walk_trk,
    input logic      [               15:0] drain_wait,
    input logic      [               15:0] wb_pending,
    input way_mask_t                       skip,
    input logic      [NUM_ERR_CLASSES-1:0] err_status,
    input logic      [NUM_ERR_CLASSES-1:0] err_enable,
    input logic      [               31:0] err_queue,
    input logic      [    STASH_CNT_W-1:0] stash_accepted,
    input logic      [    STASH_CNT_W-1:0] stash_declined,
    input logic      [    STASH_CNT_W-1:0] stash_dropped,
    input logic                            stash_clear,
    input logic                            stash_acc,
    input logic                            stash_dec,
    input logic                            stash_drop,
    input logic                            stash_drop_io,

    // Recall queue figures of the tracker checker
    input logic      [               15:0] life_a,
    input logic      [               15:0] life_l,
    input logic                            walk_held,
    input logic      [               31:0] walk_k
);

  logic unused_queue;
  assign unused_queue = ^err_queue[31:4];

  localparam int RESULT_WAIT = 8;

  // ---- APB master protocol ----------------------------------------------------
  a_apb_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("APB setup phase not followed by an access phase");

  a_apb_enable :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("PENABLE without PSEL");

  a_apb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ))
  else $error("APB transfer changed during a wait state");

  // ---- APB slave responses ----------------------------------------------------
  a_apb_ready_phase :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("PREADY outside an access phase");

  a_apb_error_ready :
  assert property (@(posedge clk) pslverr |-> pready)
  else $error("PSLVERR without PREADY");

  a_apb_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> !pready)
  else $error("PREADY in the first cycle of an access");

  a_apb_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> ##1 pready)
  else $error("access did not take exactly one wait state");

  // PREADY is the first access cycle, registered, so it never follows the bus
  // inputs of its own cycle
  a_apb_ready_registered :
  assert property (@(posedge clk) disable iff (!rst_n) pready == $past(
      rst_n && psel && penable && !pready
  ))
  else $error("PREADY does not follow the first access cycle");

  // ---- Walk state -------------------------------------------------------------
  a_walk_offer :
  assert property (@(posedge clk) disable iff (!rst_n) pass_valid |-> walk_offer)
  else $error("walk pass offered outside the offer state");

  a_walk_result :
  assert property (@(posedge clk) disable iff (!rst_n) pass_take |=> ##[0:RESULT_WAIT] res_q)
  else $error("walk pass returned no result");

  a_walk_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n) res_q |-> walk_result)
  else $error("walk result with no pass in flight");

  a_walk_busy_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(walk_busy && walk_done))
  else $error("walk both busy and done");

  a_walk_idle_released :
  assert property (@(posedge clk) disable iff (!rst_n) walk_idle |-> walk_trk == '0)
  else $error("walk ended with recall trackers outstanding");

  a_walk_drain :
  assert property (@(posedge clk) disable iff (!rst_n) walk_drain |-> (drain_wait & ~wb_pending) == '0)
  else $error("walk waits for a write buffer entry that holds no write");

  // ---- Walk pass wait -------------------------------------------------------
  // A wait runs from one result that is not a refusal to the next, on one
  // set. After a refusal it is held to 81 + ceil(k / 8) x (A + L + 40)
  // cycles, k being the largest position of the walk's ticket in it, and
  // without one to a single pass. The walk's ticket never passes its tracker
  // on, which the tracker checker asserts, so the wait holds one ticket wait.
  localparam int WALK_PASS_MAX = 40;
  localparam int WALK_WAIT_BASE = 2 * WALK_PASS_MAX + 1;
  localparam int ROUND_PASS = 40;
  localparam int WAIT_W = 24;

  logic [WAIT_W-1:0] walk_wait;
  logic              walk_refused;
  logic [      31:0] walk_k_max;
  logic [      31:0] walk_k_now;
  logic              walk_end;
  int                walk_bound;

  assign walk_end   = res_q && res_kind_q != WR_REFUSED;
  assign walk_k_now = walk_held && walk_k > walk_k_max ? walk_k : walk_k_max;
  assign walk_bound = !walk_refused ? WALK_PASS_MAX
      : WALK_WAIT_BASE + (int'(walk_k_now) + NUM_RECALL_TRK - 1) / NUM_RECALL_TRK
      * (int'(life_a) + int'(life_l) + ROUND_PASS);

  always_ff @(posedge clk) begin
    if (!rst_n || !walk_passing || walk_end) begin
      walk_wait    <= '0;
      walk_refused <= 1'b0;
      walk_k_max   <= 32'd1;
    end else begin
      if (walk_wait != '1) walk_wait <= walk_wait + 1'b1;
      if (res_q) walk_refused <= 1'b1;
      walk_k_max <= walk_k_now;
    end
  end

  a_walk_granted :
  assert property (@(posedge clk) disable iff (!rst_n) int'(walk_wait) <= walk_bound)
  else
    $error(
        "walk pass waited %0d cycles, bound %0d with k %0d, A %0d, L %0d",
        walk_wait,
        walk_bound,
        walk_k_now,
        life_a,
        life_l
    );

  // ---- Walk figures ---------------------------------------------------------
  int fig_waits;
  int fig_worst;
  int fig_worst_bound;
  int fig_slack;
  int fig_pass_worst;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fig_waits      <= 0;
      fig_worst      <= -1;
      fig_slack      <= 1 << 30;
      fig_pass_worst <= 0;
    end else if (walk_passing && walk_end) begin
      if (!walk_refused && int'(walk_wait) > fig_pass_worst) fig_pass_worst <= int'(walk_wait);
      if (walk_refused) begin
        fig_waits <= fig_waits + 1;
        if (int'(walk_wait) > fig_worst) begin
          fig_worst       <= int'(walk_wait);
          fig_worst_bound <= walk_bound;
        end
        if (walk_bound - int'(walk_wait) < fig_slack) fig_slack <= walk_bound - int'(walk_wait);
      end
    end
  end

  final begin
    if (fig_waits != 0 || fig_pass_worst != 0)
      $display("hk_maint_chk: walk: longest pass %0d, %0d waits after a refusal, %s %0d of %0d, %s %0d",
               fig_pass_worst, fig_waits, "worst", fig_worst, fig_worst_bound, "least slack",
               fig_slack);
  end

  a_walk_skip :
  assert property (@(posedge clk) disable iff (!rst_n) walk_idle |-> skip == '0 || walk_done)
  else $error("skip mask left over from an abandoned set");

  // ---- Error log --------------------------------------------------------------
  a_log_depth :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(err_queue[3:0]) <= ERR_LOG_DEPTH)
  else $error("error queue holds %0d records", err_queue[3:0]);

  // ---- Stash counts -----------------------------------------------------------
  // Each count moves by its outcomes of the cycle before, stops at its top
  // value and returns to zero only after a clear.
  localparam logic [STASH_CNT_W-1:0] STASH_TOP = '1;

  logic                   stash_seen;
  logic                   stash_clear_q;
  logic [STASH_CNT_W+1:0] accepted_next;
  logic [STASH_CNT_W+1:0] declined_next;
  logic [STASH_CNT_W+1:0] dropped_next;

  function automatic logic [STASH_CNT_W-1:0] capped(logic [STASH_CNT_W+1:0] value);
    return value > (STASH_CNT_W + 2)'(STASH_TOP) ? STASH_TOP : value[STASH_CNT_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stash_seen <= 1'b0;
    end else begin
      stash_seen    <= 1'b1;
      stash_clear_q <= stash_clear;
      accepted_next <= (STASH_CNT_W + 2)'(stash_accepted) + (STASH_CNT_W + 2)'(stash_acc);
      declined_next <= (STASH_CNT_W + 2)'(stash_declined) + (STASH_CNT_W + 2)'(stash_dec);
      dropped_next  <= (STASH_CNT_W + 2)'(stash_dropped) + (STASH_CNT_W + 2)'(stash_drop)
          + (STASH_CNT_W + 2)'(stash_drop_io);
    end
  end

  a_stash_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      stash_seen && !stash_clear_q |-> stash_accepted == capped(accepted_next))
  else $error("STASH_ACCEPTED is %0h, expected %0h", stash_accepted, capped(accepted_next));

  a_stash_declined :
  assert property (@(posedge clk) disable iff (!rst_n)
      stash_seen && !stash_clear_q |-> stash_declined == capped(declined_next))
  else $error("STASH_DECLINED is %0h, expected %0h", stash_declined, capped(declined_next));

  a_stash_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      stash_seen && !stash_clear_q |-> stash_dropped == capped(dropped_next))
  else $error("STASH_DROPPED is %0h, expected %0h", stash_dropped, capped(dropped_next));

  a_stash_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      stash_seen && stash_clear_q |-> stash_accepted == '0 && stash_declined == '0
      && stash_dropped == '0)
  else $error("stash counts not cleared");

  c_stash_accepted :
  cover property (@(posedge clk) disable iff (!rst_n) stash_acc && stash_accepted != STASH_TOP);

  c_stash_declined :
  cover property (@(posedge clk) disable iff (!rst_n) stash_dec && stash_declined != STASH_TOP);

  c_stash_dropped :
  cover property (@(posedge clk) disable iff (!rst_n)
      (stash_drop || stash_drop_io) && stash_dropped != STASH_TOP);

  c_stash_dropped_two :
  cover property (@(posedge clk) disable iff (!rst_n) stash_drop && stash_drop_io);

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(
      (err_status & err_enable) != '0
  ))
  else $error("irq does not follow the enabled status");

endmodule
