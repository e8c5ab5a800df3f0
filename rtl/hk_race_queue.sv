// ============================================================================
// hk_race_queue.sv  One outbound message stream over the trackers
// ============================================================================

module hk_race_queue
  import hk_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  tid_mask_t request,
    input  logic      ready,
    output tid_mask_t take,
    output tid_mask_t load_mask,
    output logic      valid,
    output tid_t      tid
);

  tid_mask_t grant;
  tid_t      pick;
  logic      any;
  logic      load;
  tid_mask_t taken_q;

  // ---- Pick ----------------------------------------------------------------
  // The slots hear of a pick a cycle later (take), which keeps the pick off
  // their state. The picked tracker is left out of the next pick meanwhile.
  hk_race_pick u_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request & ~taken_q),
      .take   (load),
      .grant  (grant),
      .index  (pick),
      .any    (any)
  );

  // ---- Output register -----------------------------------------------------
  assign load      = any && (!valid || ready);
  assign load_mask = load ? grant : '0;
  assign take      = taken_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid   <= 1'b0;
      tid     <= '0;
      taken_q <= '0;
    end else begin
      taken_q <= load_mask;
      if (load) begin
        valid <= 1'b1;
        tid   <= pick;
      end else if (ready) begin
        valid <= 1'b0;
      end
    end
  end

endmodule
