// ============================================================================
// hk_io.sv  I/O-coherent AXI4 slave
// ============================================================================

module hk_io
  import hk_pkg::*;
#(
    parameter int IO_ID_W = 8
) (
    input logic   clk,
    input logic   rst_n,
    input slice_t slice_id,
    input logic   init_done,

    hk_io_trk_if.io trk,
    hk_ioev_if.io race,
    hk_dbuf_wr_if.src dbuf_wr,
    hk_dbuf_rd_if.src dbuf_rd,
    hk_stash_if.io stash,
    hk_qos_if.map_rd qos,

    // ---- AXI4 slave -----------------------------------------------------------
    input  logic                     awvalid,
    output logic                     awready,
    input  logic       [IO_ID_W-1:0] awid,
    input  addr_t                    awaddr,
    input  logic       [        7:0] awlen,
    input  logic       [        2:0] awsize,
    input  logic       [        1:0] awburst,
    input  qos_t                     awqos,
    input  stash_req_t               awuser,
    input  logic                     wvalid,
    output logic                     wready,
    input  beat_t                    wdata,
    input  strb_t                    wstrb,
    input  logic                     wlast,
    output logic                     bvalid,
    input  logic                     bready,
    output logic       [IO_ID_W-1:0] bid,
    output logic       [        1:0] bresp,
    input  logic                     arvalid,
    output logic                     arready,
    input  logic       [IO_ID_W-1:0] arid,
    input  addr_t                    araddr,
    input  logic       [        7:0] arlen,
    input  logic       [        2:0] arsize,
    input  logic       [        1:0] arburst,
    input  qos_t                     arqos,
    output logic                     rvalid,
    input  logic                     rready,
    output logic       [IO_ID_W-1:0] rid,
    output beat_t                    rdata,
    output logic       [        1:0] rresp,
    output logic                     rlast
);

  typedef logic [IO_ID_W-1:0] io_id_t;

  // Free slots are counted up to four, which tells two or more free after two
  // acceptances in one cycle
  localparam int FREE_CAP = 4;

  typedef logic [2:0] free_cnt_t;

  // The beat count ends a burst; WLAST is only checked against it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_wlast;
  assign unused_wlast = wlast;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic io_mask_t slot_bit(logic valid, io_slot_t s);
    return valid ? io_mask_t'(1) << s : '0;
  endfunction

  function automatic io_slot_t slot_index(io_mask_t onehot);
    io_slot_t r;
    r = '0;
    for (int i = 0; i < IO_SLOTS; i++) if (onehot[i]) r = r | io_slot_t'(unsigned'(i));
    return r;
  endfunction

  // ---- Slot state -------------------------------------------------------------
  // ahead[s]: older slots of the same direction and ID, cleared as they free.
  // rd_older[s]: older reads of any ID, cleared as they free.
  // A refused burst (burst.bad) never takes a tracker and counts as released.
  // A write is visible at its release, or earlier at vis when it stashes, and
  // a stashing write keeps its slot after B until its tracker is released.
  io_mask_t  slot_v;
  io_mask_t  slot_wr;
  io_id_t    slot_id    [IO_SLOTS];
  line_t     slot_line  [IO_SLOTS];
  io_burst_t slot_burst [IO_SLOTS];
  io_mask_t  ahead      [IO_SLOTS];
  io_mask_t  data_in;
  io_mask_t  full;
  io_mask_t  asked;
  io_mask_t  placed;
  tid_t      slot_tid   [IO_SLOTS];
  io_mask_t  ev_seen;
  io_mask_t  failed;
  io_mask_t  poisoned;
  io_mask_t  released;
  io_mask_t  visible;
  io_mask_t  stashing;
  agent_t    slot_target[IO_SLOTS];
  qos_t      slot_qos   [IO_SLOTS];
  cls_t      slot_cls   [IO_SLOTS];
  io_mask_t  rd_older   [IO_SLOTS];
  io_mask_t  r_started;
  io_mask_t  r_done;
  io_mask_t  b_started;
  io_mask_t  b_done;
  io_mask_t  bad_m;

  always_comb begin
    for (int i = 0; i < IO_SLOTS; i++) bad_m[i] = slot_burst[i].bad;
  end

  // ---- Address acceptance ---------------------------------------------------------
  // AR takes the lowest free slot and AW the highest. The readies are loaded
  // at each edge from the slots free in the next cycle, so neither looks at a
  // valid of its own cycle. A single free slot goes to the channel left
  // waiting, or to the turn when both or neither wait, and the turn passes
  // only with a handshake on one channel alone.
  io_mask_t                free_m;
  io_mask_t                ar_m;
  io_mask_t                aw_m;
  io_mask_t                kept_m;
  logic      [IO_SLOT_W:0] kept_count;
  free_cnt_t               kept_free;
  free_cnt_t               free_next;
  logic                    any_free_next;
  logic                    two_free_next;
  logic                    ar_wait_next;
  logic                    aw_wait_next;
  logic                    turn_ar;
  logic                    turn_ar_next;
  logic                    ar_offer;
  logic                    aw_offer;
  logic                    ar_offer_next;
  logic                    aw_offer_next;
  logic                    ar_fire;
  logic                    aw_fire;
  io_slot_t                aw_slot;
  io_burst_t               ar_burst;
  io_burst_t               aw_burst;
  io_mask_t                free_now;
  io_mask_t                r_free_m;
  io_mask_t                rel_free_m;
  logic                    b_fire;
  logic                    b_free;
  logic                    r_end;
  io_slot_t                r_end_slot;

  assign free_m = ~slot_v;

  always_comb begin
    ar_m = '0;
    aw_m = '0;
    for (int i = IO_SLOTS - 1; i >= 0; i--) if (free_m[i]) ar_m = io_mask_t'(1) << i;
    for (int i = 0; i < IO_SLOTS; i++) if (free_m[i]) aw_m = io_mask_t'(1) << i;
  end

  assign aw_slot = slot_index(aw_m);
  assign arready = init_done && ar_offer;
  assign awready = init_done && aw_offer;
  assign ar_fire = arvalid && arready;
  assign aw_fire = awvalid && awready;

  // Offer for the next cycle. The free slots left by the registered state are
  // counted up to FREE_CAP first, so the port handshakes only add and subtract
  // one each at the end of the path.
  assign kept_m = slot_v & ~rel_free_m;

  assign kept_count = (IO_SLOT_W + 1)'($countones(~kept_m));
  assign kept_free = (kept_count > (IO_SLOT_W + 1)'(FREE_CAP)) ? free_cnt_t'(FREE_CAP)
      : free_cnt_t'(kept_count);

  assign free_next = kept_free + free_cnt_t'(b_free) + free_cnt_t'(r_end) - free_cnt_t'(ar_fire)
      - free_cnt_t'(aw_fire);
  assign any_free_next = free_next != '0;
  assign two_free_next = free_next >= free_cnt_t'(2);
  assign ar_wait_next = arvalid && !arready;
  assign aw_wait_next = awvalid && !awready;
  assign turn_ar_next = (ar_fire != aw_fire) ? aw_fire : turn_ar;

  always_comb begin
    ar_offer_next = 1'b0;
    aw_offer_next = 1'b0;
    if (two_free_next) begin
      ar_offer_next = 1'b1;
      aw_offer_next = 1'b1;
    end else if (any_free_next) begin
      if (ar_wait_next != aw_wait_next) begin
        ar_offer_next = ar_wait_next;
        aw_offer_next = aw_wait_next;
      end else begin
        ar_offer_next = turn_ar_next;
        aw_offer_next = !turn_ar_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_ar  <= 1'b1;
      ar_offer <= 1'b0;
      aw_offer <= 1'b0;
    end else begin
      turn_ar  <= turn_ar_next;
      ar_offer <= ar_offer_next;
      aw_offer <= aw_offer_next;
    end
  end

  always_comb begin
    ar_burst       = '0;
    ar_burst.ofs   = araddr[LINE_OFS_W-1:0];
    ar_burst.len   = arlen;
    ar_burst.size  = arsize;
    ar_burst.burst = arburst;
    ar_burst.bad   = !io_burst_ok(araddr, arlen, arsize, arburst, slice_id);
    aw_burst       = '0;
    aw_burst.ofs   = awaddr[LINE_OFS_W-1:0];
    aw_burst.len   = awlen;
    aw_burst.size  = awsize;
    aw_burst.burst = awburst;
    aw_burst.bad   = !io_burst_ok(awaddr, awlen, awsize, awburst, slice_id);
  end

  // ---- Class -----------------------------------------------------------------------
  // Fixed by the map at the address handshake
  cls_t ar_cls;
  cls_t aw_cls;

  assign ar_cls = qos.map[arqos];
  assign aw_cls = qos.map[awqos];

  // ---- Stash request --------------------------------------------------------------
  // The enable is sampled with the AW handshake. A request that cannot stash
  // is cleared here and counted as dropped.
  logic aw_stash;
  logic drop_io_q;

  assign aw_stash = awuser.valid && stash.enable && !aw_burst.bad;

  always_ff @(posedge clk) begin
    if (!rst_n) drop_io_q <= 1'b0;
    else drop_io_q <= aw_fire && awuser.valid && !aw_stash;
  end

  assign stash.drop_io = drop_io_q;

  // ---- Write data ---------------------------------------------------------------------
  logic     in_valid;
  io_slot_t in_slot;
  logic     in_full;
  logic     job_valid;
  io_slot_t job_slot;
  logic     merged_valid;
  tid_t     merged_tid;
  logic     merged_poison;
  logic     mrg_rd_valid;
  tid_t     mrg_rd_tid;
  logic     mrg_rd_beat;
  logic     mrg_rd_ready;
  logic     ret_rd_valid;
  tid_t     ret_rd_tid;
  logic     ret_rd_beat;
  logic     ret_rd_ready;

  hk_io_wr u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .aw_push      (aw_fire),
      .aw_slot      (aw_slot),
      .aw_burst     (aw_burst),
      .wvalid       (wvalid),
      .wready       (wready),
      .wdata        (wdata),
      .wstrb        (wstrb),
      .in_valid     (in_valid),
      .in_slot      (in_slot),
      .in_full      (in_full),
      .job_valid    (job_valid),
      .job_slot     (job_slot),
      .job_tid      (slot_tid[job_slot]),
      .job_part     (!full[job_slot]),
      .merged_valid (merged_valid),
      .merged_tid   (merged_tid),
      .merged_poison(merged_poison),
      .rd_valid     (mrg_rd_valid),
      .rd_tid       (mrg_rd_tid),
      .rd_beat      (mrg_rd_beat),
      .rd_ready     (mrg_rd_ready),
      .rd_data      (dbuf_rd.rdata),
      .rd_poison    (dbuf_rd.rpoison),
      .dbuf_wr      (dbuf_wr)
  );

  assign race.merged_valid  = merged_valid;
  assign race.merged_tid    = merged_tid;
  assign race.merged_poison = merged_poison;

  // ---- Tracker requests -----------------------------------------------------------------
  // An operation is offered only while the trackers allow its class, so one
  // that has to wait stays in its slot and lets the others pass. Reads ask
  // oldest first, and a read also waits until every older read with its ID
  // has its tracker, because its R beats wait for theirs. A write asks once
  // its data is in and every older write with its ID is visible. Reads and
  // writes take turns.
  typedef logic [(1 << CLS_W)-1:0] cls_mask_t;

  cls_mask_t  cls_ok_m;
  io_mask_t   slot_go;
  logic       req_stall;
  io_mask_t   stall_m;
  io_mask_t   asked_now;
  io_mask_t   rd_cand;
  io_mask_t   rd_first;
  io_slot_t   rd_pick;
  logic       rd_any;
  io_mask_t   wr_cand;
  io_mask_t   wr_grant;
  io_slot_t   wr_pick;
  logic       wr_any;
  logic       turn_wr;
  logic       take_read;
  io_slot_t   req_pick;
  logic       req_any;
  logic       req_load;
  logic       req_valid;
  io_slot_t   req_slot;
  line_t      req_line;
  opcode_e    req_opcode;
  stash_req_t req_stash;
  qos_t       req_qos;
  cls_t       req_cls;

  /* verilator lint_off UNUSEDSIGNAL */
  io_mask_t   wr_grant_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  // Classes that may take a tracker, padded so that every class value indexes
  always_comb begin
    cls_ok_m = '0;
    for (int c = 0; c < NUM_CLS; c++) cls_ok_m[c] = trk.cls_ok[c];
  end

  always_comb begin
    for (int i = 0; i < IO_SLOTS; i++) slot_go[i] = cls_ok_m[slot_cls[i]];
  end

  // An offer whose class is no longer allowed is withdrawn, and another
  // operation may be loaded in the same cycle. The withdrawn slot asks again
  // later, and until then it holds back only the younger reads of its ID.
  assign req_stall = req_valid && !cls_ok_m[req_cls];
  assign stall_m   = slot_bit(req_stall, req_slot);
  assign asked_now = asked & ~stall_m;

  always_comb begin
    for (int i = 0; i < IO_SLOTS; i++) begin
      rd_cand[i] = slot_v[i] && !slot_wr[i] && !asked_now[i] && slot_go[i]
          && (ahead[i] & ~asked_now) == '0;
      wr_cand[i] = slot_v[i] && slot_wr[i] && !asked_now[i] && data_in[i] && slot_go[i]
          && (ahead[i] & ~visible) == '0;
    end
    for (int i = 0; i < IO_SLOTS; i++) rd_first[i] = rd_cand[i] && (rd_older[i] & rd_cand) == '0;
  end

  assign rd_pick = slot_index(rd_first);
  assign rd_any  = rd_cand != '0;

  hk_race_pick #(
      .WIDTH(IO_SLOTS),
      .IDX_W(IO_SLOT_W)
  ) u_wr_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(wr_cand),
      .take   (req_load && !take_read),
      .grant  (wr_grant),
      .index  (wr_pick),
      .any    (wr_any)
  );

  assign wr_grant_unused = wr_grant;
  assign take_read       = rd_any && (!wr_any || !turn_wr);
  assign req_any         = rd_any || wr_any;
  assign req_pick        = take_read ? rd_pick : wr_pick;
  assign req_load        = req_any && (!req_valid || trk.admit || req_stall);

  always_ff @(posedge clk) begin
    if (!rst_n) turn_wr <= 1'b0;
    else if (req_load && rd_any && wr_any) turn_wr <= take_read;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else if (req_load) begin
      req_valid <= 1'b1;
    end else if (trk.admit || req_stall) begin
      req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req_load) begin
      req_slot <= req_pick;
      req_line <= slot_line[req_pick];
      req_opcode <= !slot_wr[req_pick] ? OP_IO_READ : full[req_pick] ? OP_IO_FULL : OP_IO_PART;
      req_stash.valid <= slot_wr[req_pick] && stashing[req_pick];
      req_stash.target <= slot_target[req_pick];
      req_qos <= slot_qos[req_pick];
      req_cls <= slot_cls[req_pick];
    end
  end

  assign trk.req_valid  = req_valid && !req_stall;
  assign trk.req_line   = req_line;
  assign trk.req_opcode = req_opcode;
  assign trk.req_slot   = req_slot;
  assign trk.req_stash  = req_stash;
  assign trk.req_qos    = req_qos;
  assign trk.req_cls    = req_cls;

  // ---- Tracker events ---------------------------------------------------------------------
  // Events name trackers, so each is matched against the slots that hold one.
  io_mask_t ev_m;
  io_mask_t rel_m;
  io_mask_t vis_m;
  io_mask_t merged_m;

  always_comb begin
    for (int i = 0; i < IO_SLOTS; i++) begin
      logic live;
      live = slot_v[i] && placed[i] && !released[i];
      ev_m[i] = live && race.ev_valid && slot_tid[i] == race.ev_tid;
      merged_m[i] = live && merged_valid && slot_tid[i] == merged_tid;
      rel_m[i]    = live && ((race.rel_valid[0] && slot_tid[i] == race.rel_tid[0])
                          || (race.rel_valid[1] && slot_tid[i] == race.rel_tid[1]));
      vis_m[i] = live && slot_wr[i] && race.vis_valid && slot_tid[i] == race.vis_tid;
    end
  end

  // A write's event starts its merge unless the lookup refused it
  assign job_valid = ((ev_m & slot_wr) != '0) && !race.ev_fail;
  assign job_slot  = slot_index(ev_m);

  // ---- Read return ------------------------------------------------------------------------
  io_mask_t r_ready;
  logic     r_start;
  io_slot_t r_start_slot;

  always_comb begin
    for (int i = 0; i < IO_SLOTS; i++) begin
      r_ready[i] = slot_v[i] && !slot_wr[i] && !r_started[i] && released[i]
          && (ev_seen[i] || bad_m[i]) && (ahead[i] & ~r_done) == '0;
    end
  end

  hk_io_rd #(
      .IO_ID_W(IO_ID_W)
  ) u_rd (
      .clk        (clk),
      .rst_n      (rst_n),
      .ready      (r_ready),
      .slot_burst (slot_burst),
      .slot_tid   (slot_tid),
      .slot_id    (slot_id),
      .slot_err   (bad_m | failed),
      .start_valid(r_start),
      .start_slot (r_start_slot),
      .done_valid (r_end),
      .done_slot  (r_end_slot),
      .rd_valid   (ret_rd_valid),
      .rd_tid     (ret_rd_tid),
      .rd_beat    (ret_rd_beat),
      .rd_ready   (ret_rd_ready),
      .rd_data    (dbuf_rd.rdata),
      .rd_poison  (dbuf_rd.rpoison),
      .rvalid     (rvalid),
      .rready     (rready),
      .rid        (rid),
      .rdata      (rdata),
      .rresp      (rresp),
      .rlast      (rlast)
  );

  // ---- Data buffer reads ------------------------------------------------------------------
  // The merge and the read return share one port, taking turns when both ask.
  logic rd_turn_mrg;
  logic rd_sel_mrg;

  assign rd_sel_mrg    = mrg_rd_valid && (!ret_rd_valid || rd_turn_mrg);
  assign dbuf_rd.valid = mrg_rd_valid || ret_rd_valid;
  assign dbuf_rd.tid   = rd_sel_mrg ? mrg_rd_tid : ret_rd_tid;
  assign dbuf_rd.beat  = rd_sel_mrg ? mrg_rd_beat : ret_rd_beat;
  assign mrg_rd_ready  = dbuf_rd.ready && rd_sel_mrg;
  assign ret_rd_ready  = dbuf_rd.ready && !rd_sel_mrg;

  always_ff @(posedge clk) begin
    if (!rst_n) rd_turn_mrg <= 1'b0;
    else if (dbuf_rd.valid && dbuf_rd.ready) rd_turn_mrg <= !rd_sel_mrg;
  end

  // ---- Write response -------------------------------------------------------------------
  // A write answers once it is visible, which follows its post to the write
  // buffer; a refused burst answers after its last beat. B order within an ID
  // needs only the older B sent, because a stashing write may still hold its
  // slot.
  io_mask_t b_ready;
  io_mask_t b_grant;
  io_slot_t b_pick;
  logic     b_any;
  logic     b_load;
  logic     b_valid;
  io_slot_t b_slot;

  /* verilator lint_off UNUSEDSIGNAL */
  io_mask_t b_grant_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int i = 0; i < IO_SLOTS; i++) begin
      b_ready[i] = slot_v[i] && slot_wr[i] && data_in[i] && visible[i] && !b_started[i]
          && (ahead[i] & ~b_done) == '0;
    end
  end

  hk_race_pick #(
      .WIDTH(IO_SLOTS),
      .IDX_W(IO_SLOT_W)
  ) u_b_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(b_ready),
      .take   (b_load),
      .grant  (b_grant),
      .index  (b_pick),
      .any    (b_any)
  );

  assign b_grant_unused = b_grant;
  assign b_fire         = bvalid && bready;
  assign b_load         = b_any && (!b_valid || b_fire);

  always_ff @(posedge clk) begin
    if (!rst_n) b_valid <= 1'b0;
    else if (b_load) b_valid <= 1'b1;
    else if (b_fire) b_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (b_load) begin
      b_slot <= b_pick;
      bid    <= slot_id[b_pick];
      bresp  <= (bad_m[b_pick] || failed[b_pick] || poisoned[b_pick]) ? AXI_SLVERR : AXI_OKAY;
    end
  end

  assign bvalid = b_valid;

  // ---- Slot release ---------------------------------------------------------------------
  // A read starts its R beats only once its line is released, so it frees its
  // slot and its tracker with its last beat. One beat leaves per cycle, so at
  // most one read is freed in a cycle. A write frees its slot with the later
  // of its B handshake and its release.
  logic trk_free;
  io_slot_t trk_free_slot;

  assign r_free_m      = slot_bit(r_end, r_end_slot);
  assign rel_free_m    = slot_v & slot_wr & b_done & rel_m;
  assign b_free        = b_fire && (released[b_slot] || rel_m[b_slot]);

  assign free_now      = r_free_m | slot_bit(b_free, b_slot) | rel_free_m;
  assign trk_free_slot = r_end_slot;
  assign trk_free      = (r_free_m & placed) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trk.free_valid <= 1'b0;
      trk.free_tid   <= '0;
    end else begin
      trk.free_valid <= trk_free;
      trk.free_tid   <= slot_tid[trk_free_slot];
    end
  end

  // ---- Slot update --------------------------------------------------------------------------
  io_mask_t ar_new;
  io_mask_t aw_new;
  io_mask_t admit_m;
  io_mask_t in_m;

  assign ar_new  = ar_fire ? ar_m : '0;
  assign aw_new  = aw_fire ? aw_m : '0;
  assign admit_m = slot_bit(trk.admit, req_slot);
  assign in_m    = slot_bit(in_valid, in_slot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_v    <= '0;
      slot_wr   <= '0;
      data_in   <= '0;
      full      <= '0;
      asked     <= '0;
      placed    <= '0;
      ev_seen   <= '0;
      failed    <= '0;
      poisoned  <= '0;
      released  <= '0;
      visible   <= '0;
      stashing  <= '0;
      r_started <= '0;
      r_done    <= '0;
      b_started <= '0;
      b_done    <= '0;
      for (int i = 0; i < IO_SLOTS; i++) ahead[i] <= '0;
      for (int i = 0; i < IO_SLOTS; i++) rd_older[i] <= '0;
    end else begin
      for (int i = 0; i < IO_SLOTS; i++) begin
        if (ar_new[i] || aw_new[i]) begin
          slot_v[i]    <= 1'b1;
          slot_wr[i]   <= aw_new[i];
          data_in[i]   <= 1'b0;
          full[i]      <= 1'b0;
          asked[i]     <= ar_new[i] ? ar_burst.bad : aw_burst.bad;
          placed[i]    <= 1'b0;
          ev_seen[i]   <= 1'b0;
          failed[i]    <= 1'b0;
          poisoned[i]  <= 1'b0;
          released[i]  <= ar_new[i] ? ar_burst.bad : aw_burst.bad;
          visible[i]   <= ar_new[i] ? ar_burst.bad : aw_burst.bad;
          stashing[i]  <= aw_new[i] && aw_stash;
          r_started[i] <= 1'b0;
          r_done[i]    <= 1'b0;
          b_started[i] <= 1'b0;
          b_done[i]    <= 1'b0;
        end else begin
          if (free_now[i]) slot_v[i] <= 1'b0;
          if (in_m[i]) begin
            data_in[i] <= 1'b1;
            full[i]    <= in_full;
          end
          if (stall_m[i]) asked[i] <= 1'b0;
          if (req_load && req_pick == io_slot_t'(i)) asked[i] <= 1'b1;
          if (admit_m[i]) placed[i] <= 1'b1;
          if (ev_m[i]) begin
            ev_seen[i] <= 1'b1;
            failed[i]  <= race.ev_fail;
          end
          if (merged_m[i]) poisoned[i] <= merged_poison;
          if (rel_m[i]) released[i] <= 1'b1;
          if (rel_m[i] || vis_m[i]) visible[i] <= 1'b1;
          if (r_start && r_start_slot == io_slot_t'(i)) r_started[i] <= 1'b1;
          if (r_end && r_end_slot == io_slot_t'(i)) r_done[i] <= 1'b1;
          if (b_load && b_pick == io_slot_t'(i)) b_started[i] <= 1'b1;
          if (b_fire && b_slot == io_slot_t'(i)) b_done[i] <= 1'b1;
        end

        // Order within an ID
        if (ar_new[i]) begin
          for (int j = 0; j < IO_SLOTS; j++) begin
            ahead[i][j] <= slot_v[j] && !free_now[j] && !slot_wr[j] && slot_id[j] == arid;
          end
        end else if (aw_new[i]) begin
          for (int j = 0; j < IO_SLOTS; j++) begin
            ahead[i][j] <= slot_v[j] && !free_now[j] && slot_wr[j] && slot_id[j] == awid;
          end
        end else begin
          ahead[i] <= ahead[i] & ~free_now;
        end

        // Age among reads
        if (ar_new[i]) begin
          for (int j = 0; j < IO_SLOTS; j++) begin
            rd_older[i][j] <= slot_v[j] && !free_now[j] && !slot_wr[j];
          end
        end else if (aw_new[i]) begin
          rd_older[i] <= '0;
        end else begin
          rd_older[i] <= rd_older[i] & ~free_now;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < IO_SLOTS; i++) begin
      if (ar_new[i]) begin
        slot_id[i]    <= arid;
        slot_line[i]  <= addr_line(araddr);
        slot_burst[i] <= ar_burst;
        slot_qos[i]   <= arqos;
        slot_cls[i]   <= ar_cls;
      end else if (aw_new[i]) begin
        slot_id[i]    <= awid;
        slot_line[i]  <= addr_line(awaddr);
        slot_burst[i] <= aw_burst;
        slot_target[i] <= awuser.target;
        slot_qos[i]   <= awqos;
        slot_cls[i]   <= aw_cls;
      end
      if (admit_m[i]) slot_tid[i] <= trk.tid;
    end
  end

  // ---- Waiting operations per class -------------------------------------------------------
  // An operation waits while it has no tracker and the same-ID rules let it
  // ask, whatever its class may do. The flags stay up while an offer is
  // withdrawn, so the Retry unit keeps the I/O turn across the cycle in which
  // shared_ok rises and the offer is not yet back. Both outcomes of the
  // offered slot's admit are formed from registers, and the admit only
  // selects between them at the flop.
  io_mask_t offer_m;
  io_mask_t settled_m;
  io_mask_t wait_m;
  io_mask_t wait_adm_m;
  logic     cls_wait_d [NUM_CLS];
  logic     cls_wait_q [NUM_CLS];

  assign offer_m   = slot_bit(1'b1, req_slot);
  assign settled_m = placed | bad_m;

  always_comb begin
    for (int i = 0; i < IO_SLOTS; i++) begin
      logic wr_open;
      logic rd_open;
      logic rd_open_adm;
      wr_open = !data_in[i] || (ahead[i] & ~visible) != '0;
      rd_open = (ahead[i] & ~settled_m) != '0;
      rd_open_adm = (ahead[i] & ~settled_m & ~offer_m) != '0;
      wait_m[i] = slot_v[i] && !settled_m[i] && (slot_wr[i] ? !wr_open : !rd_open);
      wait_adm_m[i] = slot_v[i] && !settled_m[i] && !offer_m[i]
          && (slot_wr[i] ? !wr_open : !rd_open_adm);
    end
    for (int c = 0; c < NUM_CLS; c++) begin
      logic any;
      logic any_adm;
      any     = 1'b0;
      any_adm = 1'b0;
      for (int i = 0; i < IO_SLOTS; i++) begin
        if (slot_cls[i] == cls_t'(c)) begin
          any     = any | wait_m[i];
          any_adm = any_adm | wait_adm_m[i];
        end
      end
      cls_wait_d[c] = trk.admit ? any_adm : any;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLS; c++) begin
      if (!rst_n) cls_wait_q[c] <= 1'b0;
      else cls_wait_q[c] <= cls_wait_d[c];
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLS; c++) trk.cls_wait[c] = cls_wait_q[c];
  end

endmodule
