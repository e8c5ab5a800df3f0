// ============================================================================
// hk_dbuf_chk.sv  Data buffer bank and latency checks
// ============================================================================

module hk_dbuf_chk
  import hk_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] req_valid,
    input logic [7:0] req_ready,
    input logic [3:0] wr_grant  [4],
    input logic [3:0] rd_grant  [4],
    input logic       rd_go     [4],
    input logic       drain     [4],
    input logic       skid_load [4],
    input logic [1:0] skid_valid[4],
    input logic       skid_full [4],
    input logic       rd_waited [4],
    input logic       rd_acc    [4],
    input logic       rd_rvalid [4]
);

  localparam int NUM_BANKS = 4;
  localparam int NUM_RD = 4;

  a_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (req_ready & ~req_valid) == '0)
  else $error("ready without valid");

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) !(rd_go[b] && drain[b]))
    else $error("bank %0d read and written in one cycle", b);

    a_one_read :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_grant[b]))
    else $error("bank %0d granted two reads", b);

    a_one_write :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_grant[b]))
    else $error("bank %0d granted two writes", b);

    a_read_go :
    assert property (@(posedge clk) disable iff (!rst_n) (rd_grant[b] != '0) == rd_go[b])
    else $error("bank %0d read grant without RAM access", b);

    a_skid_room :
    assert property (@(posedge clk) disable iff (!rst_n) skid_load[b] |-> !skid_full[b])
    else $error("bank %0d skid loaded while full", b);

    a_drain_held :
    assert property (@(posedge clk) disable iff (!rst_n) drain[b] |-> skid_valid[b] != '0)
    else $error("bank %0d drained an empty skid", b);

    a_skid_drain :
    assert property (@(posedge clk) disable iff (!rst_n) skid_full[b] && !rd_waited[b] |-> drain[b])
    else $error("bank %0d full skid not drained", b);

    a_read_wait :
    assert property (@(posedge clk) disable iff (!rst_n) rd_waited[b] |=> !rd_waited[b])
    else $error("bank %0d held a read back twice", b);
  end

  for (genvar r = 0; r < NUM_RD; r++) begin : g_lat
    logic                   accepted;
    logic                   returned;
    logic [DBUF_RD_LAT-1:0] pending;

    assign accepted = rd_acc[r];
    assign returned = rd_rvalid[r];

    always_ff @(posedge clk) begin
      if (!rst_n) pending <= '0;
      else pending <= {pending[DBUF_RD_LAT-2:0], accepted};
    end

    a_latency :
    assert property (@(posedge clk) disable iff (!rst_n) returned == pending[DBUF_RD_LAT-1])
    else $error("read port %0d data not exactly %0d cycles after its request", r, DBUF_RD_LAT);
  end

endmodule
