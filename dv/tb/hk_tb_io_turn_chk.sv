// ============================================================================
// hk_tb_io_turn_chk.sv  I/O address readies against the slot rules
// ============================================================================

module hk_tb_io_turn_chk
  import hk_pkg::*;
  import hk_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic io_arvalid,
    input logic io_arready,
    input logic io_awvalid,
    input logic io_awready,
    input logic io_rvalid,
    input logic io_rready,
    input logic io_rlast,
    input logic io_bvalid,
    input logic io_bready
);

  localparam int SLOT_W = $clog2(IO_SLOTS + 1) + 1;

  // ---- Handshakes of the cycle --------------------------------------------------
  logic ar_hs;
  logic aw_hs;
  logic freed_r;
  logic freed_b;

  assign ar_hs   = io_arvalid && io_arready;
  assign aw_hs   = io_awvalid && io_awready;
  assign freed_r = io_rvalid && io_rready && io_rlast;
  assign freed_b = io_bvalid && io_bready;

  // ---- Slots, waits and turn from the port ----------------------------------------
  // A slot is in use from the cycle after its AR or AW handshake up to and
  // including the cycle of its last R beat or B handshake.
  logic signed [SLOT_W-1:0] in_use;
  logic                     ar_wait;
  logic                     aw_wait;
  logic                     turn_aw;
  int                       rst_cycle = -1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use  <= '0;
      ar_wait <= 1'b0;
      aw_wait <= 1'b0;
      turn_aw <= 1'b0;
    end else begin
      in_use  <= in_use + SLOT_W'(ar_hs) + SLOT_W'(aw_hs) - SLOT_W'(freed_r) - SLOT_W'(freed_b);
      ar_wait <= io_arvalid && !io_arready;
      aw_wait <= io_awvalid && !io_awready;
      if (ar_hs != aw_hs) turn_aw <= ar_hs;
    end
  end

  // Cycle of the deassertion, -1 from edge 0 of an assertion on
  always @(posedge clk) begin
    if (!rst_n) rst_cycle <= -1;
    else if (rst_cycle < RST_STEADY_CYCLE) rst_cycle <= rst_cycle + 1;
  end

  // ---- Expected readies ---------------------------------------------------------------
  int   free;
  logic live;
  logic exp_ar;
  logic exp_aw;

  always_comb begin
    free = IO_SLOTS - int'(in_use);
    live = rst_cycle >= RST_IO_CYCLE;
    if (free <= 0) begin
      exp_ar = 1'b0;
      exp_aw = 1'b0;
    end else if (free >= 2) begin
      exp_ar = 1'b1;
      exp_aw = 1'b1;
    end else if (ar_wait != aw_wait) begin
      exp_ar = ar_wait;
      exp_aw = aw_wait;
    end else begin
      exp_ar = !turn_aw;
      exp_aw = turn_aw;
    end
  end

  // ---- Port history for failure reports -------------------------------------------------
  localparam int HISTORY = 4;

  string history[HISTORY];

  always @(posedge clk) begin
    for (int i = HISTORY - 1; i > 0; i--) history[i] <= history[i-1];
    history[0] <= $sformatf(
        "cycle %0d: free %0d waits AR %0d AW %0d turn %s, AR %0d/%0d AW %0d/%0d, last R %0d, B %0d",
        cycle,
        free,
        ar_wait,
        aw_wait,
        turn_aw ? "AW" : "AR",
        io_arvalid,
        io_arready,
        io_awvalid,
        io_awready,
        freed_r,
        freed_b
    );
  end

  function automatic void report(string msg);
    $display("TB ERROR cycle=%0d %s", cycle, msg);
    for (int i = HISTORY - 1; i >= 0; i--) $display("  %s", history[i]);
    $display(
        "  cycle %0d: free %0d waits AR %0d AW %0d turn %s, AR %0d/%0d AW %0d/%0d, last R %0d, B %0d",
        cycle, free, ar_wait, aw_wait, turn_aw ? "AW" : "AR", io_arvalid, io_arready, io_awvalid,
        io_awready, freed_r, freed_b);
    tb_errors++;
  endfunction

  a_slot_count :
  assert property (@(posedge clk) live |-> free >= 0 && free <= IO_SLOTS)
  else begin
    $error("I/O slots in use out of range: %0d", in_use);
    tb_errors++;
  end

  a_readies :
  assert property (@(posedge clk) live |-> io_arready == exp_ar && io_awready == exp_aw)
  else begin
    report($sformatf(
           "I/O readies AR %0d AW %0d, expected %0d %0d", io_arready, io_awready, exp_ar, exp_aw));
    $error("I/O readies against the slot rules");
  end

  // ---- Wait bound -----------------------------------------------------------------------
  // A waiting channel is accepted in the first or the second cycle with a free
  // slot, counted from the start of its wait.
  int ar_free_seen;
  int aw_free_seen;
  int ar_free_next;
  int aw_free_next;
  int ar_wait_cycles;
  int aw_wait_cycles;

  // Figures for the tests
  int ar_accepts = 0;
  int aw_accepts = 0;
  int ar_free_worst = 0;
  int aw_free_worst = 0;
  int ar_wait_worst = 0;
  int aw_wait_worst = 0;
  int contested = 0;
  int full_cycles = 0;

  assign ar_free_next = ar_free_seen + int'(free > 0);
  assign aw_free_next = aw_free_seen + int'(free > 0);

  always @(posedge clk) begin
    if (!rst_n || !live) begin
      ar_free_seen   <= 0;
      aw_free_seen   <= 0;
      ar_wait_cycles <= 0;
      aw_wait_cycles <= 0;
    end else begin
      if (ar_hs) ar_accepts <= ar_accepts + 1;
      if (aw_hs) aw_accepts <= aw_accepts + 1;
      if (free == 1 && ar_wait && aw_wait) contested <= contested + 1;
      if (free == 0) full_cycles <= full_cycles + 1;

      if (!ar_wait || ar_hs) begin
        ar_free_seen   <= 0;
        ar_wait_cycles <= 0;
        if (ar_wait && ar_free_next > ar_free_worst) ar_free_worst <= ar_free_next;
        if (ar_wait && ar_wait_cycles + 1 > ar_wait_worst) ar_wait_worst <= ar_wait_cycles + 1;
      end else begin
        ar_free_seen   <= ar_free_next;
        ar_wait_cycles <= ar_wait_cycles + 1;
      end

      if (!aw_wait || aw_hs) begin
        aw_free_seen   <= 0;
        aw_wait_cycles <= 0;
        if (aw_wait && aw_free_next > aw_free_worst) aw_free_worst <= aw_free_next;
        if (aw_wait && aw_wait_cycles + 1 > aw_wait_worst) aw_wait_worst <= aw_wait_cycles + 1;
      end else begin
        aw_free_seen   <= aw_free_next;
        aw_wait_cycles <= aw_wait_cycles + 1;
      end
    end
  end

  a_ar_wait_bound :
  assert property (@(posedge clk) live && ar_wait |-> (ar_hs ? ar_free_next <= 2 : ar_free_next < 2))
  else begin
    report("AR waits past its second cycle with a free slot");
    $error("AR wait bound");
  end

  a_aw_wait_bound :
  assert property (@(posedge clk) live && aw_wait |-> (aw_hs ? aw_free_next <= 2 : aw_free_next < 2))
  else begin
    report("AW waits past its second cycle with a free slot");
    $error("AW wait bound");
  end

endmodule
