// ============================================================================
// hk_tb_cov_top.sv  Cover points at the ports and in the model
// ============================================================================

module hk_tb_cov_top
  import hk_pkg::*;
  import hk_tb_pkg::*;
#(
    parameter int IO_ID_W = 8
) (
    input logic   clk,
    input logic   rst_n,
    input slice_t slice_id,

    // ---- I/O slave --------------------------------------------------------------
    input logic        io_arvalid,
    input logic        io_arready,
    input addr_t       io_araddr,
    input logic  [7:0] io_arlen,
    input logic  [2:0] io_arsize,
    input logic  [1:0] io_arburst,
    input logic        io_awvalid,
    input logic        io_awready,
    input addr_t       io_awaddr,
    input logic  [7:0] io_awlen,
    input logic  [2:0] io_awsize,
    input logic  [1:0] io_awburst,
    input logic        io_rvalid,
    input logic        io_rready,
    input logic  [1:0] io_rresp,
    input logic        io_bvalid,
    input logic        io_bready,
    input logic  [1:0] io_bresp,

    // ---- Memory responses -----------------------------------------------------------
    input logic       mem_rvalid,
    input logic       mem_rready,
    input logic [1:0] mem_rresp,
    input logic       mem_bvalid,
    input logic       mem_bready,
    input logic [1:0] mem_bresp,

    // ---- Registers ------------------------------------------------------------------
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_prdata,
    input logic        apb_pready,
    input logic        irq
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam logic [11:0] ERR_QUEUE_ADDR = 12'h088;

  // ---- I/O error responses ------------------------------------------------------
  c_io_read_bad_burst :
  cover property (io_arvalid && io_arready && !io_burst_ok(
      io_araddr, io_arlen, io_arsize, io_arburst, slice_id
  ));
  c_io_write_bad_burst :
  cover property (io_awvalid && io_awready && !io_burst_ok(
      io_awaddr, io_awlen, io_awsize, io_awburst, slice_id
  ));
  c_io_read_slverr :
  cover property (io_rvalid && io_rready && io_rresp == AXI_SLVERR);
  c_io_write_slverr :
  cover property (io_bvalid && io_bready && io_bresp == AXI_SLVERR);

  // ---- Memory errors -----------------------------------------------------------------
  c_mem_read_error :
  cover property (mem_rvalid && mem_rready && mem_rresp != AXI_OKAY);
  c_mem_write_error :
  cover property (mem_bvalid && mem_bready && mem_bresp != AXI_OKAY);

  // ---- Error log -----------------------------------------------------------------------
  logic irq_q;

  always_ff @(posedge clk) begin
    if (!rst_n) irq_q <= 1'b0;
    else irq_q <= irq;
  end

  c_err_queue_overflow :
  cover property (apb_psel && apb_penable && apb_pready && !apb_pwrite
                                         && apb_paddr == ERR_QUEUE_ADDR && apb_prdata[31:16] != '0);
  c_irq :
  cover property (irq && !irq_q);

  // ---- Model statistics ------------------------------------------------------------------
  // A point is hit in every cycle in which the reference model counts one
  // more case of its statistic. An unknown name keeps its point at zero.
  typedef enum int {
    M_RETRIES,
    M_GRANTS,
    M_CREDITED,
    M_GRANT_BEFORE_RETRY,
    M_CU_AS_RU,
    M_WB_SHARER,
    M_WB_STALE,
    M_EVICT_STALE,
    M_OWNER_ERROR,
    M_BAD_REQUEST,
    M_FENCED_MISS,
    M_FWD_TO_DROP,
    M_INV_TO_DROP,
    M_COMPACK_FIRST,
    M_ACKS_FIRST,
    M_DIRTY_SNOOP,
    M_POISONED_RESP,
    M_MEM_READ_ERRORS,
    M_DROPPED_STRAYS,
    M_IO_REFUSED,
    M_IO_POISON,
    M_IO_FENCED,
    M_IO_READ_ERRORS,
    M_IO_SNOOP_COPIES,
    M_IO_INVALIDATIONS,
    M_IO_DIRTY_MERGES,
    M_COARSE_CONVERSIONS,
    M_POINTER_RETURNS,
    M_COARSE_INVALIDATIONS,
    M_COARSE_ATOMICS,
    M_COARSE_RECALLS,
    M_CU_COARSE,
    M_EVICT_COARSE,
    M_WB_COARSE,
    M_COARSE_ACKS_FIRST,
    M_COUNT
  } mstat_e;

  int                   stat_id  [M_COUNT];
  longint               stat_last[M_COUNT];
  logic   [M_COUNT-1:0] grew;

  function automatic int find_stat(string name);
    string found;
    for (int id = 0; id < 256; id++) begin
      found = hkm_stat_name(id);
      if (found == "") break;
      if (found == name) return id;
    end
    return -1;
  endfunction

  initial begin
    foreach (stat_last[k]) stat_last[k] = 0;
    stat_id[M_RETRIES]              = find_stat("retries");
    stat_id[M_GRANTS]               = find_stat("grants");
    stat_id[M_CREDITED]             = find_stat("credited_requests");
    stat_id[M_GRANT_BEFORE_RETRY]   = find_stat("grant_before_retry");
    stat_id[M_CU_AS_RU]             = find_stat("cleanunique_as_readunique");
    stat_id[M_WB_SHARER]            = find_stat("writeback_sharer");
    stat_id[M_WB_STALE]             = find_stat("writeback_stale");
    stat_id[M_EVICT_STALE]          = find_stat("evict_stale");
    stat_id[M_OWNER_ERROR]          = find_stat("owner_error");
    stat_id[M_BAD_REQUEST]          = find_stat("bad_request");
    stat_id[M_FENCED_MISS]          = find_stat("fenced_miss");
    stat_id[M_FWD_TO_DROP]          = find_stat("forward_to_pending_drop");
    stat_id[M_INV_TO_DROP]          = find_stat("snpinv_to_pending_drop");
    stat_id[M_COMPACK_FIRST]        = find_stat("compack_before_fwdack");
    stat_id[M_ACKS_FIRST]           = find_stat("acks_before_response");
    stat_id[M_DIRTY_SNOOP]          = find_stat("dirty_snoop_data");
    stat_id[M_POISONED_RESP]        = find_stat("poisoned_responses");
    stat_id[M_MEM_READ_ERRORS]      = find_stat("memory_read_errors");
    stat_id[M_DROPPED_STRAYS]       = find_stat("dropped_strays");
    stat_id[M_IO_REFUSED]           = find_stat("io_refused_bursts");
    stat_id[M_IO_POISON]            = find_stat("io_poison_errors");
    stat_id[M_IO_FENCED]            = find_stat("io_fenced_misses");
    stat_id[M_IO_READ_ERRORS]       = find_stat("io_read_errors");
    stat_id[M_IO_SNOOP_COPIES]      = find_stat("io_snoop_copies");
    stat_id[M_IO_INVALIDATIONS]     = find_stat("io_write_invalidations");
    stat_id[M_IO_DIRTY_MERGES]      = find_stat("io_dirty_merges");
    stat_id[M_COARSE_CONVERSIONS]   = find_stat("coarse_conversions");
    stat_id[M_POINTER_RETURNS]      = find_stat("pointer_returns");
    stat_id[M_COARSE_INVALIDATIONS] = find_stat("coarse_invalidations");
    stat_id[M_COARSE_ATOMICS]       = find_stat("coarse_atomics");
    stat_id[M_COARSE_RECALLS]       = find_stat("coarse_recalls");
    stat_id[M_CU_COARSE]            = find_stat("cleanunique_coarse");
    stat_id[M_EVICT_COARSE]         = find_stat("evict_coarse");
    stat_id[M_WB_COARSE]            = find_stat("writeback_coarse");
    stat_id[M_COARSE_ACKS_FIRST]    = find_stat("coarse_acks_before_data");
  end

  // A model restart lowers the counts, which is not taken as a case
  always @(posedge clk) begin
    longint value;
    for (int k = 0; k < M_COUNT; k++) begin
      value = stat_id[k] >= 0 ? hkm_stat(stat_id[k]) : 0;
      grew[k] <= value > stat_last[k];
      stat_last[k] = value;
    end
  end

  c_model_retry :
  cover property (grew[M_RETRIES]);
  c_model_grant :
  cover property (grew[M_GRANTS]);
  c_model_credited_request :
  cover property (grew[M_CREDITED]);
  c_model_grant_before_retry :
  cover property (grew[M_GRANT_BEFORE_RETRY]);
  c_model_clean_unique_after_invalidation :
  cover property (grew[M_CU_AS_RU]);
  c_model_write_back_from_sharer :
  cover property (grew[M_WB_SHARER]);
  c_model_write_back_stale :
  cover property (grew[M_WB_STALE]);
  c_model_evict_stale :
  cover property (grew[M_EVICT_STALE]);
  c_model_read_from_owner :
  cover property (grew[M_OWNER_ERROR]);
  c_model_bad_request :
  cover property (grew[M_BAD_REQUEST]);
  c_model_fenced_miss :
  cover property (grew[M_FENCED_MISS]);
  c_model_forward_to_pending_write_back :
  cover property (grew[M_FWD_TO_DROP]);
  c_model_invalidation_to_pending_drop :
  cover property (grew[M_INV_TO_DROP]);
  c_model_comp_ack_before_fwd_ack :
  cover property (grew[M_COMPACK_FIRST]);
  c_model_acks_before_data :
  cover property (grew[M_ACKS_FIRST]);
  c_model_dirty_snoop_data :
  cover property (grew[M_DIRTY_SNOOP]);
  c_model_poisoned_response :
  cover property (grew[M_POISONED_RESP]);
  c_model_memory_read_error :
  cover property (grew[M_MEM_READ_ERRORS]);
  c_model_dropped_stray :
  cover property (grew[M_DROPPED_STRAYS]);
  c_model_io_refused_burst :
  cover property (grew[M_IO_REFUSED]);
  c_model_io_poison_error :
  cover property (grew[M_IO_POISON]);
  c_model_io_fenced_miss :
  cover property (grew[M_IO_FENCED]);
  c_model_io_read_error :
  cover property (grew[M_IO_READ_ERRORS]);
  c_model_io_snoop_copy :
  cover property (grew[M_IO_SNOOP_COPIES]);
  c_model_io_write_invalidation :
  cover property (grew[M_IO_INVALIDATIONS]);
  c_model_io_dirty_merge :
  cover property (grew[M_IO_DIRTY_MERGES]);

  if (LP64) begin : g_coarse
    c_model_coarse_conversion :
    cover property (grew[M_COARSE_CONVERSIONS]);
    c_model_pointer_return :
    cover property (grew[M_POINTER_RETURNS]);
    c_model_coarse_invalidation :
    cover property (grew[M_COARSE_INVALIDATIONS]);
    c_model_coarse_atomic :
    cover property (grew[M_COARSE_ATOMICS]);
    c_model_coarse_recall :
    cover property (grew[M_COARSE_RECALLS]);
    c_model_clean_unique_coarse :
    cover property (grew[M_CU_COARSE]);
    c_model_evict_coarse :
    cover property (grew[M_EVICT_COARSE]);
    c_model_write_back_coarse :
    cover property (grew[M_WB_COARSE]);
    c_model_coarse_acks_before_data :
    cover property (grew[M_COARSE_ACKS_FIRST]);
  end

endmodule
