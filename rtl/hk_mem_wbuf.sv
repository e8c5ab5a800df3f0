// ============================================================================
// hk_mem_wbuf.sv  Memory write buffer with read bypass
// ============================================================================

module hk_mem_wbuf
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---- Write commands -------------------------------------------------------
    input logic wr_valid,
    output logic wr_ready,
    input tid_t wr_tid,
    input line_t wr_line,
    input qos_t trk_qos[NUM_TRK],
    output logic wr_posted,
    output tid_t wr_posted_tid,
    output logic wr_err_event,
    output line_t wr_err_line,
    output logic [15:0] wb_pending,
    output logic [15:0] wb_retire,

    // ---- Data buffer ------------------------------------------------------------
    hk_dbuf_rd_if.src dbuf_rd,

    // ---- Read-side lookups ----------------------------------------------------
    input  line_t probe_line,
    output logic  probe_hit,
    input  line_t head_line,
    output logic  head_hit,
    output logic  head_filled,
    output logic  head_poison,
    input  logic  bypass_start,
    output logic  bypass_ok,
    input  logic  bypass_hold,
    output beat_t bypass_rdata[BEATS],

    // ---- AXI write address, data and response ----------------------------------
    output logic        awvalid,
    input  logic        awready,
    output logic  [3:0] awid,
    output addr_t       awaddr,
    output qos_t        awqos,
    output logic        wvalid,
    input  logic        wready,
    output beat_t       wdata,
    output logic        wlast,
    output logic        wuser,
    input  logic        bvalid,
    input  logic        b_allow,
    output logic        bready,
    input  logic  [3:0] bid,
    input  logic  [1:0] bresp
);

  localparam int ENTRIES = 16;
  localparam int ENTRY_IDX_W = 4;
  localparam int FILL_DEPTH = 2;
  localparam int W_LIST_DEPTH = 4;
  localparam int W_LIST_PTR_W = 2;
  localparam int W_FIFO_DEPTH = 2;

  typedef logic [ENTRY_IDX_W-1:0] entry_idx_t;
  typedef logic [ENTRIES-1:0] entry_mask_t;
  typedef logic [W_LIST_PTR_W-1:0] w_list_ptr_t;
  typedef logic [W_LIST_PTR_W:0] w_list_cnt_t;
  typedef logic [1:0] small_cnt_t;

  // Log-depth prefix OR: every bit at or above the lowest set bit
  function automatic entry_mask_t entry_spread(entry_mask_t x);
    entry_mask_t r;
    r = x;
    for (int s = 1; s < ENTRIES; s = s * 2) r = r | (r << s);
    return r;
  endfunction

  function automatic entry_idx_t entry_encode(entry_mask_t onehot);
    entry_idx_t idx;
    idx = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (onehot[e]) idx |= entry_idx_t'(e);
    end
    return idx;
  endfunction

  // ---- Entry state -------------------------------------------------------------
  // newest: the youngest entry for its line, the one reads bypass from and
  // later writes replace. wait: the entry follows a write to the same line
  // (older) and is held back until that write's B.
  entry_mask_t entry_valid;
  entry_mask_t entry_filled;
  entry_mask_t entry_issued;
  entry_mask_t entry_newest;
  entry_mask_t entry_wait;
  entry_mask_t entry_poison;
  line_t       entry_line   [ENTRIES];
  qos_t        entry_qos    [ENTRIES];
  entry_idx_t  entry_older  [ENTRIES];

  // ---- Lookups ---------------------------------------------------------------------
  entry_mask_t wr_match;
  entry_mask_t probe_match;
  entry_mask_t head_match;
  entry_idx_t  head_idx;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_cam
    assign wr_match[e]    = entry_valid[e] && entry_newest[e] && entry_line[e] == wr_line;
    assign probe_match[e] = entry_valid[e] && entry_line[e] == probe_line;
    assign head_match[e]  = entry_valid[e] && entry_newest[e] && entry_line[e] == head_line;
  end

  assign probe_hit   = probe_match != '0;
  assign head_hit    = head_match != '0;
  assign head_filled = (head_match & entry_filled) != '0;
  assign head_poison = (head_match & entry_poison) != '0;
  assign head_idx    = entry_encode(head_match);

  // ---- Accept ----------------------------------------------------------------------
  // A write replaces the line's newest entry while that entry is still unissued.
  // Otherwise it takes a free entry and, if the line is already buffered, waits
  // for the older write's B, so both reach memory in order.
  // The entry updates use one-hot masks, so the line compare is not encoded
  // and decoded again on its way to the entry flags.
  logic        wr_fire;
  logic        match_any;
  entry_idx_t  match_idx;
  logic        replace;
  logic        free_any;
  entry_mask_t free_hot;
  entry_idx_t  free_idx;
  entry_mask_t target_hot;
  entry_idx_t  target;
  logic        b_fire;
  entry_mask_t b_hot;
  small_cnt_t  fill_count;

  assign free_any   = !(&entry_valid);
  assign free_hot   = ~entry_valid & ~(entry_spread(~entry_valid) << 1);
  assign free_idx   = entry_encode(free_hot);
  assign match_any  = wr_match != '0;
  assign match_idx  = entry_encode(wr_match);
  assign replace    = (wr_match & entry_filled & ~entry_issued) != '0;
  assign target_hot = replace ? wr_match : free_hot;
  assign target     = replace ? match_idx : free_idx;
  assign wr_ready   = free_any && fill_count != small_cnt_t'(FILL_DEPTH);
  assign wr_fire    = wr_valid && wr_ready;

  // ---- Fill from the data buffer --------------------------------------------------
  tid_t       fill_tid     [ FILL_DEPTH];
  entry_idx_t fill_entry   [ FILL_DEPTH];
  logic       fill_head;
  logic       fill_tail;
  logic       fill_beat;
  logic       fill_hold;
  logic       fill_fire;
  logic       tag_valid    [DBUF_RD_LAT];
  entry_idx_t tag_entry    [DBUF_RD_LAT];
  logic       tag_beat     [DBUF_RD_LAT];
  tid_t       tag_tid      [DBUF_RD_LAT];
  logic       fill_return;
  entry_idx_t return_entry;
  logic       return_beat;

  // A request already offered stays offered, so the hold only stops new ones.
  assign dbuf_rd.valid = fill_count != '0 && (fill_hold || !bypass_hold);
  assign dbuf_rd.tid   = fill_tid[fill_head];
  assign dbuf_rd.beat  = fill_beat;
  assign fill_fire     = dbuf_rd.valid && dbuf_rd.ready;

  assign fill_return   = tag_valid[DBUF_RD_LAT-1];
  assign return_entry  = tag_entry[DBUF_RD_LAT-1];
  assign return_beat   = tag_beat[DBUF_RD_LAT-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_head  <= 1'b0;
      fill_tail  <= 1'b0;
      fill_count <= '0;
      fill_beat  <= 1'b0;
      fill_hold  <= 1'b0;
      for (int s = 0; s < DBUF_RD_LAT; s++) tag_valid[s] <= 1'b0;
    end else begin
      if (wr_fire) fill_tail <= !fill_tail;
      if (fill_fire) begin
        fill_beat <= !fill_beat;
        if (fill_beat) fill_head <= !fill_head;
      end
      fill_count   <= fill_count + small_cnt_t'(wr_fire) - small_cnt_t'(fill_fire && fill_beat);
      fill_hold    <= dbuf_rd.valid && !dbuf_rd.ready;
      tag_valid[0] <= fill_fire;
      for (int s = 1; s < DBUF_RD_LAT; s++) tag_valid[s] <= tag_valid[s-1];
    end
  end

  always_ff @(posedge clk) begin
    if (wr_fire) begin
      fill_tid[fill_tail]   <= wr_tid;
      fill_entry[fill_tail] <= target;
    end
    tag_entry[0] <= fill_entry[fill_head];
    tag_beat[0]  <= fill_beat;
    tag_tid[0]   <= fill_tid[fill_head];
    for (int s = 1; s < DBUF_RD_LAT; s++) begin
      tag_entry[s] <= tag_entry[s-1];
      tag_beat[s]  <= tag_beat[s-1];
      tag_tid[s]   <= tag_tid[s-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_posted <= 1'b0;
    end else begin
      wr_posted <= fill_return && return_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_return && return_beat) wr_posted_tid <= tag_tid[DBUF_RD_LAT-1];
  end

  // ---- Issue -------------------------------------------------------------------------
  // No entry issues in a cycle that accepts a write, so a replace never races
  // the issue of its target. The next entry to issue is picked a cycle ahead
  // into a candidate register, which keeps the round-robin search off AWREADY
  // and the entry flags. The candidate is kept until it issues, or dropped if
  // a replace refills it.
  entry_mask_t issuable;
  entry_mask_t issue_after;
  entry_mask_t issue_pick;
  entry_idx_t  issue_idx;
  logic        issue_go;
  logic        aw_valid;
  entry_idx_t  aw_entry;
  line_t       aw_line;
  entry_idx_t  w_list_entry    [W_LIST_DEPTH];
  w_list_ptr_t w_list_head;
  w_list_ptr_t w_list_tail;
  w_list_cnt_t w_list_count;

  // The picks above the pointer and over all entries are formed side by side
  // and selected last.
  entry_mask_t pick_pool;
  entry_mask_t pick_upper_pool;
  entry_mask_t pick_upper;
  entry_mask_t pick_all;
  entry_mask_t pick_next;
  entry_idx_t  pick_next_idx;
  logic        upper_any;
  entry_mask_t cand_q;
  entry_idx_t  cand_idx_q;
  logic        cand_live;

  assign issuable = entry_valid & entry_filled & ~entry_issued & ~entry_wait;
  assign pick_pool = issuable & ~cand_q;
  assign pick_upper_pool = pick_pool & issue_after;
  assign upper_any = pick_upper_pool != '0;
  assign pick_upper = pick_upper_pool & ~(entry_spread(pick_upper_pool) << 1);
  assign pick_all = pick_pool & ~(entry_spread(pick_pool) << 1);
  assign pick_next = upper_any ? pick_upper : pick_all;
  assign pick_next_idx = upper_any ? entry_encode(pick_upper) : entry_encode(pick_all);

  assign cand_live = (cand_q & issuable) != '0;
  assign issue_pick = cand_q;
  assign issue_idx = cand_idx_q;
  assign issue_go   = cand_live && (!aw_valid || awready) &&
      w_list_count != w_list_cnt_t'(W_LIST_DEPTH) && !wr_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid    <= 1'b0;
      issue_after <= '0;
      cand_q      <= '0;
      cand_idx_q  <= '0;
    end else begin
      if (issue_go) begin
        aw_valid    <= 1'b1;
        issue_after <= entry_spread(issue_pick) << 1;
      end else if (awready) begin
        aw_valid <= 1'b0;
      end
      if (!cand_live || issue_go) begin
        cand_q     <= pick_next;
        cand_idx_q <= pick_next_idx;
      end
    end
  end

  line_t issue_line;
  qos_t  issue_qos;

  always_comb begin
    issue_line = '0;
    issue_qos  = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (issue_pick[e]) begin
        issue_line = issue_line | entry_line[e];
        issue_qos  = issue_qos | entry_qos[e];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) aw_entry <= '0;
    else if (issue_go) aw_entry <= issue_idx;
  end

  qos_t aw_qos;

  always_ff @(posedge clk) begin
    if (issue_go) begin
      aw_line <= issue_line;
      aw_qos  <= issue_qos;
    end
  end

  assign awvalid = aw_valid;
  assign awid    = aw_entry;
  assign awaddr  = line_addr(aw_line);
  assign awqos   = aw_qos;

  // ---- Entry updates --------------------------------------------------------------------
  logic unused_bresp;
  assign unused_bresp = bresp[0];

  assign bready       = b_allow;
  assign b_fire       = bvalid && bready;
  assign wr_err_event = b_fire && bresp[1];
  assign wr_err_line  = entry_line[bid];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid  <= '0;
      entry_filled <= '0;
      entry_issued <= '0;
      entry_newest <= '0;
      entry_wait   <= '0;
      entry_poison <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (b_fire) begin
          if (b_hot[e]) entry_valid[e] <= 1'b0;
          if (entry_valid[e] && entry_older[e] == bid) entry_wait[e] <= 1'b0;
        end
        if (issue_go && issue_pick[e]) entry_issued[e] <= 1'b1;
        if (fill_return && return_entry == entry_idx_t'(e)) begin
          entry_poison[e] <= entry_poison[e] || dbuf_rd.rpoison;
          if (return_beat) entry_filled[e] <= 1'b1;
        end
        if (wr_fire && target_hot[e]) begin
          entry_filled[e] <= 1'b0;
          entry_poison[e] <= 1'b0;
          if (!replace) begin
            entry_valid[e]  <= 1'b1;
            entry_issued[e] <= 1'b0;
            entry_newest[e] <= 1'b1;
            entry_wait[e]   <= match_any && !(b_fire && (b_hot & wr_match) != '0);
          end
        end
        if (wr_fire && !replace && wr_match[e]) entry_newest[e] <= 1'b0;
      end
    end
  end

  assign b_hot = entry_mask_t'(1) << bid;

  // ---- Occupancy for walk completion ----------------------------------------------------
  assign wb_pending = entry_valid;
  assign wb_retire = b_fire ? b_hot : '0;

  // A replacing write brings its own QoS value along with its data
  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (wr_fire && !replace && target_hot[e]) begin
        entry_line[e]  <= wr_line;
        entry_older[e] <= match_idx;
      end
      if (wr_fire && target_hot[e]) entry_qos[e] <= trk_qos[wr_tid];
    end
  end

  // ---- Beat banks -----------------------------------------------------------------------
  // Fill writes land at a fixed latency and always win. A bypass goes ahead
  // of a W read, which keeps the W channel's ready out of the read queue's
  // head. A waiting bypass stops new fills and W reads until it gets both
  // banks in one cycle.
  logic       w_read;
  logic       w_beat;
  logic       w_space;
  logic       w_pending;
  logic       w_pending_beat;
  logic       w_pending_poison;
  small_cnt_t w_fifo_count;
  logic       w_fifo_pop;
  logic       w_fill_clash;
  logic       bank_fill        [BEATS];
  logic       bank_ce          [BEATS];
  entry_idx_t bank_addr        [BEATS];
  beat_t      bank_rdata       [BEATS];

  assign w_fifo_pop = wvalid && wready;
  assign w_space      = w_fifo_count + small_cnt_t'(w_pending) - small_cnt_t'(w_fifo_pop) <
      small_cnt_t'(W_FIFO_DEPTH);
  assign w_fill_clash = fill_return && return_beat == w_beat;
  assign w_read = w_list_count != '0 && !w_fill_clash && w_space && !bypass_hold && !bypass_start;
  assign bypass_ok = !fill_return;

  for (genvar b = 0; b < BEATS; b++) begin : g_bank
    assign bank_fill[b] = fill_return && int'(return_beat) == b;
    assign bank_ce[b] = bank_fill[b] || bypass_start || (w_read && int'(w_beat) == b);
    assign bank_addr[b] = bank_fill[b] ? return_entry :
        bypass_start ? head_idx : w_list_entry[w_list_head];

    hk_sram #(
        .DEPTH(ENTRIES),
        .WIDTH(DATA_W)
    ) u_ram (
        .clk  (clk),
        .ce   (bank_ce[b]),
        .we   (bank_fill[b]),
        .addr (bank_addr[b]),
        .wdata(dbuf_rd.rdata),
        .rdata(bank_rdata[b])
    );

    assign bypass_rdata[b] = bank_rdata[b];
  end

  // ---- W sequence ------------------------------------------------------------------------
  beat_t w_fifo_data  [W_FIFO_DEPTH];
  logic  w_fifo_last  [W_FIFO_DEPTH];
  logic  w_fifo_poison[W_FIFO_DEPTH];
  logic  w_fifo_head;
  logic  w_fifo_tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_list_head  <= '0;
      w_list_tail  <= '0;
      w_list_count <= '0;
      w_beat       <= 1'b0;
      w_pending    <= 1'b0;
      w_fifo_head  <= 1'b0;
      w_fifo_tail  <= 1'b0;
      w_fifo_count <= '0;
      for (int e = 0; e < W_FIFO_DEPTH; e++) begin
        w_fifo_last[e]   <= 1'b0;
        w_fifo_poison[e] <= 1'b0;
      end
    end else begin
      if (issue_go) w_list_tail <= w_list_tail + w_list_ptr_t'(1);
      if (w_read) begin
        w_beat <= !w_beat;
        if (w_beat) w_list_head <= w_list_head + w_list_ptr_t'(1);
      end
      w_list_count <= w_list_count + w_list_cnt_t'(issue_go) - w_list_cnt_t'(w_read && w_beat);
      w_pending    <= w_read;
      if (w_pending) w_fifo_tail <= !w_fifo_tail;
      if (w_pending) begin
        w_fifo_last[w_fifo_tail]   <= w_pending_beat;
        w_fifo_poison[w_fifo_tail] <= w_pending_poison;
      end
      if (w_fifo_pop) w_fifo_head <= !w_fifo_head;
      w_fifo_count <= w_fifo_count + small_cnt_t'(w_pending) - small_cnt_t'(w_fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_go) w_list_entry[w_list_tail] <= issue_idx;
    if (w_read) begin
      w_pending_beat   <= w_beat;
      w_pending_poison <= entry_poison[w_list_entry[w_list_head]];
    end
    if (w_pending) w_fifo_data[w_fifo_tail] <= bank_rdata[w_pending_beat];
  end

  assign wvalid = w_fifo_count != '0;
  assign wdata  = w_fifo_data[w_fifo_head];
  assign wlast  = w_fifo_last[w_fifo_head];
  assign wuser  = w_fifo_poison[w_fifo_head];

endmodule
