// ============================================================================
// hk_maint_log.sv  Error log, counters and interrupt
// ============================================================================

module hk_maint_log
  import hk_pkg::*;
#(
    parameter int NUM_SRC = 7
) (
    input logic clk,
    input logic rst_n,

    // ---- Reports, in queue priority order -------------------------------------------
    input logic     rpt_valid[NUM_SRC],
    input err_rec_t rpt_rec  [NUM_SRC],

    // ---- Register writes ------------------------------------------------------------
    input logic        status_clear,
    input logic        enable_write,
    input logic        pop,
    input logic        clear,
    input logic [31:0] write_data,

    // ---- Register view ----------------------------------------------------------------
    output logic [NUM_ERR_CLASSES-1:0] status,
    output logic [NUM_ERR_CLASSES-1:0] enable,
    output logic [               31:0] queue_info,
    output logic [               31:0] head_words[              4],
    output logic [      ERR_CNT_W-1:0] count     [NUM_ERR_CLASSES],
    output logic                       irq
);

  localparam int REC_W = $bits(err_rec_t);
  localparam int DEPTH_W = $clog2(ERR_LOG_DEPTH + 1);
  localparam int SRC_CNT_W = $clog2(NUM_SRC + 2);
  localparam logic [ERR_CNT_W-1:0] COUNT_MAX = '1;
  localparam int CLEAR_OVERFLOW_BIT = 16;

  typedef logic [DEPTH_W-1:0] depth_t;
  typedef logic [SRC_CNT_W-1:0] src_cnt_t;

  // ---- Holding registers ---------------------------------------------------------------
  logic     [NUM_SRC-1:0] hold_v;
  err_rec_t               hold_rec    [NUM_SRC];
  logic     [NUM_SRC-1:0] drain_sel;
  logic                   drain_any;
  err_rec_t               drain_rec;
  logic                   queue_full;
  logic                   queue_empty;
  logic                   push;
  logic                   do_pop;
  depth_t                 depth;
  src_cnt_t               drops;

  // The first occupied register drains in each cycle.
  always_comb begin
    drain_sel = '0;
    drain_rec = '0;
    for (int s = NUM_SRC - 1; s >= 0; s--) begin
      if (hold_v[s]) begin
        drain_sel = NUM_SRC'(1) << s;
        drain_rec = hold_rec[s];
      end
    end
  end

  assign drain_any = hold_v != '0;
  assign push      = drain_any && !queue_full;
  assign do_pop    = pop && !queue_empty;

  always_comb begin
    drops = src_cnt_t'(drain_any && queue_full);
    for (int s = 0; s < NUM_SRC; s++) begin
      if (rpt_valid[s] && hold_v[s] && !drain_sel[s]) drops = drops + src_cnt_t'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_v <= '0;
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if (rpt_valid[s] && (!hold_v[s] || drain_sel[s])) hold_v[s] <= 1'b1;
        else if (drain_sel[s]) hold_v[s] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SRC; s++) begin
      if (rpt_valid[s] && (!hold_v[s] || drain_sel[s])) hold_rec[s] <= rpt_rec[s];
    end
  end

  // ---- Record queue ---------------------------------------------------------------------
  logic     [REC_W-1:0] head_bits;
  err_rec_t             head;

  hk_fifo #(
      .WIDTH(REC_W),
      .DEPTH(ERR_LOG_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(REC_W'(drain_rec)),
      .pop      (do_pop),
      .head     (head_bits),
      .empty    (queue_empty),
      .full     (queue_full)
  );

  assign head = queue_empty ? '0 : err_rec_t'(head_bits);

  always_ff @(posedge clk) begin
    if (!rst_n) depth <= '0;
    else depth <= depth + depth_t'(push) - depth_t'(do_pop);
  end

  // ---- Overflow count ---------------------------------------------------------------------
  logic [ERR_CNT_W-1:0] overflow;
  logic [  ERR_CNT_W:0] overflow_sum;

  assign overflow_sum = {1'b0, overflow} + (ERR_CNT_W + 1)'(drops);

  always_ff @(posedge clk) begin
    if (!rst_n) overflow <= '0;
    else if (clear && write_data[CLEAR_OVERFLOW_BIT]) overflow <= '0;
    else if (overflow_sum[ERR_CNT_W]) overflow <= COUNT_MAX;
    else overflow <= overflow_sum[ERR_CNT_W-1:0];
  end

  // ---- Class counters and status ----------------------------------------------------------
  // A report raises its class at arrival, whether or not it is queued. A set
  // and a clear of one bit in the same cycle leave it set.
  logic     [NUM_ERR_CLASSES-1:0] arrive;
  src_cnt_t                       arrive_count[NUM_ERR_CLASSES];

  always_comb begin
    for (int c = 0; c < NUM_ERR_CLASSES; c++) begin
      arrive_count[c] = '0;
      for (int s = 0; s < NUM_SRC; s++) begin
        if (rpt_valid[s] && int'(rpt_rec[s].cls) == c) arrive_count[c] = arrive_count[c] + 1'b1;
      end
      arrive[c] = arrive_count[c] != '0;
    end
  end

  for (genvar c = 0; c < NUM_ERR_CLASSES; c++) begin : g_class
    logic [ERR_CNT_W:0] sum;

    assign sum = {1'b0, count[c]} + (ERR_CNT_W + 1)'(arrive_count[c]);

    always_ff @(posedge clk) begin
      if (!rst_n) count[c] <= '0;
      else if (clear && write_data[c]) count[c] <= '0;
      else if (sum[ERR_CNT_W]) count[c] <= COUNT_MAX;
      else count[c] <= sum[ERR_CNT_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status <= '0;
      enable <= '0;
      irq    <= 1'b0;
    end else begin
      status <= (status & ~(status_clear ? write_data[NUM_ERR_CLASSES-1:0] : '0)) | arrive;
      if (enable_write) enable <= write_data[NUM_ERR_CLASSES-1:0];
      irq <= (status & enable) != '0;
    end
  end

  // ---- Register words -----------------------------------------------------------------------
  assign queue_info = {overflow, 12'd0, 4'(depth)};

  always_comb begin
    head_words[0]        = '0;
    head_words[0][31]    = !queue_empty;
    head_words[0][30]    = head.src_valid;
    head_words[0][29]    = head.loc_valid;
    head_words[0][26:16] = head.set;
    head_words[0][11:8]  = head.way;
    head_words[0][6:4]   = head.detail;
    head_words[0][2:0]   = head.cls;
    head_words[1]        = {head.line[31-LINE_OFS_W:0], {LINE_OFS_W{1'b0}}};
    head_words[2]        = 32'(head.line[LINE_W-1:32-LINE_OFS_W]);
    head_words[3]        = {8'd0, head.src, 8'd0, head.syndrome};
  end

endmodule
