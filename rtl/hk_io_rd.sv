// ============================================================================
// hk_io_rd.sv  I/O read data return on R
// ============================================================================

module hk_io_rd
  import hk_pkg::*;
#(
    parameter int IO_ID_W = 8
) (
    input logic clk,
    input logic rst_n,

    // ---- Slots ready to return ------------------------------------------------
    input  io_mask_t                ready,
    input  io_burst_t               slot_burst [IO_SLOTS],
    input  tid_t                    slot_tid   [IO_SLOTS],
    input  logic      [IO_ID_W-1:0] slot_id    [IO_SLOTS],
    input  io_mask_t                slot_err,
    output logic                    start_valid,
    output io_slot_t                start_slot,
    output logic                    done_valid,
    output io_slot_t                done_slot,

    // ---- Data buffer ----------------------------------------------------------
    output logic  rd_valid,
    output tid_t  rd_tid,
    output logic  rd_beat,
    input  logic  rd_ready,
    input  beat_t rd_data,
    input  logic  rd_poison,

    // ---- AXI read data ------------------------------------------------------------
    output logic                rvalid,
    input  logic                rready,
    output logic  [IO_ID_W-1:0] rid,
    output beat_t               rdata,
    output logic  [        1:0] rresp,
    output logic                rlast
);

  localparam int OUT_DEPTH = 4;
  localparam int OUT_W = 2;

  typedef logic [OUT_W:0] out_cnt_t;

  // ---- Pick -------------------------------------------------------------------
  // Bursts leave whole, one after another. The next burst is picked in the
  // cycle the current one issues its last beat.
  io_mask_t                grant;
  io_slot_t                pick;
  logic                    pick_any;
  logic                    load;
  logic                    act;
  io_slot_t                act_slot;
  io_burst_t               act_burst;
  tid_t                    act_tid;
  logic      [IO_ID_W-1:0] act_id;
  logic                    act_err;
  logic      [        7:0] beat_cnt;
  line_ofs_t               cur_ofs;
  logic                    act_last;
  logic                    issue;
  logic                    room;
  out_cnt_t                out_count;
  out_cnt_t                flight;

  /* verilator lint_off UNUSEDSIGNAL */
  io_mask_t                grant_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  hk_race_pick #(
      .WIDTH(IO_SLOTS),
      .IDX_W(IO_SLOT_W)
  ) u_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(ready),
      .take   (load),
      .grant  (grant),
      .index  (pick),
      .any    (pick_any)
  );

  assign grant_unused = grant;
  assign act_last     = beat_cnt == act_burst.len;
  assign room         = (out_count + flight) < out_cnt_t'(OUT_DEPTH);
  assign rd_valid     = act && room && !act_err;
  assign rd_tid       = act_tid;
  assign rd_beat      = cur_ofs[LINE_OFS_W-1];
  assign issue        = act && room && (act_err || rd_ready);
  assign load         = pick_any && (!act || (issue && act_last));
  assign start_valid  = load;
  assign start_slot   = pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act      <= 1'b0;
      beat_cnt <= '0;
    end else if (load) begin
      act      <= 1'b1;
      beat_cnt <= '0;
    end else if (issue) begin
      act      <= !act_last;
      beat_cnt <= beat_cnt + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      act_slot  <= pick;
      act_burst <= slot_burst[pick];
      act_tid   <= slot_tid[pick];
      act_id    <= slot_id[pick];
      act_err   <= slot_err[pick];
      cur_ofs   <= slot_burst[pick].ofs;
    end else if (issue) begin
      cur_ofs <= io_next_ofs(act_burst, cur_ofs);
    end
  end

  // ---- Read pipeline --------------------------------------------------------------
  // Beats of a refused burst pass through without a read, so every beat keeps
  // its place behind the ones before it.
  logic                   p1_valid;
  logic                   p2_valid;
  logic                   p1_read;
  logic                   p2_read;
  logic                   p1_last;
  logic                   p2_last;
  io_slot_t               p1_slot;
  io_slot_t               p2_slot;
  logic     [IO_ID_W-1:0] p1_id;
  logic     [IO_ID_W-1:0] p2_id;

  assign flight = out_cnt_t'(p1_valid) + out_cnt_t'(p2_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
    end else begin
      p1_valid <= issue;
      p2_valid <= p1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      p1_read <= !act_err;
      p1_last <= act_last;
      p1_slot <= act_slot;
      p1_id   <= act_id;
    end
    if (p1_valid) begin
      p2_read <= p1_read;
      p2_last <= p1_last;
      p2_slot <= p1_slot;
      p2_id   <= p1_id;
    end
  end

  // ---- Output queue -----------------------------------------------------------------
  beat_t                  out_data[OUT_DEPTH];
  logic     [IO_ID_W-1:0] out_id  [OUT_DEPTH];
  logic                   out_err [OUT_DEPTH];
  logic                   out_last[OUT_DEPTH];
  io_slot_t               out_slot[OUT_DEPTH];
  logic     [  OUT_W-1:0] out_wr;
  logic     [  OUT_W-1:0] out_rd;
  logic                   out_pop;

  assign out_pop = rvalid && rready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_wr    <= '0;
      out_rd    <= '0;
      out_count <= '0;
    end else begin
      if (p2_valid) out_wr <= out_wr + 1'b1;
      if (out_pop) out_rd <= out_rd + 1'b1;
      out_count <= out_count + out_cnt_t'(p2_valid) - out_cnt_t'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid) begin
      out_data[out_wr] <= p2_read ? rd_data : '0;
      out_err[out_wr]  <= !p2_read || rd_poison;
      out_id[out_wr]   <= p2_id;
      out_slot[out_wr] <= p2_slot;
    end
  end

  // RLAST is cleared in reset, so it is known before the first beat is queued
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < OUT_DEPTH; i++) out_last[i] <= 1'b0;
    end else if (p2_valid) begin
      out_last[out_wr] <= p2_last;
    end
  end

  assign rvalid     = out_count != '0;
  assign rid        = out_id[out_rd];
  assign rdata      = out_data[out_rd];
  assign rresp      = out_err[out_rd] ? AXI_SLVERR : AXI_OKAY;
  assign rlast      = out_last[out_rd];
  assign done_valid = out_pop && out_last[out_rd];
  assign done_slot  = out_slot[out_rd];

endmodule
