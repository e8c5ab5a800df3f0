// ============================================================================
// hk_egress_chk.sv  Outbound link, credit and priority assertions
// ============================================================================

module hk_egress_chk
  import hk_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 out_valid,
    input chan_e                out_ch,
    input logic    [NUM_CH-1:0] crd_rtn_late,
    input logic    [       2:0] sent,
    input logic    [       2:0] crd_ok,
    input logic    [ CRD_W-1:0] crd_q          [          3],
    input logic                 race_pop,
    input logic                 race_empty,
    input logic                 land_valid,
    input logic                 stage_full,
    input logic                 stage_empty,
    input logic    [       2:0] reserved_q,
    input logic                 ret_valid_q    [DBUF_RD_LAT],
    input logic                 ret_atom_q     [DBUF_RD_LAT],
    input logic                 rsp_race_valid,
    input logic                 rsp_race_ready,
    input logic                 rsp_retry_valid,
    input logic                 rsp_retry_ready,
    input logic                 snp_valid,
    input logic                 snp_ready,
    input logic                 dbuf_rd_valid,
    input logic                 dbuf_rd_ready,
    input tid_t                 dbuf_rd_tid,
    input logic                 dbuf_rd_beat,
    input logic                 dbuf_rd_rvalid,
    input logic                 dat_race_push,
    input opcode_e              dat_race_opcode
);

  localparam int OUT_RSP = 0;
  localparam int OUT_SNP = 1;
  localparam int OUT_DAT = 2;
  localparam chan_e OUT_CODE[3] = '{CH_RSP, CH_SNP, CH_DAT};
  localparam logic [2:0] STAGE_DEPTH = 3'd4;

  logic rsp_can;
  logic snp_can;

  assign rsp_can = (rsp_race_valid || rsp_retry_valid) && crd_ok[OUT_RSP];
  assign snp_can = snp_valid && crd_ok[OUT_SNP];

  // ---- Credits -------------------------------------------------------------
  for (genvar k = 0; k < 3; k++) begin : g_crd
    a_crd_spend :
    assert property (@(posedge clk) disable iff (!rst_n) sent[k] |-> (crd_q[k] != '0))
    else $error("egress: channel %0d sent without a credit", OUT_CODE[k]);

    a_crd_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        (crd_q[k] == '1) && crd_rtn_late[OUT_CODE[k]] |-> sent[k])
    else $error("egress: channel %0d credit counter overflow", OUT_CODE[k]);
  end

  a_crd_no_req :
  assert property (@(posedge clk) disable iff (!rst_n) !crd_rtn_late[CH_REQ])
  else $error("egress: credit returned on the request channel");

  a_out_ch_legal :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (out_ch != CH_REQ));

  // ---- Priority ------------------------------------------------------------
  a_one_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) !(rsp_race_ready && rsp_retry_ready));

  a_rsp_first :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_can |-> sent[OUT_RSP])
  else $error("egress: response with a credit not sent");

  a_snp_before_dat :
  assert property (@(posedge clk) disable iff (!rst_n) snp_ready |-> !rsp_can)
  else $error("egress: snoop sent ahead of a response");

  a_dat_last :
  assert property (@(posedge clk) disable iff (!rst_n) sent[OUT_DAT] |-> !rsp_can && !snp_can)
  else $error("egress: data sent ahead of a response or snoop");

  a_race_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_race_ready |-> rsp_race_valid);

  a_retry_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_retry_ready |-> rsp_retry_valid);

  a_snp_ready :
  assert property (@(posedge clk) disable iff (!rst_n) snp_ready |-> snp_valid);

  // ---- Data path -----------------------------------------------------------
  a_race_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) race_pop |-> !race_empty);

  a_stage_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) land_valid |-> !stage_full)
  else $error("egress: staging buffer overflow");

  a_stage_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) sent[OUT_DAT] |-> !stage_empty);

  a_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_q <= STAGE_DEPTH);

  a_read_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      dbuf_rd_rvalid == (ret_valid_q[DBUF_RD_LAT-1] && !ret_atom_q[DBUF_RD_LAT-1]))
  else $error("egress: data buffer read returned out of step");

  // Every message of the race unit's data bus takes two beats from the data buffer
  a_race_two_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_race_push |-> dat_race_opcode inside {OP_COMP_DATA, OP_STASH_DATA})
  else $error("egress: opcode %0h on the two-beat data bus", dat_race_opcode);

  c_stash_data :
  cover property (@(posedge clk) disable iff (!rst_n)
      dat_race_push && dat_race_opcode == OP_STASH_DATA);

  a_read_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      dbuf_rd_valid && !dbuf_rd_ready |=> dbuf_rd_valid && $stable(
      dbuf_rd_tid
  ) && $stable(
      dbuf_rd_beat
  ))
  else $error("egress: data buffer read changed while stalled");

endmodule
