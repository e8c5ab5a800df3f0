// ============================================================================
// hk_mem_rd.sv  Memory read issue, return and bypass
// ============================================================================

module hk_mem_rd
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---- Read commands --------------------------------------------------------
    input  logic  rd0_valid,
    input  tid_t  rd0_tid,
    input  line_t rd0_line,
    input  logic  rd1_valid,
    input  tid_t  rd1_tid,
    input  line_t rd1_line,
    input  logic  drop_valid,
    input  tid_t  drop_tid,
    output logic  rd_done,
    output tid_t  rd_done_tid,
    output logic  rd_poison,
    output logic  rd_err,
    output line_t rd_err_line,

    // ---- Write buffer lookups -------------------------------------------------
    output line_t probe_line,
    input  logic  probe_hit,
    output line_t head_line,
    input  logic  head_hit,
    input  logic  head_filled,
    input  logic  head_poison,
    output logic  bypass_start,
    input  logic  bypass_ok,
    output logic  bypass_hold,
    input  beat_t bypass_rdata[BEATS],

    // ---- Data buffer ------------------------------------------------------------
    hk_dbuf_wr_if.src dbuf_wr,

    // ---- AXI read address and data ----------------------------------------------
    output logic        arvalid,
    input  logic        arready,
    output logic  [4:0] arid,
    output addr_t       araddr,
    input  logic        rvalid,
    output logic        rready,
    input  logic  [4:0] rid,
    input  beat_t       rdata,
    input  logic  [1:0] rresp,
    input  logic        rlast,
    input  logic        ruser
);

  localparam int NUM_SLOTS = 32;
  localparam int SLOT_W = 5;
  localparam int BEATS_DEPTH = 4;
  localparam int BEATS_PTR_W = 2;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [NUM_SLOTS-1:0] slot_mask_t;
  typedef logic [TID_W-1:0] queue_ptr_t;
  typedef logic [TID_W:0] queue_cnt_t;
  typedef logic [BEATS_PTR_W-1:0] beats_ptr_t;
  typedef logic [BEATS_PTR_W:0] beats_cnt_t;

  // ---- Tracker read state ----------------------------------------------------------
  // live: a read that is neither done nor dropped. queued: the tracker has an
  // entry in the wait queue, possibly a stale one left by a drop.
  tid_mask_t live;
  tid_mask_t queued;
  line_t     tracker_line[NUM_TRK];

  logic      accept0;
  logic      accept1;

  assign accept0 = rd0_valid && !live[rd0_tid];
  assign accept1 = rd1_valid && !live[rd1_tid] && !(accept0 && rd0_tid == rd1_tid);

  // ---- Wait queue ----------------------------------------------------------------------
  tid_t       queue_tid   [NUM_TRK];
  queue_ptr_t queue_head;
  queue_ptr_t queue_tail;
  queue_cnt_t queue_count;
  logic       queue_empty;
  tid_t       head_tid;

  assign queue_empty = queue_count == '0;
  assign head_tid    = queue_tid[queue_head];
  assign head_line   = tracker_line[head_tid];

  // ---- Read ID slots -------------------------------------------------------------------
  slot_mask_t slot_busy;
  slot_mask_t slot_drop;
  slot_mask_t slot_poison;
  slot_mask_t slot_err;
  tid_t       slot_tid    [NUM_SLOTS];
  line_t      slot_line   [NUM_SLOTS];
  logic       slot_any;
  slot_t      slot_free;

  always_comb begin
    slot_any  = 1'b0;
    slot_free = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (!slot_busy[s]) begin
        slot_any  = 1'b1;
        slot_free = slot_t'(s);
      end
    end
  end

  // ---- Routing -------------------------------------------------------------------------
  // A pipeline read goes straight to AR when nothing waits ahead of it and no
  // buffered write covers its line. Everything else passes through the queue,
  // whose head is matched against the write buffer when it leaves.
  logic  ar_valid;
  slot_t ar_slot;
  line_t ar_line;
  logic  ar_free;
  logic  bypass_pending;
  logic  bypass_valid;
  logic  bypass_free;
  logic  head_live;
  logic  head_stale;
  logic  head_bypass;
  logic  head_mem;
  logic  pop;
  logic  direct;
  logic  ar_load;
  tid_t  load_tid;
  line_t load_line;
  logic  load_drop;
  logic  revive0;
  logic  revive1;
  logic  push0;
  logic  push1;

  assign ar_free      = !ar_valid || arready;
  assign bypass_free  = !bypass_pending && !bypass_valid;
  assign head_live    = !queue_empty && live[head_tid];
  assign head_stale   = !queue_empty && !live[head_tid];
  assign head_bypass  = head_live && head_hit && head_filled && bypass_free && bypass_ok;
  assign head_mem     = head_live && !head_hit && ar_free && slot_any;
  assign pop          = head_stale || head_bypass || head_mem;

  assign probe_line   = rd0_line;
  assign direct       = accept0 && queue_empty && !probe_hit && ar_free && slot_any;
  assign ar_load      = direct || head_mem;
  assign load_tid     = direct ? rd0_tid : head_tid;
  assign load_line    = direct ? rd0_line : head_line;
  assign load_drop    = head_mem && drop_valid && drop_tid == head_tid;
  assign bypass_start = head_bypass;

  // A new read reuses its tracker's stale queue entry, so the queue never
  // holds two entries for one tracker and 64 places are enough.
  assign revive0      = queued[rd0_tid] && !(pop && head_tid == rd0_tid);
  assign revive1      = queued[rd1_tid] && !(pop && head_tid == rd1_tid);
  assign push0        = accept0 && !direct && !revive0;
  assign push1        = accept1 && !revive1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else begin
      queue_head  <= queue_head + queue_ptr_t'(pop);
      queue_tail  <= queue_tail + queue_ptr_t'(push0) + queue_ptr_t'(push1);
      queue_count <= queue_count + queue_cnt_t'(push0) + queue_cnt_t'(push1) - queue_cnt_t'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push0) queue_tid[queue_tail] <= rd0_tid;
    if (push1) queue_tid[queue_tail+queue_ptr_t'(push0)] <= rd1_tid;
    if (accept0) tracker_line[rd0_tid] <= rd0_line;
    if (accept1) tracker_line[rd1_tid] <= rd1_line;
  end

  // ---- Read address ----------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
    end else if (ar_load) begin
      ar_valid <= 1'b1;
    end else if (arready) begin
      ar_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_slot <= slot_free;
      ar_line <= load_line;
    end
  end

  assign arvalid = ar_valid;
  assign arid    = ar_slot;
  assign araddr  = line_addr(ar_line);

  // ---- Read data FIFO -----------------------------------------------------------------------
  beat_t      beats_data   [BEATS_DEPTH];
  slot_t      beats_slot   [BEATS_DEPTH];
  logic       beats_last   [BEATS_DEPTH];
  logic       beats_poison [BEATS_DEPTH];
  beats_ptr_t beats_head;
  beats_ptr_t beats_tail;
  beats_cnt_t beats_count;
  logic       beats_any;
  logic       r_fire;
  logic       beat_poison;
  slot_t      head_slot;

  // OKAY and EXOKAY, SLVERR and DECERR are treated alike.
  logic       unused_rresp;
  assign unused_rresp = rresp[0];

  assign rready       = beats_count != beats_cnt_t'(BEATS_DEPTH);
  assign r_fire       = rvalid && rready;
  assign beat_poison  = ruser || rresp[1];
  assign beats_any    = beats_count != '0;
  assign head_slot    = beats_slot[beats_head];

  always_ff @(posedge clk) begin
    if (r_fire) begin
      beats_data[beats_tail]   <= rdata;
      beats_slot[beats_tail]   <= rid;
      beats_last[beats_tail]   <= rlast;
      beats_poison[beats_tail] <= beat_poison;
    end
  end

  // ---- Bypass buffer -------------------------------------------------------------------------
  logic bypass_beat;
  tid_t bypass_tid;
  logic bypass_poison;
  logic bypass_drop;
  beat_t bypass_data[BEATS];

  always_ff @(posedge clk) begin
    if (bypass_pending) bypass_data <= bypass_rdata;
    if (head_bypass) begin
      bypass_tid    <= head_tid;
      bypass_poison <= head_poison;
    end
  end

  // ---- Data buffer writes ---------------------------------------------------------------------
  logic mem_req;
  logic mem_discard;
  logic bypass_req;
  logic bypass_discard;
  logic pick_bypass;
  logic bypass_first;
  logic wr_fire;
  logic mem_pop;
  logic mem_free;
  logic bypass_advance;
  logic finish;
  tid_t finish_tid;
  logic finish_poison;
  logic finish_keep;

  assign mem_req        = beats_any && !slot_drop[head_slot];
  assign mem_discard    = beats_any && slot_drop[head_slot];
  assign bypass_req     = bypass_valid && !bypass_drop;
  assign bypass_discard = bypass_valid && bypass_drop;
  assign pick_bypass    = bypass_req && (!mem_req || bypass_first);

  assign dbuf_wr.valid  = mem_req || bypass_req;
  assign dbuf_wr.tid    = pick_bypass ? bypass_tid : slot_tid[head_slot];
  assign dbuf_wr.beat   = pick_bypass ? bypass_beat : beats_last[beats_head];
  assign dbuf_wr.data   = pick_bypass ? bypass_data[bypass_beat] : beats_data[beats_head];
  assign dbuf_wr.poison = pick_bypass ? bypass_poison : beats_poison[beats_head];
  assign dbuf_wr.kind   = DW_MEM;

  assign wr_fire        = dbuf_wr.valid && dbuf_wr.ready;
  assign mem_pop        = mem_discard || (wr_fire && !pick_bypass);
  assign mem_free       = mem_pop && beats_last[beats_head];
  assign bypass_advance = wr_fire && pick_bypass;
  assign finish         = wr_fire && (pick_bypass ? bypass_beat : beats_last[beats_head]);
  assign finish_tid     = dbuf_wr.tid;
  assign finish_poison  = pick_bypass ? bypass_poison : slot_poison[head_slot];

  // A drop in the cycle of the last write still cancels rd_done.
  assign finish_keep    = !(drop_valid && drop_tid == finish_tid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_head     <= '0;
      beats_tail     <= '0;
      beats_count    <= '0;
      bypass_first   <= 1'b0;
      bypass_pending <= 1'b0;
      bypass_valid   <= 1'b0;
      bypass_beat    <= 1'b0;
      bypass_drop    <= 1'b0;
    end else begin
      beats_head  <= beats_head + beats_ptr_t'(mem_pop);
      beats_tail  <= beats_tail + beats_ptr_t'(r_fire);
      beats_count <= beats_count + beats_cnt_t'(r_fire) - beats_cnt_t'(mem_pop);
      if (mem_req && bypass_req && wr_fire) bypass_first <= !pick_bypass;

      if (drop_valid && drop_tid == bypass_tid && (bypass_pending || bypass_valid))
        bypass_drop <= 1'b1;
      if (head_bypass) begin
        bypass_pending <= 1'b1;
        bypass_drop    <= drop_valid && drop_tid == head_tid;
      end
      if (bypass_pending) begin
        bypass_pending <= 1'b0;
        bypass_valid   <= 1'b1;
        bypass_beat    <= 1'b0;
      end
      if (bypass_advance) begin
        if (bypass_beat) bypass_valid <= 1'b0;
        bypass_beat <= 1'b1;
      end
      if (bypass_discard) bypass_valid <= 1'b0;
    end
  end

  // ---- Slot and tracker state ---------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy   <= '0;
      slot_drop   <= '0;
      slot_poison <= '0;
      slot_err    <= '0;
      live        <= '0;
      queued      <= '0;
      bypass_hold <= 1'b0;
    end else begin
      if (drop_valid) begin
        live[drop_tid] <= 1'b0;
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (slot_busy[s] && slot_tid[s] == drop_tid) slot_drop[s] <= 1'b1;
        end
      end
      if (r_fire) begin
        slot_poison[rid] <= slot_poison[rid] || beat_poison;
        slot_err[rid]    <= slot_err[rid] || rresp[1];
      end
      if (mem_free) slot_busy[head_slot] <= 1'b0;
      if (ar_load) begin
        slot_busy[slot_free]   <= 1'b1;
        slot_drop[slot_free]   <= load_drop;
        slot_poison[slot_free] <= 1'b0;
        slot_err[slot_free]    <= 1'b0;
      end

      if (finish) live[finish_tid] <= 1'b0;
      if (accept0) live[rd0_tid] <= 1'b1;
      if (accept1) live[rd1_tid] <= 1'b1;

      if (pop) queued[head_tid] <= 1'b0;
      if (push0) queued[rd0_tid] <= 1'b1;
      if (push1) queued[rd1_tid] <= 1'b1;

      // Ask the write buffer to pause its own RAM traffic while a bypass waits.
      bypass_hold <= head_live && head_hit && head_filled && bypass_free && !bypass_ok;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      slot_tid[slot_free]  <= load_tid;
      slot_line[slot_free] <= load_line;
    end
  end

  // ---- Completions --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_done <= 1'b0;
      rd_err  <= 1'b0;
    end else begin
      rd_done <= finish && finish_keep;
      rd_err  <= mem_free && slot_err[head_slot];
    end
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      rd_done_tid <= finish_tid;
      rd_poison   <= finish_poison;
    end
    if (mem_free) rd_err_line <= slot_line[head_slot];
  end

endmodule
