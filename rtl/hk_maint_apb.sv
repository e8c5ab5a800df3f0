// ============================================================================
// hk_maint_apb.sv  Maintenance APB slave and register decode
// ============================================================================

module hk_maint_apb
  import hk_pkg::*;
#(
    parameter int RETRY_CNT_W = 16
) (
    input logic clk,
    input logic rst_n,

    // ---- APB ----------------------------------------------------------------
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    // ---- Configuration registers ----------------------------------------------
    output logic         scrub_enable,
    output logic  [23:0] scrub_interval,
    output addr_t        walk_start,
    output addr_t        walk_end,
    output logic         stash_enable,

    // ---- QoS partition registers ----------------------------------------------
    output qos_map_t qos_map,
    output trk_cnt_t qos_reserve[NUM_CLS],
    output trk_cnt_t qos_limit  [NUM_CLS],
    output qos_t     mem_qos,

    // ---- Write strobes --------------------------------------------------------
    output logic        walk_cmd,
    output logic        walk_range,
    output logic        walk_sweep,
    output logic        walk_clear,
    output logic        flush_done,
    output logic        err_status_clear,
    output logic        err_enable_write,
    output logic        err_pop,
    output logic        err_clear,
    output logic        stash_clear,
    output logic        qos_retry_clear,
    output logic [31:0] write_data,

    // ---- Read values ----------------------------------------------------------
    input logic     [               31:0] scrub_status,
    input logic     [               31:0] walk_status,
    input logic     [               31:0] walk_progress,
    input logic     [               31:0] walk_recalls,
    input logic     [               31:0] fence_seq,
    input logic     [NUM_ERR_CLASSES-1:0] err_status,
    input logic     [NUM_ERR_CLASSES-1:0] err_enable,
    input logic     [               31:0] err_queue,
    input logic     [               31:0] err_head      [              4],
    input logic     [      ERR_CNT_W-1:0] err_count     [NUM_ERR_CLASSES],
    input logic     [    STASH_CNT_W-1:0] stash_accepted,
    input logic     [    STASH_CNT_W-1:0] stash_declined,
    input logic     [    STASH_CNT_W-1:0] stash_dropped,
    input trk_cnt_t                       qos_held      [        NUM_CLS],
    input logic     [    RETRY_CNT_W-1:0] qos_retry     [        NUM_CLS]
);

  // ---- Register addresses -----------------------------------------------------
  localparam int WORD_ADDR_W = 10;

  typedef logic [WORD_ADDR_W-1:0] word_addr_t;

  localparam word_addr_t A_ID = word_addr_t'('h000 >> 2);
  localparam word_addr_t A_CONFIG = word_addr_t'('h004 >> 2);
  localparam word_addr_t A_SCRUB_CTRL = word_addr_t'('h010 >> 2);
  localparam word_addr_t A_SCRUB_INTERVAL = word_addr_t'('h014 >> 2);
  localparam word_addr_t A_SCRUB_STATUS = word_addr_t'('h018 >> 2);
  localparam word_addr_t A_WALK_START_LO = word_addr_t'('h020 >> 2);
  localparam word_addr_t A_WALK_START_HI = word_addr_t'('h024 >> 2);
  localparam word_addr_t A_WALK_END_LO = word_addr_t'('h028 >> 2);
  localparam word_addr_t A_WALK_END_HI = word_addr_t'('h02C >> 2);
  localparam word_addr_t A_WALK_CMD = word_addr_t'('h030 >> 2);
  localparam word_addr_t A_WALK_STATUS = word_addr_t'('h034 >> 2);
  localparam word_addr_t A_WALK_PROGRESS = word_addr_t'('h038 >> 2);
  localparam word_addr_t A_WALK_RECALLS = word_addr_t'('h03C >> 2);
  localparam word_addr_t A_FENCE_SEQ = word_addr_t'('h040 >> 2);
  localparam word_addr_t A_FLUSH_DONE = word_addr_t'('h044 >> 2);
  localparam word_addr_t A_STASH_CTRL = word_addr_t'('h050 >> 2);
  localparam word_addr_t A_STASH_ACCEPTED = word_addr_t'('h054 >> 2);
  localparam word_addr_t A_STASH_DECLINED = word_addr_t'('h058 >> 2);
  localparam word_addr_t A_STASH_DROPPED = word_addr_t'('h05C >> 2);
  localparam word_addr_t A_ERR_STATUS = word_addr_t'('h080 >> 2);
  localparam word_addr_t A_ERR_ENABLE = word_addr_t'('h084 >> 2);
  localparam word_addr_t A_ERR_QUEUE = word_addr_t'('h088 >> 2);
  localparam word_addr_t A_ERR_POP = word_addr_t'('h08C >> 2);
  localparam word_addr_t A_ERR_CLEAR = word_addr_t'('h090 >> 2);
  localparam word_addr_t A_ERR_HEAD = word_addr_t'('h0A0 >> 2);
  localparam word_addr_t A_ERR_COUNT = word_addr_t'('h0C0 >> 2);
  localparam word_addr_t A_QOS_MAP = word_addr_t'('h100 >> 2);
  localparam word_addr_t A_QOS_PART = word_addr_t'('h110 >> 2);
  localparam word_addr_t A_QOS_HELD = word_addr_t'('h120 >> 2);
  localparam word_addr_t A_QOS_CTRL = word_addr_t'('h124 >> 2);
  localparam word_addr_t A_QOS_RETRY = word_addr_t'('h130 >> 2);

  // ---- Identification -------------------------------------------------------------
  localparam logic [15:0] ID_MAGIC = 16'h484E;
  localparam logic [7:0] ID_VERSION = 8'h03;
  localparam logic [31:0] ID_VALUE = {ID_MAGIC, ID_VERSION, 7'd0, LP64};
  localparam logic [31:0] CONFIG_VALUE = {
    4'(ERR_LOG_DEPTH), 4'(NUM_RECALL_TRK), 8'(NUM_TRK), 4'(SET_W), 4'(WAYS), 8'(NUM_AGENTS)
  };

  localparam int ADDR_HI_W = ADDR_W - 32;

  // ---- QoS fields ---------------------------------------------------------------------
  localparam int PART_FIELD_W = 6;
  localparam int LIMIT_LSB = 16;
  localparam int RESERVE_LSB = 0;
  localparam int HELD_STRIDE = 8;
  localparam int MEM_QOS_LSB = 0;
  localparam int RETRY_CLEAR_BIT = 8;
  localparam int PART_SUM_W = PART_FIELD_W + CLS_W;

  typedef logic [PART_FIELD_W-1:0] part_field_t;
  typedef logic [PART_SUM_W-1:0] part_sum_t;

  // ---- Decode -----------------------------------------------------------------------
  typedef enum logic [2:0] {
    ACC_NONE = 3'd0,
    ACC_RO   = 3'd1,
    ACC_RW   = 3'd2,
    ACC_WO   = 3'd3,
    ACC_W1C  = 3'd4
  } access_e;

  word_addr_t word;
  access_e    access;
  logic       aligned;
  logic       access_phase;
  logic       write_now;
  logic       write_error;
  logic       read_error;
  logic       part_error;

  assign word         = paddr[11:2];
  assign aligned      = paddr[1:0] == 2'b00;
  assign access_phase = psel && penable;

  // ---- Partition write check ----------------------------------------------------------
  // The reserves are read in the first access cycle. No other write can land
  // before the access ends, so they are the ones the new reserve joins.
  logic        [NUM_CLS-1:0] part_sel;
  logic                      part_hit;
  part_field_t               new_limit;
  part_field_t               new_reserve;
  part_sum_t                 reserve_sum;

  for (genvar c = 0; c < NUM_CLS; c++) begin : g_part_sel
    assign part_sel[c] = word == A_QOS_PART + word_addr_t'(c);
  end

  assign part_hit    = aligned && part_sel != '0;
  assign new_limit   = pwdata[LIMIT_LSB+:PART_FIELD_W];
  assign new_reserve = pwdata[RESERVE_LSB+:PART_FIELD_W];

  always_comb begin
    reserve_sum = part_sum_t'(new_reserve);
    for (int c = 0; c < NUM_CLS; c++) begin
      if (!part_sel[c]) reserve_sum = reserve_sum + part_sum_t'(qos_reserve[c]);
    end
  end

  assign part_error = new_limit == '0 || new_reserve > new_limit
      || new_limit > part_field_t'(NUM_GEN_TRK) || reserve_sum > part_sum_t'(RESERVE_SUM_MAX);

  always_comb begin
    access = ACC_NONE;
    if (aligned) begin
      unique case (word)
        A_ID, A_CONFIG, A_SCRUB_STATUS, A_WALK_STATUS, A_WALK_PROGRESS, A_WALK_RECALLS,
        A_FENCE_SEQ, A_ERR_QUEUE, A_STASH_ACCEPTED, A_STASH_DECLINED, A_STASH_DROPPED,
        A_QOS_HELD:
        access = ACC_RO;
        A_SCRUB_CTRL, A_SCRUB_INTERVAL, A_WALK_START_LO, A_WALK_START_HI, A_WALK_END_LO,
        A_WALK_END_HI, A_ERR_ENABLE, A_STASH_CTRL, A_QOS_MAP, A_QOS_CTRL:
        access = ACC_RW;
        A_WALK_CMD, A_FLUSH_DONE, A_ERR_POP, A_ERR_CLEAR: access = ACC_WO;
        A_ERR_STATUS: access = ACC_W1C;
        default: begin
          if (word >= A_ERR_HEAD && word < A_ERR_HEAD + word_addr_t'(4)) access = ACC_RO;
          if (word >= A_ERR_COUNT && word < A_ERR_COUNT + word_addr_t'(NUM_ERR_CLASSES))
            access = ACC_RO;
          if (part_hit) access = ACC_RW;
          if (word >= A_QOS_RETRY && word < A_QOS_RETRY + word_addr_t'(NUM_CLS)) access = ACC_RO;
        end
      endcase
    end
  end

  // A walk command is refused while a walk runs or when it names both walks
  assign write_error = (access == ACC_NONE) || (access == ACC_RO)
      || ((word == A_WALK_CMD) && ((pwdata[0] && pwdata[1]) || walk_status[0]))
      || (part_hit && part_error);
  assign read_error = access == ACC_NONE;

  // ---- Response -------------------------------------------------------------------------
  // Every access takes one wait state. The response is decided in the first
  // access cycle and registered, so PREADY and PSLVERR depend on no bus input
  // of their own cycle, and a write takes effect as it completes.
  logic response_q;
  logic error_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_q <= 1'b0;
      error_q    <= 1'b0;
    end else begin
      response_q <= access_phase && !response_q;
      error_q    <= access_phase && !response_q && (pwrite ? write_error : read_error);
    end
  end

  assign write_now        = rst_n && access_phase && pwrite && response_q && !error_q;

  // ---- Strobes ------------------------------------------------------------------------
  assign walk_cmd         = write_now && word == A_WALK_CMD && (pwdata[0] || pwdata[1]);
  assign walk_range       = pwdata[0];
  assign walk_sweep       = pwdata[1];
  assign walk_clear       = pwdata[2];
  assign flush_done       = write_now && word == A_FLUSH_DONE;
  assign err_status_clear = write_now && word == A_ERR_STATUS;
  assign err_enable_write = write_now && word == A_ERR_ENABLE;
  assign err_pop          = write_now && word == A_ERR_POP;
  assign err_clear        = write_now && word == A_ERR_CLEAR;
  assign stash_clear      = write_now && word == A_STASH_CTRL && pwdata[1];
  assign qos_retry_clear  = write_now && word == A_QOS_CTRL && pwdata[RETRY_CLEAR_BIT];
  assign write_data       = pwdata;

  // ---- Configuration registers ----------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_enable   <= 1'b0;
      scrub_interval <= 24'h010000;
      walk_start     <= '0;
      walk_end       <= '0;
      stash_enable   <= 1'b0;
      qos_map        <= '0;
      mem_qos        <= '0;
    end else if (write_now) begin
      unique case (word)
        A_SCRUB_CTRL:     scrub_enable <= pwdata[0];
        A_SCRUB_INTERVAL: scrub_interval <= pwdata[23:0];
        A_WALK_START_LO:  walk_start[31:LINE_OFS_W] <= pwdata[31:LINE_OFS_W];
        A_WALK_START_HI:  walk_start[ADDR_W-1:32] <= pwdata[ADDR_HI_W-1:0];
        A_WALK_END_LO:    walk_end[31:LINE_OFS_W] <= pwdata[31:LINE_OFS_W];
        A_WALK_END_HI:    walk_end[ADDR_W-1:32] <= pwdata[ADDR_HI_W-1:0];
        A_STASH_CTRL:     stash_enable <= pwdata[0];
        A_QOS_MAP:        qos_map <= qos_map_t'(pwdata);
        A_QOS_CTRL:       mem_qos <= pwdata[MEM_QOS_LSB+:QOS_W];
        default:          ;
      endcase
    end
  end

  // Out of reset every class may take every general tracker
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLS; c++) begin
      if (!rst_n) begin
        qos_reserve[c] <= '0;
        qos_limit[c]   <= trk_cnt_t'(NUM_GEN_TRK);
      end else if (write_now && part_sel[c]) begin
        qos_reserve[c] <= trk_cnt_t'(new_reserve);
        qos_limit[c]   <= trk_cnt_t'(new_limit);
      end
    end
  end

  // ---- Read data --------------------------------------------------------------------------
  // The value is taken in the first access cycle and returned in the second
  logic [31:0] read_value;
  logic [31:0] read_data_q;

  always_comb begin
    read_value = '0;
    unique case (word)
      A_ID:             read_value = ID_VALUE;
      A_CONFIG:         read_value = CONFIG_VALUE;
      A_SCRUB_CTRL:     read_value = {31'd0, scrub_enable};
      A_SCRUB_INTERVAL: read_value = {8'd0, scrub_interval};
      A_SCRUB_STATUS:   read_value = scrub_status;
      A_WALK_START_LO:  read_value = {walk_start[31:LINE_OFS_W], {LINE_OFS_W{1'b0}}};
      A_WALK_START_HI:  read_value = {{(32 - ADDR_HI_W) {1'b0}}, walk_start[ADDR_W-1:32]};
      A_WALK_END_LO:    read_value = {walk_end[31:LINE_OFS_W], {LINE_OFS_W{1'b0}}};
      A_WALK_END_HI:    read_value = {{(32 - ADDR_HI_W) {1'b0}}, walk_end[ADDR_W-1:32]};
      A_WALK_STATUS:    read_value = walk_status;
      A_WALK_PROGRESS:  read_value = walk_progress;
      A_WALK_RECALLS:   read_value = walk_recalls;
      A_FENCE_SEQ:      read_value = fence_seq;
      A_ERR_STATUS:     read_value = 32'(err_status);
      A_ERR_ENABLE:     read_value = 32'(err_enable);
      A_ERR_QUEUE:      read_value = err_queue;
      A_STASH_CTRL:     read_value = {31'd0, stash_enable};
      A_STASH_ACCEPTED: read_value = 32'(stash_accepted);
      A_STASH_DECLINED: read_value = 32'(stash_declined);
      A_STASH_DROPPED:  read_value = 32'(stash_dropped);
      A_QOS_MAP:        read_value = 32'(qos_map);
      A_QOS_CTRL:       read_value[MEM_QOS_LSB+:QOS_W] = mem_qos;
      A_QOS_HELD: begin
        for (int c = 0; c < NUM_CLS; c++) begin
          read_value[c*HELD_STRIDE+:PART_FIELD_W] = part_field_t'(qos_held[c]);
        end
      end
      default: begin
        for (int k = 0; k < 4; k++) begin
          if (word == A_ERR_HEAD + word_addr_t'(k)) read_value = err_head[k];
        end
        for (int c = 0; c < NUM_ERR_CLASSES; c++) begin
          if (word == A_ERR_COUNT + word_addr_t'(c)) read_value = 32'(err_count[c]);
        end
        for (int c = 0; c < NUM_CLS; c++) begin
          if (part_sel[c]) begin
            read_value[LIMIT_LSB+:PART_FIELD_W]   = part_field_t'(qos_limit[c]);
            read_value[RESERVE_LSB+:PART_FIELD_W] = part_field_t'(qos_reserve[c]);
          end
          if (word == A_QOS_RETRY + word_addr_t'(c)) read_value = 32'(qos_retry[c]);
        end
      end
    endcase
    if (!aligned) read_value = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) read_data_q <= '0;
    else if (access_phase && !response_q && !pwrite && !read_error) read_data_q <= read_value;
    else read_data_q <= '0;
  end

  assign pready  = response_q;
  assign pslverr = response_q && error_q;
  assign prdata  = read_data_q;

  logic unused_addr;
  assign unused_addr = ^{walk_start[LINE_OFS_W-1:0], walk_end[LINE_OFS_W-1:0]};

endmodule
