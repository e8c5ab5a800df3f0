// ============================================================================
// hk_mem_rd.sv  Memory read issue, return and bypass
// ============================================================================

module hk_mem_rd
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---- Read commands --------------------------------------------------------
    input  logic        rd0_valid,
    input  tid_t        rd0_tid,
    input  line_t       rd0_line,
    input  logic        rd1_valid,
    input  tid_t        rd1_tid,
    input  line_t       rd1_line,
    input  logic        drop_valid,
    input  tid_t        drop_tid,
    input  line_t       trk_line   [NUM_TRK],
    input  qos_t        trk_qos    [NUM_TRK],
    output logic        rd_done,
    output tid_t        rd_done_tid,
    output logic        rd_poison,
    output logic        rd_err,
    output line_t       rd_err_line,
    output logic  [4:0] rd_err_id,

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
    output qos_t        arqos,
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
  // entry in the wait queue, possibly a stale one left by a drop. A read is
  // always for its tracker's line, which does not change while the read is
  // live, so queued lines are taken from the tracker.
  tid_mask_t live;
  tid_mask_t queued;

  logic      accept0;
  logic      accept1;

  // A late read is registered here first and kept one-hot as well, so its
  // lookups start at local flops. It cannot be dropped in that cycle, because
  // its tracker has just been decided. The two ports never name one tracker in
  // a cycle, because a late read follows its own decision. Should they, the
  // late read is taken.
  logic      late_valid;
  tid_t      late_tid;
  line_t     late_line;
  tid_mask_t late_hot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_valid <= 1'b0;
      late_hot   <= '0;
    end else begin
      late_valid <= rd1_valid;
      late_hot   <= rd1_valid ? tid_mask_t'(1) << rd1_tid : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rd1_valid) begin
      late_tid  <= rd1_tid;
      late_line <= rd1_line;
    end
  end

  assign accept1 = late_valid && ((live & late_hot) == '0);
  assign accept0 = rd0_valid && !live[rd0_tid] && !(accept1 && rd0_tid == late_tid);

  // ---- Wait queue ----------------------------------------------------------------------
  // The head entry and its line are kept in registers, so the write buffer
  // compare starts from a flop rather than from two table selects. The head
  // is also kept one-hot, so its live and revive tests start at flops.
  tid_t       queue_tid   [NUM_TRK];
  queue_ptr_t queue_head;
  queue_ptr_t queue_tail;
  queue_cnt_t queue_count;
  logic       queue_empty;
  tid_t       head_tid;
  tid_mask_t  head_hot;
  line_t      head_line_q;

  assign queue_empty = queue_count == '0;
  assign head_line   = head_line_q;

  // ---- Read ID slots -------------------------------------------------------------------
  slot_mask_t slot_busy;
  slot_mask_t slot_drop;
  slot_mask_t slot_poison;
  slot_mask_t slot_err;
  tid_t       slot_tid    [NUM_SLOTS];
  line_t      slot_line   [NUM_SLOTS];
  logic       slot_any;
  slot_t      slot_free;
  slot_mask_t slot_taken;

  // A slot is recorded a cycle after its AR is loaded, from the AR registers,
  // so the load decision does not reach the slot tables. It counts as taken
  // in that cycle.
  logic       ar_new_q;
  logic       ar_drop_q;
  tid_t       ar_tid;
  slot_t      ar_slot;
  line_t      ar_line;

  assign slot_taken = slot_busy | (ar_new_q ? slot_mask_t'(1) << ar_slot : '0);

  always_comb begin
    slot_any  = 1'b0;
    slot_free = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (!slot_taken[s]) begin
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
  assign head_live    = !queue_empty && ((live & head_hot) != '0);
  assign head_stale   = !queue_empty && ((live & head_hot) == '0);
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
  // holds two entries for one tracker and 64 places are enough. An accepted
  // tracker has no live read, so its entry at the head is stale and popped.
  assign revive0      = queued[rd0_tid] && !(head_stale && head_tid == rd0_tid);
  assign revive1      = ((queued & late_hot) != '0) && !(head_stale && (head_hot & late_hot) != '0);
  assign push0        = accept0 && !direct && !revive0;
  assign push1        = accept1 && !revive1;

  // The pipeline read's push, decided last, only selects between sums.
  queue_ptr_t tail_base;
  queue_cnt_t count_base;

  assign tail_base  = queue_tail + queue_ptr_t'(push1);
  assign count_base = queue_count + queue_cnt_t'(push1) - queue_cnt_t'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else begin
      queue_head  <= queue_head + queue_ptr_t'(pop);
      queue_tail  <= push0 ? tail_base + queue_ptr_t'(1) : tail_base;
      queue_count <= push0 ? count_base + queue_cnt_t'(1) : count_base;
    end
  end

  // A late read is queued ahead of a pipeline read of the same cycle. The
  // two free places past the tail are written whether or not anything is
  // pushed: the first with the late read when it is pushed, else with the
  // pipeline read, and the second with the pipeline read. The places and
  // their room come from registers, so only the first place's data waits for
  // the push decisions. A full queue takes no new entry (a push then always
  // revives).
  tid_mask_t tail_at;
  tid_mask_t tail_next_at;
  logic      room1;
  logic      room2;
  tid_t      tail_tid;

  assign tail_at      = tid_mask_t'(1) << queue_tail;
  assign tail_next_at = tid_mask_t'(1) << (queue_tail + queue_ptr_t'(1));
  assign room1        = queue_count < queue_cnt_t'(NUM_TRK);
  assign room2        = queue_count < queue_cnt_t'(NUM_TRK - 1);
  assign tail_tid     = push1 ? late_tid : rd0_tid;

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_TRK; i++) begin
      if (room1 && tail_at[i]) queue_tid[i] <= tail_tid;
      if (room2 && tail_next_at[i]) queue_tid[i] <= rd0_tid;
    end
  end

  // ---- Head registers --------------------------------------------------------------------
  // The next head is the second entry after a pop, or a pushed read when the
  // queue runs empty. A stale head's line is never used.
  tid_t  second_tid;
  line_t second_line;
  logic  empty_after;
  tid_t  head_tid_next;
  line_t head_line_next;

  assign second_tid  = queue_tid[queue_head+queue_ptr_t'(1)];
  assign second_line = trk_line[second_tid];
  assign empty_after = queue_count == queue_cnt_t'(pop);

  always_comb begin
    if (empty_after) begin
      head_tid_next  = push1 ? late_tid : rd0_tid;
      head_line_next = push1 ? late_line : rd0_line;
    end else if (pop) begin
      head_tid_next  = second_tid;
      head_line_next = second_line;
    end else begin
      head_tid_next  = head_tid;
      head_line_next = head_line_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_tid    <= '0;
      head_hot    <= tid_mask_t'(1);
      head_line_q <= '0;
    end else begin
      head_tid    <= head_tid_next;
      head_hot    <= tid_mask_t'(1) << head_tid_next;
      head_line_q <= head_line_next;
    end
  end

  // ---- Read address ----------------------------------------------------------------------
  // A tracker's QoS value is fixed while its read is live, so it is taken
  // from the tracker as the read loads, for the queue head as well.
  qos_t ar_qos;
  qos_t load_qos;

  assign load_qos = direct ? trk_qos[rd0_tid] : trk_qos[head_tid];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid  <= 1'b0;
      ar_new_q  <= 1'b0;
      ar_drop_q <= 1'b0;
      ar_slot   <= '0;
    end else begin
      if (ar_load) ar_valid <= 1'b1;
      else if (arready) ar_valid <= 1'b0;
      ar_new_q  <= ar_load;
      ar_drop_q <= load_drop;
      if (ar_load) ar_slot <= slot_free;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_line <= load_line;
      ar_tid  <= load_tid;
      ar_qos  <= load_qos;
    end
  end

  assign arvalid = ar_valid;
  assign arid    = ar_slot;
  assign araddr  = line_addr(ar_line);
  assign arqos   = ar_qos;

  // ---- Read data FIFO -----------------------------------------------------------------------
  beat_t      beats_data   [BEATS_DEPTH];
  slot_t      beats_slot   [BEATS_DEPTH];
  tid_t       beats_tid    [BEATS_DEPTH];
  logic       beats_drop   [BEATS_DEPTH];
  logic       beats_last   [BEATS_DEPTH];
  logic       beats_poison [BEATS_DEPTH];
  beats_ptr_t beats_head;
  beats_ptr_t beats_tail;
  beats_cnt_t beats_count;
  logic       beats_any;
  logic       r_fire;
  slot_t      head_slot;

  // OKAY and EXOKAY, SLVERR and DECERR are treated alike.
  logic       unused_rresp;
  assign unused_rresp = rresp[0];

  // Read data is registered at the port before it enters the FIFO, so no
  // logic of the block sits behind the R channel's input delay. RREADY keeps
  // room for the registered beat.
  logic  r_valid_q;
  beat_t r_data_q;
  slot_t r_id_q;
  logic  r_last_q;
  logic  r_poison_q;
  logic  r_err_q;
  logic  push_beat;

  assign rready    = (beats_count + beats_cnt_t'(r_valid_q)) < beats_cnt_t'(BEATS_DEPTH);
  assign r_fire    = rvalid && rready;
  assign push_beat = r_valid_q;
  assign beats_any = beats_count != '0;
  assign head_slot = beats_slot[beats_head];

  always_ff @(posedge clk) begin
    if (!rst_n) r_valid_q <= 1'b0;
    else r_valid_q <= r_fire;
  end

  always_ff @(posedge clk) begin
    if (r_fire) begin
      r_data_q   <= rdata;
      r_id_q     <= rid;
      r_last_q   <= rlast;
      r_poison_q <= ruser || rresp[1];
      r_err_q    <= rresp[1];
    end
  end

  // Each beat carries its tracker and a drop mark of its own, which follows
  // the slot's, so the write request comes from the beat's own flops.
  always_ff @(posedge clk) begin
    if (push_beat) begin
      beats_data[beats_tail]   <= r_data_q;
      beats_slot[beats_tail]   <= r_id_q;
      beats_tid[beats_tail]    <= slot_tid[r_id_q];
      beats_last[beats_tail]   <= r_last_q;
      beats_poison[beats_tail] <= r_poison_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < BEATS_DEPTH; e++) beats_drop[e] <= 1'b0;
    end else begin
      for (int e = 0; e < BEATS_DEPTH; e++) begin
        if (drop_valid && beats_tid[e] == drop_tid) beats_drop[e] <= 1'b1;
      end
      if (push_beat) begin
        beats_drop[beats_tail] <= slot_drop[r_id_q] || (drop_valid && slot_tid[r_id_q] == drop_tid);
      end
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
  // Beats leave the FIFO and the bypass into a two-entry stage that writes
  // hk_dbuf, so the buffer's grant only reaches the stage. A drop marks the
  // stage entries of its tracker, which are then discarded unwritten, and
  // rd_done follows the stage's write of the last beat.
  localparam int STAGE = 2;

  logic mem_req;
  logic mem_discard;
  logic bypass_req;
  logic bypass_discard;
  logic pick_bypass;
  logic bypass_first;
  logic src_valid;
  logic src_take;
  tid_t src_tid;
  logic mem_pop;
  logic mem_free;
  logic bypass_advance;

  assign mem_req        = beats_any && !beats_drop[beats_head];
  assign mem_discard    = beats_any && beats_drop[beats_head];
  assign bypass_req     = bypass_valid && !bypass_drop;
  assign bypass_discard = bypass_valid && bypass_drop;
  assign pick_bypass    = bypass_req && (!mem_req || bypass_first);

  logic  st_valid     [STAGE];
  logic  st_drop      [STAGE];
  tid_t  st_tid       [STAGE];
  logic  st_beat      [STAGE];
  beat_t st_data      [STAGE];
  logic  st_poison    [STAGE];
  logic  st_last      [STAGE];
  logic  st_fin_poison[STAGE];
  logic  st_head;
  logic  st_tail;
  logic  st_full;
  logic  st_any;
  logic  st_pop;
  logic  st_write;
  logic  finish;
  tid_t  finish_tid;
  logic  finish_keep;

  assign src_valid      = mem_req || bypass_req;
  assign src_tid        = pick_bypass ? bypass_tid : beats_tid[beats_head];
  assign st_full        = st_valid[0] && st_valid[1];
  assign src_take       = src_valid && !st_full;

  assign mem_pop        = mem_discard || (src_take && !pick_bypass);
  assign mem_free       = mem_pop && beats_last[beats_head];
  assign bypass_advance = src_take && pick_bypass;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      st_head <= 1'b0;
      st_tail <= 1'b0;
      for (int e = 0; e < STAGE; e++) begin
        st_valid[e] <= 1'b0;
        st_drop[e]  <= 1'b0;
      end
    end else begin
      for (int e = 0; e < STAGE; e++) begin
        if (drop_valid && st_tid[e] == drop_tid) st_drop[e] <= 1'b1;
        if (st_pop && st_head == e[0]) st_valid[e] <= 1'b0;
        if (src_take && st_tail == e[0]) begin
          st_valid[e] <= 1'b1;
          st_drop[e]  <= drop_valid && drop_tid == src_tid;
        end
      end
      if (st_pop) st_head <= !st_head;
      if (src_take) st_tail <= !st_tail;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < STAGE; e++) begin
      if (src_take && st_tail == e[0]) begin
        st_tid[e]        <= src_tid;
        st_beat[e]       <= pick_bypass ? bypass_beat : beats_last[beats_head];
        st_data[e]       <= pick_bypass ? bypass_data[bypass_beat] : beats_data[beats_head];
        st_poison[e]     <= pick_bypass ? bypass_poison : beats_poison[beats_head];
        st_last[e]       <= pick_bypass ? bypass_beat : beats_last[beats_head];
        st_fin_poison[e] <= pick_bypass ? bypass_poison : slot_poison[head_slot];
      end
    end
  end

  assign st_any         = st_valid[st_head];
  assign dbuf_wr.valid  = st_any && !st_drop[st_head];
  assign dbuf_wr.tid    = st_tid[st_head];
  assign dbuf_wr.beat   = st_beat[st_head];
  assign dbuf_wr.data   = st_data[st_head];
  assign dbuf_wr.poison = st_poison[st_head];
  assign dbuf_wr.kind   = DW_MEM;

  assign st_write       = dbuf_wr.valid && dbuf_wr.ready;
  assign st_pop         = st_write || (st_any && st_drop[st_head]);
  assign finish         = st_write && st_last[st_head];
  assign finish_tid     = st_tid[st_head];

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
      beats_tail  <= beats_tail + beats_ptr_t'(push_beat);
      beats_count <= beats_count + beats_cnt_t'(push_beat) - beats_cnt_t'(mem_pop);
      if (mem_req && bypass_req && src_take) bypass_first <= !pick_bypass;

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
      if (push_beat) begin
        slot_poison[r_id_q] <= slot_poison[r_id_q] || r_poison_q;
        slot_err[r_id_q]    <= slot_err[r_id_q] || r_err_q;
      end
      if (mem_free) slot_busy[head_slot] <= 1'b0;
      if (ar_new_q) begin
        slot_busy[ar_slot]   <= 1'b1;
        slot_drop[ar_slot]   <= ar_drop_q || (drop_valid && drop_tid == ar_tid);
        slot_poison[ar_slot] <= 1'b0;
        slot_err[ar_slot]    <= 1'b0;
      end

      if (finish) live[finish_tid] <= 1'b0;
      if (accept0) live[rd0_tid] <= 1'b1;
      if (accept1) live[late_tid] <= 1'b1;

      if (pop) queued[head_tid] <= 1'b0;
      if (push0) queued[rd0_tid] <= 1'b1;
      if (push1) queued[late_tid] <= 1'b1;

      // Ask the write buffer to pause its own RAM traffic while a bypass waits.
      bypass_hold <= head_live && head_hit && head_filled && bypass_free && !bypass_ok;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_new_q) begin
      slot_tid[ar_slot]  <= ar_tid;
      slot_line[ar_slot] <= ar_line;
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
      rd_poison   <= st_fin_poison[st_head];
    end
    if (mem_free) begin
      rd_err_line <= slot_line[head_slot];
      rd_err_id   <= 5'(head_slot);
    end
  end

endmodule
