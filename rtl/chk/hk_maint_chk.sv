// ============================================================================
// hk_maint_chk.sv  APB protocol and walk state assertions
// ============================================================================

module hk_maint_chk
  import hk_pkg::*;
#(
    parameter int WALK_WAIT_MAX = 4096
) (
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
    input logic      [               31:0] err_queue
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

  // A refused walk pass is taken within A + L + 50 cycles. WALK_WAIT_MAX is set
  // well above that sum for the network and memory delays of the testbench.
  localparam int WAIT_W = $clog2(WALK_WAIT_MAX + 2);

  logic [WAIT_W-1:0] walk_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || (res_q && res_kind_q != WR_REFUSED)) walk_wait <= '0;
    else if ((res_q || walk_wait != '0) && walk_wait <= WAIT_W'(WALK_WAIT_MAX))
      walk_wait <= walk_wait + 1'b1;
  end

  a_walk_granted :
  assert property (@(posedge clk) disable iff (!rst_n) walk_wait <= WAIT_W'(WALK_WAIT_MAX))
  else $error("refused walk pass not taken within %0d cycles", WALK_WAIT_MAX);

  a_walk_skip :
  assert property (@(posedge clk) disable iff (!rst_n) walk_idle |-> skip == '0 || walk_done)
  else $error("skip mask left over from an abandoned set");

  // ---- Error log --------------------------------------------------------------
  a_log_depth :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(err_queue[3:0]) <= ERR_LOG_DEPTH)
  else $error("error queue holds %0d records", err_queue[3:0]);

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(
      (err_status & err_enable) != '0
  ))
  else $error("irq does not follow the enabled status");

endmodule
