// ============================================================================
// hk_tb_ticket_mon.sv  Recall queue ticket monitor
// ============================================================================

module hk_tb_ticket_mon
  import hk_pkg::*;
  import hk_tb_pkg::*;
#(
    parameter int TICKETS = TICKET_SLOTS
) (
    input logic               clk,
    input logic               rst_n,
    input logic [TICKETS-1:0] take,
    input logic [TICKETS-1:0] give,
    input logic [TICKETS-1:0] pass,
    input logic [TICKETS-1:0] leave,
    input logic [TICKETS-1:0] stop
);

  localparam int WALK = TICKETS - 1;

  // ---- Queue state -------------------------------------------------------------
  // order is the age of a ticket, held marks a ticket with a recall tracker,
  // and wait_index names its open wait in the log, or -1
  bit                   live        [TICKETS];
  bit                   held        [TICKETS];
  longint               order       [TICKETS];
  int                   taken       [TICKETS];
  int                   wait_index  [TICKETS];
  int                   gift_index  [TICKETS];
  int                   last_event  [TICKETS];
  string                last_kind   [TICKETS];
  logic   [TICKETS-1:0] stop_before;
  longint               next_order;

  initial begin
    if (TICKETS != TICKET_SLOTS)
      $fatal(1, "ticket monitor: %0d tickets, the testbench expects %0d", TICKETS, TICKET_SLOTS);
  end

  function automatic void clear();
    /*verilator unroll_disable*/
    foreach (live[i]) begin
      live[i]       = 1'b0;
      held[i]       = 1'b0;
      wait_index[i] = -1;
      gift_index[i] = -1;
    end
    stop_before          = '0;
    next_order           = 0;
    ticket_takes         = 0;
    ticket_gives         = 0;
    ticket_passes        = 0;
    ticket_stops         = 0;
    ticket_leaves        = 0;
    ticket_live          = 0;
    ticket_longest_queue = 0;
  endfunction

  function automatic void fault(string msg);
    tb_error($sformatf("ticket monitor: %s", msg));
  endfunction

  function automatic void mark(int i, string kind);
    last_event[i] = cycle;
    last_kind[i]  = kind;
  endfunction

  function automatic string state(int i);
    return $sformatf(
        "ticket %0d (taken %0d, last %s at %0d, %s%s)",
        i,
        taken[i],
        last_kind[i],
        last_event[i],
        held[i] ? "holds a tracker" : "holds none",
        stop[i] ? ", stopped" : ""
    );
  endfunction

  function automatic bit older(int i, int j);
    return live[i] && order[i] < order[j];
  endfunction

  // ---- Waits -------------------------------------------------------------------
  // A wait starts in the take cycle, the pass-on cycle or the first cycle in
  // which the operation can proceed again. Its position counts the tickets
  // older than it then, and grows by one for each tracker an older ticket
  // passes on before the wait ends.
  function automatic void open_wait(int i, int kind);
    tb_ticket_wait_t w;
    if (wait_index[i] >= 0) return;
    w.ticket   = i;
    w.kind     = kind;
    w.taken    = taken[i];
    w.start    = cycle;
    w.finish   = -1;
    w.gift     = 1'b0;
    w.used     = -1;
    w.position = 1;
    /*verilator unroll_disable*/
    for (int k = 0; k < TICKETS; k++) if (k != i && older(k, i)) w.position++;
    wait_index[i] = ticket_waits.size();
    ticket_wait_list[i].push_back(ticket_waits.size());
    ticket_waits.push_back(w);
  endfunction

  function automatic void close_wait(int i, bit gift);
    if (wait_index[i] < 0) return;
    ticket_waits[wait_index[i]].finish = cycle;
    ticket_waits[wait_index[i]].gift   = gift;
    if (gift) gift_index[i] = wait_index[i];
    wait_index[i] = -1;
  endfunction

  function automatic void note_use(int i);
    if (gift_index[i] < 0) return;
    ticket_waits[gift_index[i]].used = cycle;
    gift_index[i] = -1;
  endfunction

  // ---- Events ------------------------------------------------------------------
  function automatic void start(int i);
    if (live[i]) fault($sformatf("ticket %0d taken while in the queue", i));
    live[i]       = 1'b1;
    held[i]       = 1'b0;
    order[i]      = next_order;
    taken[i]      = cycle;
    wait_index[i] = -1;
    gift_index[i] = -1;
    next_order++;
    ticket_takes++;
    mark(i, "take");
    if (!stop[i]) open_wait(i, TICKET_WAIT_TAKE);
  endfunction

  function automatic void assign_tracker(int i);
    if (!live[i]) begin
      fault($sformatf("recall tracker given to ticket %0d, which is not in the queue", i));
      return;
    end
    if (held[i]) fault($sformatf("second recall tracker given to ticket %0d", i));
    if (stop[i]) fault($sformatf("recall tracker given to ticket %0d, which cannot proceed", i));
    if (wait_index[i] < 0) fault($sformatf("recall tracker given to ticket %0d outside a wait", i));
    close_wait(i, 1'b1);
    held[i] = 1'b1;
    ticket_gives++;
    mark(i, "gift");
  endfunction

  function automatic void pass_tracker(int i);
    if (!held[i]) fault($sformatf("ticket %0d passed on a recall tracker it did not have", i));
    note_use(i);
    held[i] = 1'b0;
    ticket_passes++;
    mark(i, "pass-on");
    /*verilator unroll_disable*/
    for (int k = 0; k < TICKETS; k++)
    if (wait_index[k] >= 0 && older(i, k)) ticket_waits[wait_index[k]].position++;
    open_wait(i, TICKET_WAIT_PASS);
  endfunction

  function automatic void finish(int i);
    if (!live[i]) begin
      fault($sformatf("ticket %0d ended without a ticket", i));
      return;
    end
    note_use(i);
    close_wait(i, 1'b0);
    live[i] = 1'b0;
    held[i] = 1'b0;
    ticket_leaves++;
  endfunction

  // A free reserved tracker goes to the oldest ticket that holds none, can
  // proceed and does not end in this cycle, and when that ticket cannot take
  // it yet the gift waits. A ticket that passes its tracker on in this cycle
  // is taken to hold it still, because the tracker it frees can be the one
  // given.
  function automatic void check_gift();
    string younger;
    string elder;
    if ($countones(give) > 1)
      fault($sformatf("%0d recall trackers given in one cycle", $countones(give)));
    /*verilator unroll_disable*/
    for (int j = 0; j < TICKETS; j++) begin
      if (!give[j]) continue;
      if (leave[j]) fault($sformatf("recall tracker given to ticket %0d as it ends", j));
      /*verilator unroll_disable*/
      for (int i = 0; i < TICKETS; i++) begin
        if (i == j || !older(i, j) || leave[i]) continue;
        if (!held[i] && !stop[i]) begin
          younger = state(j);
          elder   = state(i);
          fault($sformatf("recall tracker given to %s ahead of older %s", younger, elder));
        end
      end
    end
  endfunction

  function automatic void count_queue();
    int count;
    count = 0;
    /*verilator unroll_disable*/
    foreach (live[i]) if (live[i]) count++;
    ticket_live = count;
    if (count > ticket_longest_queue) ticket_longest_queue = count;
  endfunction

  // ---- Sampling ----------------------------------------------------------------
  // Each pulse belongs to the cycle that just ended. Take, pass and end come
  // from the one decision of the cycle before, so at most one is set.
  always @(posedge clk) begin
    int events;
    if (!rst_n) begin
      clear();
    end else begin
      events = $countones(take) + $countones(pass) + $countones(leave);
      if (events > 1) fault("more than one take, pass-on or end in one cycle");
      if (stop[WALK]) fault("the walk's ticket is marked as unable to proceed");

      /*verilator unroll_disable*/
      for (int i = 0; i < TICKETS; i++) if (take[i]) start(i);

      // Wake-ups, then gifts, pass-ons and ends
      /*verilator unroll_disable*/
      for (int i = 0; i < TICKETS; i++) begin
        if (live[i] && stop_before[i] && !stop[i]) mark(i, "wake-up");
        if (live[i] && stop_before[i] && !stop[i] && !held[i]) open_wait(i, TICKET_WAIT_WAKE);
      end
      check_gift();
      /*verilator unroll_disable*/
      for (int i = 0; i < TICKETS; i++) begin
        if (give[i] && pass[i] && held[i]) begin
          pass_tracker(i);
          assign_tracker(i);
        end else begin
          if (give[i]) assign_tracker(i);
          if (pass[i]) pass_tracker(i);
        end
      end
      /*verilator unroll_disable*/
      for (int i = 0; i < TICKETS; i++) if (leave[i] && !take[i]) finish(i);

      // A wait in which the operation stops being able to proceed is given up,
      // and a ticket that cannot use its tracker passes it on at once
      /*verilator unroll_disable*/
      for (int i = 0; i < TICKETS; i++) begin
        if (!live[i] || !stop[i]) continue;
        if (held[i]) fault($sformatf("ticket %0d holds a recall tracker it cannot use", i));
        close_wait(i, 1'b0);
        if (stop_before[i]) continue;
        ticket_stops++;
        mark(i, "stop");
      end
      stop_before = stop;
      count_queue();
    end
  end

endmodule
