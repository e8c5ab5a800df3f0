// ============================================================================
// hk_tb_cov_trk.sv  Cover points on tracker allocation races
// ============================================================================

module hk_tb_cov_trk
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---- Request port -------------------------------------------------------------
    input logic      req_valid,
    input flit_hdr_t req_hdr,
    input logic      n_valid,
    input lk_op_t    n_op,

    // ---- Claims and releases -------------------------------------------------------
    input logic  cl_valid,
    input line_t cl_line,
    input logic  rel_valid[2],
    input tid_t  rel_tid  [2],
    input line_t ent_line [NUM_TRK]
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---- Claim against a released head ---------------------------------------------
  // The head of the claimed line ends in the claim's P5 cycle, and in the same
  // cycle a request for that line is allocated, whose CAM search sees neither
  // the head nor the claim's recall.
  logic head_gone;
  logic claim_request;

  always_comb begin
    head_gone = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (rel_valid[k] && ent_line[rel_tid[k]] == cl_line) head_gone = 1'b1;
    end
  end

  assign claim_request = n_valid && n_op.line == cl_line;

  c_claim_head_released :
  cover property (cl_valid && head_gone);
  c_claim_head_released_request :
  cover property (cl_valid && head_gone && claim_request);

  // ---- I/O operation ahead of a waiting request -----------------------------------
  // An I/O operation takes the request port while an agent request, accepted
  // earlier, waits at the head of the inbound request buffer.
  logic io_take;
  logic io_write_take;

  assign io_take       = n_valid && n_op.kind == LK_IO;
  assign io_write_take = io_take && n_op.opcode != OP_IO_READ;

  c_io_ahead_of_request :
  cover property (io_take && req_valid);
  c_io_write_ahead_same_line :
  cover property (io_write_take && req_valid && addr_line(req_hdr.addr) == n_op.line);

endmodule
