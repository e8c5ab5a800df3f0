// ============================================================================
// hk_atomic_chk.sv  Atomic unit queue and handshake checks
// ============================================================================

module hk_atomic_chk
  import hk_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            exec_fire,
    input logic            done,
    input logic            res_valid,
    input logic            res_ready,
    input flit_hdr_t       res_hdr,
    input word_t           res_data,
    input logic            read_due,
    input logic            read_rvalid,
    input logic            op_valid,
    input logic            res_pop,
    input logic      [2:0] res_count
);

  localparam int RES_DEPTH = 4;

  logic [HDR_W+WORD_W-1:0] payload;
  logic                    held;

  assign payload = {res_hdr, res_data};
  assign held    = res_valid && !res_ready;

  a_res_stable :
  assert property (@(posedge clk) disable iff (!rst_n) held |=> res_valid && $stable(payload))
  else $error("AtomicResult changed before it was taken");

  a_res_bound :
  assert property (@(posedge clk) disable iff (!rst_n) res_count <= 3'(RES_DEPTH))
  else $error("result queue overflow");

  a_res_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && !res_pop |-> res_count < 3'(RES_DEPTH))
  else $error("result pushed into a full queue");

  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) read_due == read_rvalid)
  else $error("line beat did not arrive with its operation");

  // Every done answers one accepted operation.
  logic [TID_W:0] open_ops;

  always_ff @(posedge clk) begin
    if (!rst_n) open_ops <= '0;
    else open_ops <= open_ops + (TID_W + 1)'(exec_fire) - (TID_W + 1)'(done);
  end

  a_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> open_ops != '0 || exec_fire)
  else $error("done without an operation");

endmodule
