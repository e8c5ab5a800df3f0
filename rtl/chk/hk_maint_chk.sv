// ============================================================================
// hk_maint_chk.sv  APB, register, walk and count assertions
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
    input logic      [               31:0] prdata,
    input logic                            pready,
    input logic                            pslverr,
    input logic                            irq,
    input logic                            pass_valid,
    input logic                            pass_take,
    input logic                            slot_take,
    input logic                            urgent,
    input logic                            init_done,
    input logic                            pick_scrub,
    input logic                            walk_valid,
    input logic                            scrub_valid,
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

    // Configuration registers and write strobes
    input logic                            scrub_enable,
    input logic      [               23:0] scrub_interval,
    input addr_t                           walk_start,
    input addr_t                           walk_end,
    input logic                            walk_cmd,
    input logic                            flush_done,
    input logic                            err_status_clear,
    input logic                            err_enable_write,
    input logic                            err_pop,
    input logic                            err_clear,

    // QoS partition registers and counts
    input qos_map_t                        qos_map,
    input trk_cnt_t                        qos_reserve     [NUM_CLS],
    input trk_cnt_t                        qos_limit       [NUM_CLS],
    input qos_t                            mem_qos,
    input trk_cnt_t                        qos_held        [NUM_CLS],
    input logic      [               15:0] qos_retry       [NUM_CLS],
    input logic                            qos_retry_clear,
    input logic                            retry_valid,
    input cls_t                            retry_cls,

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

  // ---- Pass source --------------------------------------------------------------
  // A pass stays offered until its slot, and a pass ready for 15 cycles since
  // the end of the filter initialization is urgent whenever it is offered.
  logic [31:0] walk_ready;
  logic [31:0] scrub_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || !walk_valid || (slot_take && !pick_scrub)) walk_ready <= '0;
    else if (init_done) walk_ready <= walk_ready + 1;
    if (!rst_n || !scrub_valid || (slot_take && pick_scrub)) scrub_ready <= '0;
    else if (init_done) scrub_ready <= scrub_ready + 1;
  end

  a_source_held_scrub :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_valid && !slot_take && pick_scrub |=> pick_scrub || !scrub_valid)
  else $error("maintenance source left a scrub pass before its slot");

  a_source_held_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_valid && !slot_take && !pick_scrub |=> !pick_scrub || !walk_valid)
  else $error("maintenance source left a walk pass before its slot");

  a_slot_urgent :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_valid |-> urgent == ((pick_scrub ? scrub_ready : walk_ready) >= MAINT_SLOT_WAIT))
  else $error("offered pass urgent %0d after %0d ready cycles", urgent,
              pick_scrub ? scrub_ready : walk_ready);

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
  // set, and no earlier than the end of the filter initialization, before
  // which no pass can take a slot. After a refusal it is held to
  // 81 + ceil(k / 8) x (A + L + 40) cycles, k being the largest position of
  // the walk's ticket in it, and without one to a single pass. The walk's ticket never passes its tracker
  // on, which the tracker checker asserts, so the wait holds one ticket wait.
  localparam int WALK_PASS_MAX = 40;
  localparam int WALK_WAIT_BASE = 2 * WALK_PASS_MAX + 1;
  localparam int ROUND_PASS = 40;
  localparam int WAIT_W = 24;

  logic [WAIT_W-1:0] walk_wait;
  logic              walk_refused;
  logic [      31:0] walk_k_max;
  logic [      31:0] walk_k_now;
  logic              pass_end;
  int                walk_bound;

  assign pass_end   = res_q && res_kind_q != WR_REFUSED;
  assign walk_k_now = walk_held && walk_k > walk_k_max ? walk_k : walk_k_max;
  assign walk_bound = !walk_refused ? WALK_PASS_MAX
      : WALK_WAIT_BASE + (int'(walk_k_now) + NUM_RECALL_TRK - 1) / NUM_RECALL_TRK
      * (int'(life_a) + int'(life_l) + ROUND_PASS);

  always_ff @(posedge clk) begin
    if (!rst_n || !walk_passing || pass_end || !init_done) begin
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
    end else if (walk_passing && pass_end) begin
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

  // A count at its top value stays there until a clear
  a_stash_accepted_top :
  assert property (@(posedge clk) disable iff (!rst_n)
      !stash_clear && stash_accepted == STASH_TOP |=> stash_accepted == STASH_TOP)
  else $error("STASH_ACCEPTED left FFFF without a clear");

  a_stash_declined_top :
  assert property (@(posedge clk) disable iff (!rst_n)
      !stash_clear && stash_declined == STASH_TOP |=> stash_declined == STASH_TOP)
  else $error("STASH_DECLINED left FFFF without a clear");

  a_stash_dropped_top :
  assert property (@(posedge clk) disable iff (!rst_n)
      !stash_clear && stash_dropped == STASH_TOP |=> stash_dropped == STASH_TOP)
  else $error("STASH_DROPPED left FFFF without a clear");

  // ---- Register writes ---------------------------------------------------------
  // A write completes in the cycle with PREADY, and only an accepted one moves
  // a register or raises a strobe.
  localparam logic [11:0] A_QOS_MAP = 12'h100;
  localparam logic [11:0] A_QOS_PART = 12'h110;
  localparam logic [11:0] A_QOS_HELD = 12'h120;
  localparam logic [11:0] A_QOS_CTRL = 12'h124;
  localparam logic [11:0] A_QOS_RETRY = 12'h130;
  localparam int PART_W = 6;
  localparam int CFG_W = $bits(qos_map_t) + 2 * NUM_CLS * $bits(trk_cnt_t) + QOS_W + 1 + 24
      + 2 * ADDR_W;

  logic             write_end;
  logic [CFG_W-1:0] config_word;
  logic             any_strobe;

  assign write_end = pready && pwrite;

  always_comb begin
    config_word = CFG_W'({qos_map, mem_qos, scrub_enable, scrub_interval, walk_start, walk_end});
    for (int c = 0; c < NUM_CLS; c++) begin
      config_word = (config_word << (2 * $bits(trk_cnt_t))) | CFG_W'({qos_limit[c], qos_reserve[c]});
    end
  end

  assign any_strobe = walk_cmd || flush_done || err_status_clear || err_enable_write || err_pop
      || err_clear || stash_clear || qos_retry_clear;

  a_refused_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) any_strobe |-> write_end && !pslverr)
  else $error("register strobe without an accepted write");

  a_refused_stable :
  assert property (@(posedge clk) disable iff (!rst_n) write_end && pslverr |=> $stable(config_word))
  else $error("a refused write at 0x%03h changed a register", $past(paddr));

  // ---- QoS partition registers ---------------------------------------------------
  // The reserves and limits always obey the write rules, and a QOS_PARTc write
  // is refused exactly when its new values break them.
  int   reserve_total;
  int   other_total;
  int   part_cls;
  int   new_limit;
  int   new_reserve;
  logic part_refuse;

  always_comb begin
    reserve_total = 0;
    other_total   = 0;
    part_cls      = -1;
    for (int c = 0; c < NUM_CLS; c++) begin
      reserve_total = reserve_total + int'(qos_reserve[c]);
      if (paddr == A_QOS_PART + 12'(4 * c)) part_cls = c;
      else other_total = other_total + int'(qos_reserve[c]);
    end
    new_limit   = int'(pwdata[16+:PART_W]);
    new_reserve = int'(pwdata[0+:PART_W]);
    part_refuse = new_limit == 0 || new_reserve > new_limit || new_limit > NUM_GEN_TRK
        || other_total + new_reserve > RESERVE_SUM_MAX;
  end

  for (genvar c = 0; c < NUM_CLS; c++) begin : g_part
    a_part_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        qos_limit[c] != '0 && int'(qos_limit[c]) <= NUM_GEN_TRK && qos_reserve[c] <= qos_limit[c])
    else $error("class %0d: limit %0d, reserve %0d", c, qos_limit[c], qos_reserve[c]);

    a_part_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_end && !pslverr && part_cls == c |=> int'(qos_limit[c]) == $past(
        new_limit
    ) && int'(qos_reserve[c]) == $past(
        new_reserve
    ))
    else $error("QOS_PART%0d write not taken", c);
  end

  a_part_sum :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_total <= RESERVE_SUM_MAX)
  else $error("reserves sum to %0d", reserve_total);

  a_part_refuse :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_end && part_cls >= 0 |-> pslverr == part_refuse)
  else
    $error(
        "QOS_PART%0d write %08h: PSLVERR %0d, expected %0d", part_cls, pwdata, pslverr, part_refuse
    );

  a_map_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_end && !pslverr && paddr == A_QOS_MAP |=> 32'(qos_map) == $past(
      pwdata
  ))
  else $error("QOS_MAP write not taken");

  a_ctrl_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_end && !pslverr && paddr == A_QOS_CTRL |=> mem_qos == $past(
      pwdata[QOS_W-1:0]
  ))
  else $error("QOS_CTRL write not taken");

  // ---- Held and Retry counts -----------------------------------------------------
  // A read returns the count as it stood in the first access cycle
  logic [31:0] held_word;

  always_comb begin
    held_word = '0;
    for (int c = 0; c < NUM_CLS; c++) held_word[8*c+:PART_W] = PART_W'(qos_held[c]);
  end

  a_held_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready && !pwrite && paddr == A_QOS_HELD |-> prdata == $past(
      held_word
  ))
  else $error("QOS_HELD read %08h, expected %08h", prdata, $past(held_word));

  a_retry_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      qos_retry_clear == (write_end && !pslverr && paddr == A_QOS_CTRL && pwdata[8]))
  else $error("QOS_CTRL.CLEAR strobe does not follow its write");

  // Each Retry count moves by the Retries of its class in the cycle before,
  // stops at its top value and returns to zero only after a clear
  localparam logic [15:0] RETRY_TOP = '1;

  logic        retry_seen;
  logic        retry_clear_q;
  logic        retry_hit_q  [NUM_CLS];
  logic [15:0] retry_q      [NUM_CLS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retry_seen <= 1'b0;
    end else begin
      retry_seen    <= 1'b1;
      retry_clear_q <= qos_retry_clear;
      for (int c = 0; c < NUM_CLS; c++) begin
        retry_hit_q[c] <= retry_valid && int'(retry_cls) == c;
        retry_q[c]     <= qos_retry[c];
      end
    end
  end

  for (genvar c = 0; c < NUM_CLS; c++) begin : g_retry
    a_retry_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        retry_seen && !retry_clear_q |-> qos_retry[c] == (retry_q[c] == RETRY_TOP ? RETRY_TOP
        : retry_q[c] + 16'(retry_hit_q[c])))
    else $error("QOS_RETRY%0d is %0h after %0h", c, qos_retry[c], retry_q[c]);

    a_retry_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
        retry_seen && retry_clear_q |-> qos_retry[c] == '0)
    else $error("QOS_RETRY%0d not cleared", c);

    a_retry_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        retry_seen && pready && !pwrite && paddr == A_QOS_RETRY + 12'(4 * c)
        |-> prdata == 32'(retry_q[c]))
    else $error("QOS_RETRY%0d read %08h, expected %08h", c, prdata, retry_q[c]);

    a_retry_top :
    assert property (@(posedge clk) disable iff (!rst_n)
        !qos_retry_clear && qos_retry[c] == RETRY_TOP |=> qos_retry[c] == RETRY_TOP)
    else $error("QOS_RETRY%0d left FFFF without a clear", c);

    c_retry_top :
    cover property (@(posedge clk) disable iff (!rst_n) qos_retry[c] == RETRY_TOP);
  end

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(
      (err_status & err_enable) != '0
  ))
  else $error("irq does not follow the enabled status");

endmodule
