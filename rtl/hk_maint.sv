// ============================================================================
// hk_maint.sv  Maintenance unit: registers, error log, walks and scrub
// ============================================================================

module hk_maint
  import hk_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input slice_t slice_id,

    // ---- APB ---------------------------------------------------------------------
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq,

    // ---- Units -------------------------------------------------------------------
    hk_maint_if.maint walk,
    hk_stash_if.maint stash,
    hk_qos_if.maint   qos,
    hk_drain_if.dst   drain,
    hk_err_if.dst     err_corr,
    hk_err_if.dst     err_fence,
    hk_err_if.dst     err_mem,
    hk_err_if.dst     err_in,
    hk_err_if.dst     err_owner,
    hk_err_if.dst     err_stray,
    hk_err_if.dst     err_credit
);

  localparam int NUM_SRC = 8;
  localparam int RETRY_CNT_W = 16;

  // ---- Register port -----------------------------------------------------------
  logic                           scrub_enable;
  logic     [               23:0] scrub_interval;
  addr_t                          walk_start;
  addr_t                          walk_end;
  logic                           walk_cmd;
  logic                           walk_range;
  logic                           walk_sweep;
  logic                           walk_clear;
  logic                           flush_done;
  logic                           err_status_clear;
  logic                           err_enable_write;
  logic                           err_pop;
  logic                           err_clear;
  logic                           stash_clear;
  logic     [               31:0] write_data;
  logic     [               31:0] scrub_status;
  logic     [               31:0] walk_status;
  logic     [               31:0] walk_progress;
  logic     [               31:0] walk_recalls;
  logic     [               31:0] fence_seq_word;
  logic     [NUM_ERR_CLASSES-1:0] err_status;
  logic     [NUM_ERR_CLASSES-1:0] err_enable;
  logic     [               31:0] err_queue;
  logic     [               31:0] err_head         [              4];
  logic     [      ERR_CNT_W-1:0] err_count        [NUM_ERR_CLASSES];
  logic     [    STASH_CNT_W-1:0] stash_accepted;
  logic     [    STASH_CNT_W-1:0] stash_declined;
  logic     [    STASH_CNT_W-1:0] stash_dropped;
  qos_map_t                       qos_map;
  trk_cnt_t                       qos_reserve      [        NUM_CLS];
  trk_cnt_t                       qos_limit        [        NUM_CLS];
  qos_t                           mem_qos;
  trk_cnt_t                       qos_held         [        NUM_CLS];
  logic     [    RETRY_CNT_W-1:0] qos_retry        [        NUM_CLS];
  logic                           qos_retry_clear;

  hk_maint_apb #(
      .RETRY_CNT_W(RETRY_CNT_W)
  ) u_apb (
      .clk             (clk),
      .rst_n           (rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .scrub_enable    (scrub_enable),
      .scrub_interval  (scrub_interval),
      .walk_start      (walk_start),
      .walk_end        (walk_end),
      .stash_enable    (stash.enable),
      .qos_map         (qos_map),
      .qos_reserve     (qos_reserve),
      .qos_limit       (qos_limit),
      .mem_qos         (mem_qos),
      .walk_cmd        (walk_cmd),
      .walk_range      (walk_range),
      .walk_sweep      (walk_sweep),
      .walk_clear      (walk_clear),
      .flush_done      (flush_done),
      .err_status_clear(err_status_clear),
      .err_enable_write(err_enable_write),
      .err_pop         (err_pop),
      .err_clear       (err_clear),
      .stash_clear     (stash_clear),
      .qos_retry_clear (qos_retry_clear),
      .write_data      (write_data),
      .scrub_status    (scrub_status),
      .walk_status     (walk_status),
      .walk_progress   (walk_progress),
      .walk_recalls    (walk_recalls),
      .fence_seq       (fence_seq_word),
      .err_status      (err_status),
      .err_enable      (err_enable),
      .err_queue       (err_queue),
      .err_head        (err_head),
      .err_count       (err_count),
      .stash_accepted  (stash_accepted),
      .stash_declined  (stash_declined),
      .stash_dropped   (stash_dropped),
      .qos_held        (qos_held),
      .qos_retry       (qos_retry)
  );

  // ---- Fence sequence ------------------------------------------------------------
  fence_seq_t fence_current;
  fence_seq_t fence_flushed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_current <= '0;
      fence_flushed <= '0;
    end else if (flush_done) begin
      fence_current <= fence_current + fence_seq_t'(1);
      fence_flushed <= fence_current;
    end
  end

  assign fence_seq_word = {fence_flushed, fence_current};
  assign walk.seq       = fence_current;

  // ---- Walk sequencer ------------------------------------------------------------
  logic     walk_valid;
  lk_op_t   walk_op;
  logic     walk_take;
  logic     fence_report;
  err_rec_t fence_rec;

  hk_maint_walk u_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .slice_id     (slice_id),
      .cmd          (walk_cmd),
      .cmd_range    (walk_range && !walk_sweep),
      .cmd_clear    (walk_clear),
      .start_addr   (walk_start),
      .end_addr     (walk_end),
      .pass_valid   (walk_valid),
      .pass_op      (walk_op),
      .pass_take    (walk_take),
      .range_lo     (walk.range_lo),
      .range_hi     (walk.range_hi),
      .res_valid    (walk.res_valid),
      .res          (walk.res),
      .res_way      (walk.res_way),
      .res_tid      (walk.res_tid),
      .fence_left   (walk.fence_left),
      .fence_way    (walk.fence_way),
      .fence_cleared(walk.fence_cleared),
      .rel_valid    (walk.rel_valid),
      .rel_tid      (walk.rel_tid),
      .wb_pending   (drain.pending),
      .wb_retire    (drain.retire),
      .status       (walk_status),
      .progress     (walk_progress),
      .recalls      (walk_recalls),
      .fence_report (fence_report),
      .fence_rec    (fence_rec)
  );

  // ---- Scrub ---------------------------------------------------------------------
  logic   scrub_valid;
  lk_op_t scrub_op;
  logic   scrub_take;

  hk_maint_scrub u_scrub (
      .clk       (clk),
      .rst_n     (rst_n),
      .slice_id  (slice_id),
      .enable    (scrub_enable),
      .interval  (scrub_interval),
      .pass_valid(scrub_valid),
      .pass_op   (scrub_op),
      .pass_take (scrub_take),
      .status    (scrub_status)
  );

  // ---- Pass source ---------------------------------------------------------------
  // The source offers one pass until it takes its slot, then the other kind
  // if that one is ready. Each kind keeps its own slot wait, so a walk pass
  // keeps its wait and priority while a scrub pass takes its turn.
  typedef logic [$clog2(MAINT_SLOT_WAIT+1)-1:0] slot_wait_t;

  logic       scrub_turn;
  logic       pick_scrub;
  slot_wait_t walk_wait;
  slot_wait_t scrub_wait;
  logic       walk_urgent;
  logic       scrub_urgent;

  assign walk_urgent  = walk_wait == slot_wait_t'(MAINT_SLOT_WAIT);
  assign scrub_urgent = scrub_wait == slot_wait_t'(MAINT_SLOT_WAIT);
  assign pick_scrub   = scrub_valid && (!walk_valid || scrub_turn);
  assign walk.valid   = walk_valid || scrub_valid;
  assign walk.op      = pick_scrub ? scrub_op : walk_op;
  assign walk.urgent  = pick_scrub ? scrub_urgent : walk_urgent;
  assign walk_take    = walk.take && !pick_scrub;
  assign scrub_take   = walk.take && pick_scrub;

  always_ff @(posedge clk) begin
    if (!rst_n) scrub_turn <= 1'b0;
    else if (walk.take) scrub_turn <= !pick_scrub;
    else if (walk_valid != scrub_valid) scrub_turn <= scrub_valid;
  end

  // Slot waits count from the end of the filter initialization
  always_ff @(posedge clk) begin
    if (!rst_n || !walk_valid || walk_take) walk_wait <= '0;
    else if (walk.init_done && !walk_urgent) walk_wait <= walk_wait + slot_wait_t'(1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !scrub_valid || scrub_take) scrub_wait <= '0;
    else if (walk.init_done && !scrub_urgent) scrub_wait <= scrub_wait + slot_wait_t'(1);
  end

  // ---- Stash counts --------------------------------------------------------------
  // A clear wins over an outcome of the same cycle. Dropped can take one
  // request from each of the I/O unit and the race unit in one cycle.
  localparam logic [STASH_CNT_W-1:0] STASH_CNT_MAX = '1;

  logic [STASH_CNT_W:0] accepted_sum;
  logic [STASH_CNT_W:0] declined_sum;
  logic [STASH_CNT_W:0] dropped_sum;

  assign accepted_sum = {1'b0, stash_accepted} + (STASH_CNT_W + 1)'(stash.acc);
  assign declined_sum = {1'b0, stash_declined} + (STASH_CNT_W + 1)'(stash.dec);
  assign dropped_sum  = {1'b0, stash_dropped} + (STASH_CNT_W + 1)'(stash.drop_io)
      + (STASH_CNT_W + 1)'(stash.drop);

  always_ff @(posedge clk) begin
    if (!rst_n || stash_clear) begin
      stash_accepted <= '0;
      stash_declined <= '0;
      stash_dropped  <= '0;
    end else begin
      stash_accepted <= accepted_sum[STASH_CNT_W] ? STASH_CNT_MAX : accepted_sum[STASH_CNT_W-1:0];
      stash_declined <= declined_sum[STASH_CNT_W] ? STASH_CNT_MAX : declined_sum[STASH_CNT_W-1:0];
      stash_dropped  <= dropped_sum[STASH_CNT_W] ? STASH_CNT_MAX : dropped_sum[STASH_CNT_W-1:0];
    end
  end

  // ---- QoS partition --------------------------------------------------------------
  // The registers drive the partition directly, so a write is seen at the
  // interface in the cycle after the edge that ends its access.
  logic retry_valid;
  cls_t retry_cls;

  assign qos.map     = qos_map;
  assign qos.mem_qos = mem_qos;
  assign retry_valid = qos.retry_valid;
  assign retry_cls   = qos.retry_cls;

  for (genvar c = 0; c < NUM_CLS; c++) begin : g_qos
    assign qos.reserve[c] = qos_reserve[c];
    assign qos.limit[c]   = qos_limit[c];
    assign qos_held[c]    = qos.held[c];
  end

  // ---- Retry counts ---------------------------------------------------------------
  // One Retry at most in a cycle. A clear wins over a Retry of the same cycle.
  localparam logic [RETRY_CNT_W-1:0] RETRY_CNT_MAX = '1;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLS; c++) begin
      if (!rst_n || qos_retry_clear) begin
        qos_retry[c] <= '0;
      end else if (retry_valid && retry_cls == cls_t'(c) && qos_retry[c] != RETRY_CNT_MAX) begin
        qos_retry[c] <= qos_retry[c] + RETRY_CNT_W'(1);
      end
    end
  end

  // ---- Error log -----------------------------------------------------------------
  logic     rpt_valid[NUM_SRC];
  err_rec_t rpt_rec  [NUM_SRC];

  assign rpt_valid[0] = err_corr.valid;
  assign rpt_rec[0]   = err_corr.rec;
  assign rpt_valid[1] = err_fence.valid;
  assign rpt_rec[1]   = err_fence.rec;
  assign rpt_valid[2] = err_mem.valid;
  assign rpt_rec[2]   = err_mem.rec;
  assign rpt_valid[3] = err_in.valid;
  assign rpt_rec[3]   = err_in.rec;
  assign rpt_valid[4] = err_owner.valid;
  assign rpt_rec[4]   = err_owner.rec;
  assign rpt_valid[5] = err_stray.valid;
  assign rpt_rec[5]   = err_stray.rec;
  assign rpt_valid[6] = fence_report;
  assign rpt_rec[6]   = fence_rec;
  assign rpt_valid[7] = err_credit.valid;
  assign rpt_rec[7]   = err_credit.rec;

  hk_maint_log #(
      .NUM_SRC(NUM_SRC)
  ) u_log (
      .clk         (clk),
      .rst_n       (rst_n),
      .rpt_valid   (rpt_valid),
      .rpt_rec     (rpt_rec),
      .status_clear(err_status_clear),
      .enable_write(err_enable_write),
      .pop         (err_pop),
      .clear       (err_clear),
      .write_data  (write_data),
      .status      (err_status),
      .enable      (err_enable),
      .queue_info  (err_queue),
      .head_words  (err_head),
      .count       (err_count),
      .irq         (irq)
  );

endmodule
