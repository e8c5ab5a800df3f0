// ============================================================================
// hk_maint_fv.sv  Formal harness of the maintenance counts and QoS registers
// ============================================================================

module hk_maint_fv
  import hk_pkg::*;
(
    input logic clk,

    // APB master, held to the protocol by assumptions
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,

    // Count events
    input logic     stash_acc,
    input logic     stash_dec,
    input logic     stash_drop,
    input logic     stash_drop_io,
    input logic     retry_valid,
    input cls_t     retry_cls,
    input trk_cnt_t held       [NUM_CLS]
);

  // ---- Reset ------------------------------------------------------------------
  // One reset cycle at the start, then none.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // ---- Unit -------------------------------------------------------------------
  // The pipeline is open, and walk results, error reports and write buffer
  // occupancy stay idle. They reach neither the counts nor the QoS registers.
  hk_maint_if walk_bus ();
  hk_stash_if stash_bus ();
  hk_qos_if qos_bus ();
  hk_drain_if drain_bus ();
  hk_err_if err_bus[7] ();

  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  assign walk_bus.take          = 1'b0;
  assign walk_bus.init_done     = 1'b1;
  assign walk_bus.fence_left    = 1'b0;
  assign walk_bus.fence_way     = '0;
  assign walk_bus.fence_cleared = 1'b0;
  assign walk_bus.res_valid     = 1'b0;
  assign walk_bus.res           = WR_NONE;
  assign walk_bus.res_way       = '0;
  assign walk_bus.res_tid       = '0;
  assign walk_bus.rel_valid[0]  = 1'b0;
  assign walk_bus.rel_valid[1]  = 1'b0;
  assign walk_bus.rel_tid[0]    = '0;
  assign walk_bus.rel_tid[1]    = '0;
  assign stash_bus.acc          = stash_acc;
  assign stash_bus.dec          = stash_dec;
  assign stash_bus.drop         = stash_drop;
  assign stash_bus.drop_io      = stash_drop_io;
  assign qos_bus.retry_valid    = retry_valid;
  assign qos_bus.retry_cls      = retry_cls;
  assign qos_bus.held           = held;
  assign drain_bus.pending      = '0;
  assign drain_bus.retire       = '0;

  for (genvar s = 0; s < 7; s++) begin : g_err
    assign err_bus[s].valid = 1'b0;
    assign err_bus[s].rec   = '0;
  end

  hk_maint u_maint (
      .clk       (clk),
      .rst_n     (rst_n),
      .slice_id  ('0),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .irq       (),
      .walk      (walk_bus),
      .stash     (stash_bus),
      .qos       (qos_bus),
      .drain     (drain_bus),
      .err_corr  (err_bus[0]),
      .err_fence (err_bus[1]),
      .err_mem   (err_bus[2]),
      .err_in    (err_bus[3]),
      .err_owner (err_bus[4]),
      .err_stray (err_bus[5]),
      .err_credit(err_bus[6])
  );

  // ---- APB master -------------------------------------------------------------
  // A setup phase is followed by an access phase, and the transfer holds still
  // until PREADY.
  logic run_q;
  logic setup_q;
  logic wait_q;
  logic [11:0] paddr_q;
  logic pwrite_q;
  logic [31:0] pwdata_q;

  always_ff @(posedge clk) begin
    run_q    <= rst_n;
    setup_q  <= psel && !penable;
    wait_q   <= psel && penable && !pready;
    paddr_q  <= paddr;
    pwrite_q <= pwrite;
    pwdata_q <= pwdata;
  end

  always_comb begin
    assume (!penable || psel);
    if (run_q && setup_q) assume (psel && penable);
    if (run_q && wait_q) assume (psel && penable && paddr == paddr_q && pwrite == pwrite_q);
    if (run_q && wait_q) assume (pwdata == pwdata_q);
  end

  // ---- Register addresses -------------------------------------------------------
  localparam logic [11:0] A_STASH_CTRL = 12'h050;
  localparam logic [11:0] A_STASH_ACCEPTED = 12'h054;
  localparam logic [11:0] A_STASH_DECLINED = 12'h058;
  localparam logic [11:0] A_STASH_DROPPED = 12'h05C;
  localparam logic [11:0] A_QOS_PART = 12'h110;
  localparam logic [11:0] A_QOS_CTRL = 12'h124;
  localparam logic [11:0] A_QOS_RETRY = 12'h130;
  localparam int NUM_CLS_MAX = 4;
  localparam logic [15:0] TOP = 16'hFFFF;

  // ---- Previous cycle -----------------------------------------------------------
  // A clear is taken from the bus: an accepted write of the clear bit, which
  // takes effect at the edge that ends its access.
  logic [15:0] accepted;
  logic [15:0] declined;
  logic [15:0] dropped;
  logic [NUM_CLS-1:0][15:0] retry_count;
  logic        write_ok;
  logic        stash_clear;
  logic        retry_clear;

  assign accepted    = u_maint.stash_accepted;
  assign declined    = u_maint.stash_declined;
  assign dropped     = u_maint.stash_dropped;
  for (genvar c = 0; c < NUM_CLS; c++) begin : g_count
    assign retry_count[c] = u_maint.qos_retry[c];
  end

  assign write_ok    = pready && pwrite && !pslverr;
  assign stash_clear = write_ok && paddr == A_STASH_CTRL && pwdata[1];
  assign retry_clear = write_ok && paddr == A_QOS_CTRL && pwdata[8];

  logic [15:0] accepted_q;
  logic [15:0] declined_q;
  logic [15:0] dropped_q;
  logic [16:0] accepted_next;
  logic [16:0] declined_next;
  logic [16:0] dropped_next;
  logic        stash_clear_q;
  logic [NUM_CLS-1:0][15:0] retry_q;
  logic [NUM_CLS-1:0]       retry_hit_q;
  logic        retry_clear_q;
  logic [31:0] read_q;

  always_ff @(posedge clk) begin
    accepted_q    <= accepted;
    declined_q    <= declined;
    dropped_q     <= dropped;
    accepted_next <= 17'(accepted) + 17'(stash_acc);
    declined_next <= 17'(declined) + 17'(stash_dec);
    dropped_next  <= 17'(dropped) + 17'(stash_drop) + 17'(stash_drop_io);
    stash_clear_q <= stash_clear;
    retry_clear_q <= retry_clear;
    for (int c = 0; c < NUM_CLS; c++) begin
      retry_q[c]     <= retry_count[c];
      retry_hit_q[c] <= retry_valid && int'(retry_cls) == c;
    end
  end

  function automatic logic [15:0] capped(logic [16:0] value);
    return value[16] ? TOP : value[15:0];
  endfunction

  // ---- Stash counts ---------------------------------------------------------------
  // Each count is its previous value plus the outcomes of the previous cycle,
  // held at FFFF, or zero after a clear. The step holds from any count, FFFF
  // included, so the proof covers the saturation that simulation never reaches.
  p_accepted_step :
  assert property (@(posedge clk)
    !rst_n || !run_q || accepted == (stash_clear_q ? '0 : capped(accepted_next)));

  p_declined_step :
  assert property (@(posedge clk)
    !rst_n || !run_q || declined == (stash_clear_q ? '0 : capped(declined_next)));

  p_dropped_step :
  assert property (@(posedge clk)
    !rst_n || !run_q || dropped == (stash_clear_q ? '0 : capped(dropped_next)));

  p_accepted_top :
  assert property (@(posedge clk)
    !rst_n || !run_q || stash_clear_q || accepted_q != TOP || accepted == TOP);

  p_declined_top :
  assert property (@(posedge clk)
    !rst_n || !run_q || stash_clear_q || declined_q != TOP || declined == TOP);

  p_dropped_top :
  assert property (@(posedge clk)
    !rst_n || !run_q || stash_clear_q || dropped_q != TOP || dropped == TOP);

  // A read returns the count of its first access cycle
  p_accepted_read :
  assert property (@(posedge clk)
    !rst_n || !run_q || !pready || pwrite || paddr != A_STASH_ACCEPTED
    || prdata == 32'(accepted_q));

  p_declined_read :
  assert property (@(posedge clk)
    !rst_n || !run_q || !pready || pwrite || paddr != A_STASH_DECLINED
    || prdata == 32'(declined_q));

  p_dropped_read :
  assert property (@(posedge clk)
    !rst_n || !run_q || !pready || pwrite || paddr != A_STASH_DROPPED || prdata == 32'(dropped_q));

  // ---- Retry counts -----------------------------------------------------------------
  for (genvar c = 0; c < NUM_CLS; c++) begin : g_retry
    p_retry_step :
    assert property (@(posedge clk)
      !rst_n || !run_q || retry_count[c] == (retry_clear_q ? '0
      : capped(17'(retry_q[c]) + 17'(retry_hit_q[c]))));

    p_retry_top :
    assert property (@(posedge clk)
      !rst_n || !run_q || retry_clear_q || retry_q[c] != TOP || retry_count[c] == TOP);

    p_retry_read :
    assert property (@(posedge clk)
      !rst_n || !run_q || !pready || pwrite || paddr != A_QOS_RETRY + 12'(4 * c)
      || prdata == 32'(retry_q[c]));
  end

  // ---- QoS partition registers ------------------------------------------------------
  // The limits and reserves obey the write rules, a QOS_PARTc write is refused
  // exactly when it would break them, and a refused write changes nothing.
  trk_cnt_t [NUM_CLS-1:0] reserve;
  trk_cnt_t [NUM_CLS-1:0] limit;

  for (genvar c = 0; c < NUM_CLS; c++) begin : g_part_view
    assign reserve[c] = qos_bus.reserve[c];
    assign limit[c]   = qos_bus.limit[c];
  end

  int          reserve_total;
  int          other_total;
  int          part_cls;
  logic [ 5:0] new_limit;
  logic [ 5:0] new_reserve;
  logic        part_refuse;
  logic [31:0] map_q;
  qos_t        mem_qos_q;
  trk_cnt_t [NUM_CLS-1:0] reserve_q;
  trk_cnt_t [NUM_CLS-1:0] limit_q;
  logic        refused_q;

  always_comb begin
    reserve_total = 0;
    other_total   = 0;
    part_cls      = -1;
    for (int c = 0; c < NUM_CLS; c++) begin
      reserve_total = reserve_total + int'(reserve[c]);
      if (paddr == A_QOS_PART + 12'(4 * c)) part_cls = c;
      else other_total = other_total + int'(reserve[c]);
    end
    new_limit   = pwdata[21:16];
    new_reserve = pwdata[5:0];
    part_refuse = new_limit == '0 || new_reserve > new_limit || int'(new_limit) > NUM_GEN_TRK
        || other_total + int'(new_reserve) > RESERVE_SUM_MAX;
  end

  always_ff @(posedge clk) begin
    map_q     <= 32'(qos_bus.map);
    mem_qos_q <= qos_bus.mem_qos;
    reserve_q <= reserve;
    limit_q   <= limit;
    refused_q <= pready && pwrite && pslverr;
  end

  p_part_sum :
  assert property (@(posedge clk) !rst_n || reserve_total <= RESERVE_SUM_MAX);

  p_part_refuse :
  assert property (@(posedge clk)
    !rst_n || !run_q || !pready || !pwrite || part_cls < 0 || pslverr == part_refuse);

  p_refused_map :
  assert property (@(posedge clk)
    !rst_n || !run_q || !refused_q || (32'(qos_bus.map) == map_q && qos_bus.mem_qos == mem_qos_q));

  for (genvar c = 0; c < NUM_CLS; c++) begin : g_part
    p_part_limit :
    assert property (@(posedge clk)
      !rst_n || (limit[c] != '0 && int'(limit[c]) <= NUM_GEN_TRK));

    p_part_reserve :
    assert property (@(posedge clk) !rst_n || reserve[c] <= limit[c]);

    p_refused_part :
    assert property (@(posedge clk)
      !rst_n || !run_q || !refused_q
      || (reserve[c] == reserve_q[c] && limit[c] == limit_q[c]));
  end

  // Classes past NUM_CLS have no registers
  for (genvar c = NUM_CLS; c < NUM_CLS_MAX; c++) begin : g_absent
    p_absent_part :
    assert property (@(posedge clk)
      !rst_n || !run_q || !pready || paddr != A_QOS_PART + 12'(4 * c) || pslverr);

    p_absent_retry :
    assert property (@(posedge clk)
      !rst_n || !run_q || !pready || paddr != A_QOS_RETRY + 12'(4 * c) || pslverr);
  end

endmodule
