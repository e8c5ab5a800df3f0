// ============================================================================
// hk_reset.sv  Block-edge reset register and its unit copies
// ============================================================================

module hk_reset #(
    parameter int COPIES = 1,
    parameter int PORTS  = 1
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic [COPIES-1:0] unit_rst_n,
    output logic [ PORTS-1:0] port_on
);

  // ---- Block-edge register --------------------------------------------------
  // The only load of the rst_n port. It holds no state of its own and is
  // loaded every cycle, so it needs no reset.
  logic edge_rst_n_q;

  always_ff @(posedge clk) edge_rst_n_q <= rst_n;

  // ---- Unit copies ----------------------------------------------------------
  // Every copy has the same input. Each is kept as its own register so that
  // it can be placed among its loads.
  (* keep *) logic [COPIES-1:0] copy_q;

  always_ff @(posedge clk) copy_q <= {COPIES{edge_rst_n_q}};

  assign unit_rst_n = copy_q;

  // ---- Port gates -----------------------------------------------------------
  // The block-edge register drops the port outputs in the first cycle after
  // rst_n is sampled low. After rst_n rises, the hold copy, one edge behind
  // like the unit copies, keeps them low until the units have left reset, so
  // no port takes a transfer that a unit in reset would lose.
  (* keep *) logic [PORTS-1:0] hold_q;

  always_ff @(posedge clk) hold_q <= {PORTS{edge_rst_n_q}};

  assign port_on = hold_q & {PORTS{edge_rst_n_q}};

endmodule
