// ============================================================================
// hk_io_chk.sv  I/O slave handshake, order and limit checks
// ============================================================================

module hk_io_chk
  import hk_pkg::*;
#(
    parameter int IO_ID_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // ---- AXI4 slave -----------------------------------------------------------
    input logic                awvalid,
    input logic                awready,
    input logic  [IO_ID_W-1:0] awid,
    input addr_t               awaddr,
    input logic  [        7:0] awlen,
    input logic  [        2:0] awsize,
    input logic  [        1:0] awburst,
    input logic                awuser_valid,
    input logic                aw_bad,
    input logic                wvalid,
    input logic                wready,
    input beat_t               wdata,
    input strb_t               wstrb,
    input logic                wlast,
    input logic                bvalid,
    input logic                bready,
    input logic  [IO_ID_W-1:0] bid,
    input logic  [        1:0] bresp,
    input logic                arvalid,
    input logic                arready,
    input logic  [IO_ID_W-1:0] arid,
    input addr_t               araddr,
    input logic  [        7:0] arlen,
    input logic  [        2:0] arsize,
    input logic  [        1:0] arburst,
    input logic                rvalid,
    input logic                rready,
    input logic  [IO_ID_W-1:0] rid,
    input beat_t               rdata,
    input logic  [        1:0] rresp,
    input logic                rlast,

    // ---- Slots ------------------------------------------------------------------
    input io_mask_t                slot_v,
    input io_mask_t                slot_wr,
    input logic      [IO_ID_W-1:0] slot_id     [IO_SLOTS],
    input io_burst_t               slot_burst  [IO_SLOTS],
    input io_mask_t                placed,
    input io_mask_t                released,
    input io_mask_t                r_done,
    input io_mask_t                ar_m,
    input io_mask_t                aw_m,
    input logic                    r_start,
    input io_slot_t                r_start_slot,
    input logic                    b_load,
    input io_slot_t                b_pick,
    input logic                    req_load,
    input io_slot_t                req_pick,
    input logic                    r_end,
    input io_slot_t                r_end_slot,
    input logic                    w_last_exp,

    // ---- Visibility and stash ---------------------------------------------------
    input io_mask_t data_in,
    input io_mask_t visible,
    input io_mask_t stashing,
    input io_mask_t b_started,
    input io_slot_t b_slot,
    input tid_t     slot_tid    [IO_SLOTS],
    input logic     drop_io,
    input logic     stash_enable,

    // ---- Tracker traffic --------------------------------------------------------
    input logic    trk_admit,
    input tid_t    trk_tid,
    input opcode_e trk_opcode,
    input logic    trk_free_valid,
    input tid_t    trk_free_tid,
    input logic    rel_valid     [2],
    input tid_t    rel_tid       [2],

    // ---- Classes ------------------------------------------------------------------
    input qos_t     awqos,
    input qos_t     arqos,
    input qos_map_t qos_map,
    input logic     trk_req_valid,
    input io_slot_t trk_req_slot,
    input qos_t     trk_req_qos,
    input cls_t     trk_req_cls,
    input logic     cls_ok       [NUM_CLS],
    input logic     cls_wait     [NUM_CLS]
);

  // ---- Master handshakes ---------------------------------------------------------
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ))
  else $error("hk_io: AW withdrawn or changed while not ready");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ))
  else $error("hk_io: AR withdrawn or changed while not ready");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("hk_io: W withdrawn or changed while not ready");

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && wready |-> wlast == w_last_exp)
  else $error("hk_io: WLAST %0d on a beat where %0d is due", wlast, w_last_exp);

  // ---- Slave handshakes ----------------------------------------------------------
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else $error("hk_io: B withdrawn or changed while not ready");

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else $error("hk_io: R withdrawn or changed while not ready");

  // Each implication stands alone, because Verilator drops the disable iff of
  // a property joined with and, and the check then runs on random state.
  a_bresp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid |-> bresp inside {AXI_OKAY, AXI_SLVERR})
  else $error("hk_io: B response code other than OKAY or SLVERR");

  a_rresp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      rvalid |-> rresp inside {AXI_OKAY, AXI_SLVERR})
  else $error("hk_io: R response code other than OKAY or SLVERR");

  // ---- Initialization ----------------------------------------------------------------
  // The port's reset rules are checked at the block's ports
  a_init_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !awready && !arready && !wready)
  else $error("hk_io: ready output high before initialization ends");

  // ---- Address readies -----------------------------------------------------------
  // The readies follow the specification's table from the slots free in the
  // cycle and the address channels of the cycle before, with the turn kept
  // here from the port handshakes alone.
  logic               ar_wait;
  logic               aw_wait;
  logic               turn_ar;
  logic [IO_SLOT_W:0] free_count;
  logic               ar_expect;
  logic               aw_expect;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_wait <= 1'b0;
      aw_wait <= 1'b0;
      turn_ar <= 1'b1;
    end else begin
      ar_wait <= arvalid && !arready;
      aw_wait <= awvalid && !awready;
      if ((arvalid && arready) != (awvalid && awready)) turn_ar <= awvalid && awready;
    end
  end

  always_comb begin
    free_count = '0;
    for (int i = 0; i < IO_SLOTS; i++) free_count = free_count + (IO_SLOT_W + 1)'(!slot_v[i]);
    ar_expect = 1'b0;
    aw_expect = 1'b0;
    if (free_count >= (IO_SLOT_W + 1)'(2)) begin
      ar_expect = 1'b1;
      aw_expect = 1'b1;
    end else if (free_count == (IO_SLOT_W + 1)'(1)) begin
      ar_expect = (ar_wait && !aw_wait) || (ar_wait == aw_wait && turn_ar);
      aw_expect = (aw_wait && !ar_wait) || (ar_wait == aw_wait && !turn_ar);
    end
  end

  a_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done |-> arready == ar_expect && awready == aw_expect)
  else
    $error(
        "hk_io: ARREADY %0d AWREADY %0d with %0d slots free, waits %0d %0d, turn AR %0d",
        arready,
        awready,
        free_count,
        ar_wait,
        aw_wait,
        turn_ar
    );

  a_one_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_count == (IO_SLOT_W + 1)'(1) |-> !(arready && awready))
  else $error("hk_io: both address channels offered the last free slot");

  // A waiting channel is accepted in its first or second cycle with a free slot
  logic [1:0] ar_missed;
  logic [1:0] aw_missed;
  logic       slot_offered;

  assign slot_offered = init_done && free_count != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_missed <= '0;
      aw_missed <= '0;
    end else begin
      if (!(arvalid && !arready)) ar_missed <= '0;
      else if (ar_wait && slot_offered && ar_missed != 2'd3) ar_missed <= ar_missed + 1'b1;
      if (!(awvalid && !awready)) aw_missed <= '0;
      else if (aw_wait && slot_offered && aw_missed != 2'd3) aw_missed <= aw_missed + 1'b1;
    end
  end

  a_ar_not_starved :
  assert property (@(posedge clk) disable iff (!rst_n) ar_missed < 2'd2)
  else $error("hk_io: AR passed over in two cycles with a free slot");

  a_aw_not_starved :
  assert property (@(posedge clk) disable iff (!rst_n) aw_missed < 2'd2)
  else $error("hk_io: AW passed over in two cycles with a free slot");

  // WREADY needs a write accepted on AW before its cycle
  logic [IO_SLOT_W:0] w_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) w_owed <= '0;
    else
      w_owed <= w_owed + (IO_SLOT_W + 1)'(awvalid && awready)
          - (IO_SLOT_W + 1)'(wvalid && wready && w_last_exp);
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) wready |-> w_owed != '0)
  else $error("hk_io: WREADY with no write accepted on AW before its cycle");

  c_last_slot_both_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      init_done && free_count == (IO_SLOT_W + 1)'(1) && ar_wait && aw_wait);

  // ---- Burst length ----------------------------------------------------------------
  logic [7:0] r_beats;

  always_ff @(posedge clk) begin
    if (!rst_n) r_beats <= '0;
    else if (rvalid && rready) r_beats <= rlast ? '0 : r_beats + 1'b1;
  end

  a_r_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_end |-> rlast && r_beats == slot_burst[r_end_slot].len)
  else $error("hk_io: R burst of slot %0d ended after %0d beats", r_end_slot, r_beats + 1);

  // ---- Order within an ID ----------------------------------------------------------
  // Each slot is stamped at acceptance. A slot can stay in use while any
  // number of others come and go, so the stamp is wide enough for a run.
  localparam int STAMP_W = 32;

  typedef logic [STAMP_W-1:0] stamp_t;

  stamp_t next_stamp;
  stamp_t stamp[IO_SLOTS];

  function automatic logic older(stamp_t a, stamp_t b);
    stamp_t d;
    d = b - a;
    return d != '0 && !d[STAMP_W-1];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_stamp <= '0;
    end else begin
      next_stamp <= next_stamp + stamp_t'(arvalid && arready) + stamp_t'(awvalid && awready);
      for (int i = 0; i < IO_SLOTS; i++) begin
        if (arvalid && arready && ar_m[i]) stamp[i] <= next_stamp;
        if (awvalid && awready && aw_m[i]) stamp[i] <= next_stamp + stamp_t'(arvalid && arready);
      end
    end
  end

  logic r_early;
  logic b_early;
  logic lookup_early;

  always_comb begin
    r_early      = 1'b0;
    b_early      = 1'b0;
    lookup_early = 1'b0;
    for (int j = 0; j < IO_SLOTS; j++) begin
      if (r_start && slot_v[j] && !slot_wr[j] && !r_done[j]
          && slot_id[j] == slot_id[r_start_slot] && older(
              stamp[j], stamp[r_start_slot]
          ))
        r_early = 1'b1;
      if (b_load && slot_v[j] && slot_wr[j] && !b_started[j] && slot_id[j] == slot_id[b_pick]
          && older(
              stamp[j], stamp[b_pick]
          ))
        b_early = 1'b1;
      if (req_load && slot_wr[req_pick] && slot_v[j] && slot_wr[j] && !visible[j]
          && slot_id[j] == slot_id[req_pick] && older(
              stamp[j], stamp[req_pick]
          ))
        lookup_early = 1'b1;
    end
  end

  a_r_order :
  assert property (@(posedge clk) disable iff (!rst_n) !r_early)
  else $error("hk_io: R burst of slot %0d ahead of an older read with its ID", r_start_slot);

  a_b_order :
  assert property (@(posedge clk) disable iff (!rst_n) !b_early)
  else $error("hk_io: B of slot %0d ahead of an older write with its ID", b_pick);

  a_lookup_order :
  assert property (@(posedge clk) disable iff (!rst_n) !lookup_early)
  else $error("hk_io: write of slot %0d looks up before an older write is visible", req_pick);

  // ---- Tracker limit ------------------------------------------------------------------
  logic [IO_SLOT_W:0] held;

  always_comb begin
    held = '0;
    for (int i = 0; i < IO_SLOTS; i++) begin
      if (slot_v[i] && placed[i] && !(slot_wr[i] && released[i])) held = held + 1'b1;
    end
  end

  a_trk_limit :
  assert property (@(posedge clk) disable iff (!rst_n) held <= (IO_SLOT_W + 1)'(IO_TRK_MAX))
  else $error("hk_io: %0d trackers held by I/O", held);

  a_ar_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid && arready |-> (ar_m & ~slot_v) != '0)
  else $error("hk_io: read address accepted with no free slot");

  a_aw_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid && awready |-> (aw_m & ~slot_v) != '0)
  else $error("hk_io: write address accepted with no free slot");

  c_all_slots :
  cover property (@(posedge clk) disable iff (!rst_n) slot_v == '1);

  // ---- Trackers held by I/O ------------------------------------------------------------
  // Counted from the tracker traffic alone: a write holds its tracker from
  // admit to release, a read from admit to free.
  tid_mask_t                 wr_held;
  tid_mask_t                 rd_held;
  tid_mask_t                 wr_ended;
  logic      [IO_SLOT_W+1:0] held_count;

  assign wr_ended = tid_bit(rel_valid[0], rel_tid[0]) | tid_bit(rel_valid[1], rel_tid[1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_held <= '0;
      rd_held <= '0;
    end else begin
      wr_held <= (wr_held & ~wr_ended) | tid_bit(trk_admit && trk_opcode != OP_IO_READ, trk_tid);
      rd_held <= (rd_held & ~tid_bit(
          trk_free_valid, trk_free_tid
      )) | tid_bit(
          trk_admit && trk_opcode == OP_IO_READ, trk_tid
      );
    end
  end

  assign held_count = (IO_SLOT_W + 2)'($countones(wr_held | rd_held));

  a_trk_count :
  assert property (@(posedge clk) disable iff (!rst_n) held_count <= (IO_SLOT_W + 2)'(IO_TRK_MAX))
  else $error("hk_io: %0d trackers admitted to I/O and not yet released", held_count);

  a_admit_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) trk_admit |-> ((wr_held | rd_held) & tid_bit(
      1'b1, trk_tid
  )) == '0)
  else $error("hk_io: tracker %0d admitted while I/O still holds it", trk_tid);

  // ---- Write visibility ---------------------------------------------------------------
  io_mask_t b_sent;
  io_mask_t rel_hit;
  logic     b_fire;
  logic     b_due;

  assign b_fire = bvalid && bready;

  always_comb begin
    for (int i = 0; i < IO_SLOTS; i++) begin
      rel_hit[i] = placed[i] && ((rel_valid[0] && rel_tid[0] == slot_tid[i])
          || (rel_valid[1] && rel_tid[1] == slot_tid[i]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_sent <= '0;
    end else begin
      for (int i = 0; i < IO_SLOTS; i++) begin
        if (awvalid && awready && aw_m[i]) b_sent[i] <= 1'b0;
        else if (b_fire && b_slot == io_slot_t'(i)) b_sent[i] <= 1'b1;
      end
    end
  end

  // A visible write whose older same-ID writes have sent B is loaded into an
  // idle B register at once, whether or not its tracker is released
  always_comb begin
    b_due = 1'b0;
    for (int i = 0; i < IO_SLOTS; i++) begin
      logic older_open;
      older_open = 1'b0;
      for (int j = 0; j < IO_SLOTS; j++) begin
        if (slot_v[j] && slot_wr[j] && !b_sent[j] && slot_id[j] == slot_id[i] && older(
                stamp[j], stamp[i]
            ))
          older_open = 1'b1;
      end
      if (slot_v[i] && slot_wr[i] && data_in[i] && visible[i] && !b_started[i] && !older_open)
        b_due = 1'b1;
    end
  end

  a_b_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) b_due && !bvalid |-> b_load)
  else $error("hk_io: B of a visible write held back");

  io_mask_t bad_m;

  always_comb begin
    for (int i = 0; i < IO_SLOTS; i++) bad_m[i] = slot_burst[i].bad;
  end

  a_visible_placed :
  assert property (@(posedge clk) disable iff (!rst_n) (visible & slot_v & ~placed & ~bad_m) == '0)
  else $error("hk_io: write visible before it holds a tracker");

  for (genvar i = 0; i < IO_SLOTS; i++) begin : g_slot
    a_free_after_b :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_v[i] && slot_wr[i] && !b_sent[i] && !(b_fire && b_slot == io_slot_t'(i))
        |=> slot_v[i])
    else $error("hk_io: write slot %0d freed before its B", i);

    a_free_after_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_v[i] && slot_wr[i] && !released[i] && !rel_hit[i] |=> slot_v[i])
    else $error("hk_io: write slot %0d freed before its tracker's release", i);

    a_stash_write_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_v[i] && stashing[i] |-> slot_wr[i] && !slot_burst[i].bad)
    else $error("hk_io: slot %0d stashes as a read or a refused burst", i);
  end

  // ---- Stash requests ------------------------------------------------------------------
  logic aw_asked_q;
  logic aw_kept_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_asked_q <= 1'b0;
      aw_kept_q  <= 1'b0;
    end else begin
      aw_asked_q <= awvalid && awready && awuser_valid;
      aw_kept_q  <= awvalid && awready && awuser_valid && stash_enable && !aw_bad;
    end
  end

  a_drop_io :
  assert property (@(posedge clk) disable iff (!rst_n) drop_io == (aw_asked_q && !aw_kept_q))
  else $error("hk_io: stash drop pulse %0d for a write that asked %0d", drop_io, aw_asked_q);

  // ---- Stash cover points ---------------------------------------------------------------
  logic slot_kept;
  logic successor_early;

  always_comb begin
    slot_kept       = 1'b0;
    successor_early = 1'b0;
    for (int i = 0; i < IO_SLOTS; i++) begin
      if (slot_v[i] && stashing[i] && b_sent[i] && !released[i]) slot_kept = 1'b1;
      if (req_load && slot_wr[req_pick] && slot_v[i] && slot_wr[i] && visible[i] && !released[i]
          && slot_id[i] == slot_id[req_pick] && older(
              stamp[i], stamp[req_pick]
          ))
        successor_early = 1'b1;
    end
  end

  c_stash_slot_kept :
  cover property (@(posedge clk) disable iff (!rst_n) slot_kept);

  c_stash_successor_early :
  cover property (@(posedge clk) disable iff (!rst_n) successor_early);

  c_stash_drop_io :
  cover property (@(posedge clk) disable iff (!rst_n) drop_io);

  // ---- Classes --------------------------------------------------------------------------
  // The class is taken from the map in the handshake cycle and kept per slot
  // here, apart from the design's own copy.
  typedef logic [(1 << CLS_W)-1:0] cls_mask_t;

  qos_t      exp_qos [IO_SLOTS];
  cls_t      exp_cls [IO_SLOTS];
  cls_mask_t ok_m;
  cls_mask_t ok_q;
  logic      ok_held;

  always_ff @(posedge clk) begin
    for (int i = 0; i < IO_SLOTS; i++) begin
      if (arvalid && arready && ar_m[i]) begin
        exp_qos[i] <= arqos;
        exp_cls[i] <= qos_map[arqos];
      end
      if (awvalid && awready && aw_m[i]) begin
        exp_qos[i] <= awqos;
        exp_cls[i] <= qos_map[awqos];
      end
    end
  end

  always_comb begin
    ok_m = '0;
    for (int c = 0; c < NUM_CLS; c++) ok_m[c] = cls_ok[c];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) ok_q <= '0;
    else ok_q <= ok_m;
  end

  assign ok_held = ok_m == ok_q;

  a_req_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_req_valid |-> trk_req_cls == exp_cls[trk_req_slot])
  else
    $error(
        "hk_io: slot %0d offered in class %0d, mapped to %0d at its handshake",
        trk_req_slot,
        trk_req_cls,
        exp_cls[trk_req_slot]
    );

  a_req_qos :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_req_valid |-> trk_req_qos == exp_qos[trk_req_slot])
  else $error("hk_io: slot %0d offered with QoS %0d", trk_req_slot, trk_req_qos);

  a_req_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) trk_req_valid |-> ok_m[trk_req_cls])
  else
    $error(
        "hk_io: slot %0d offered in class %0d, which may not proceed", trk_req_slot, trk_req_cls
    );

  // ---- Choice among classes -------------------------------------------------------------
  // An operation is ready when its class is allowed, it has no tracker yet
  // and the same-ID rules let it ask: a read once every older read with its ID
  // has its tracker, a write once its data is in and every older write with
  // its ID is visible. The offered operation counts as having its tracker in
  // the cycle of its admit.
  io_mask_t entered;
  io_mask_t rd_ready;
  io_mask_t wr_ready;
  logic     any_ready;
  logic     rd_passed;
  logic     rd_id_early;

  always_comb begin
    for (int i = 0; i < IO_SLOTS; i++) begin
      entered[i] = placed[i] || (trk_admit && trk_req_slot == io_slot_t'(i));
    end
    for (int i = 0; i < IO_SLOTS; i++) begin
      logic rd_open;
      logic wr_open;
      rd_open = 1'b0;
      wr_open = 1'b0;
      for (int j = 0; j < IO_SLOTS; j++) begin
        if (slot_v[j] && !slot_wr[j] && !bad_m[j] && !entered[j] && slot_id[j] == slot_id[i]
            && older(
                stamp[j], stamp[i]
            ))
          rd_open = 1'b1;
        if (slot_v[j] && slot_wr[j] && !visible[j] && slot_id[j] == slot_id[i] && older(
                stamp[j], stamp[i]
            ))
          wr_open = 1'b1;
      end
      rd_ready[i] = slot_v[i] && !slot_wr[i] && !bad_m[i] && !entered[i] && ok_m[exp_cls[i]]
          && !rd_open;
      wr_ready[i] = slot_v[i] && slot_wr[i] && !bad_m[i] && !entered[i] && data_in[i]
          && ok_m[exp_cls[i]] && !wr_open;
    end
    any_ready   = (rd_ready | wr_ready) != '0;
    rd_passed   = 1'b0;
    rd_id_early = 1'b0;
    for (int j = 0; j < IO_SLOTS; j++) begin
      if (req_load && !slot_wr[req_pick] && rd_ready[j] && older(stamp[j], stamp[req_pick]))
        rd_passed = 1'b1;
      if (req_load && !slot_wr[req_pick] && slot_v[j] && !slot_wr[j] && !bad_m[j] && !entered[j]
          && slot_id[j] == slot_id[req_pick] && older(
              stamp[j], stamp[req_pick]
          ))
        rd_id_early = 1'b1;
    end
  end

  a_pick_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) req_load |-> ok_m[exp_cls[req_pick]])
  else
    $error(
        "hk_io: slot %0d picked in class %0d, which may not proceed", req_pick, exp_cls[req_pick]
    );

  a_read_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_passed)
  else $error("hk_io: read of slot %0d picked ahead of an older read that may proceed", req_pick);

  a_read_id_order :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_id_early)
  else $error("hk_io: read of slot %0d asks before an older read with its ID", req_pick);

  // No class holds back another. With the port free and an operation ready,
  // an operation is offered in the next cycle unless the allowed classes
  // changed.
  a_class_not_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      any_ready && !trk_req_valid |=> trk_req_valid || !ok_held)
  else $error("hk_io: an operation of an allowed class was left waiting with the port free");

  // ---- Waiting operations per class -------------------------------------------------------
  // The flags give, a cycle late, the classes with an operation that would be
  // ready if its class were allowed, and never drop while its offer is
  // withdrawn. An offered operation's class is among them.
  logic wait_exp   [NUM_CLS];
  logic wait_q     [NUM_CLS];
  logic wait_live;
  logic wait_match;

  always_comb begin
    for (int c = 0; c < NUM_CLS; c++) wait_exp[c] = 1'b0;
    for (int i = 0; i < IO_SLOTS; i++) begin
      logic rd_open;
      logic wr_open;
      rd_open = 1'b0;
      wr_open = 1'b0;
      for (int j = 0; j < IO_SLOTS; j++) begin
        if (slot_v[j] && !slot_wr[j] && !bad_m[j] && !entered[j] && slot_id[j] == slot_id[i]
            && older(
                stamp[j], stamp[i]
            ))
          rd_open = 1'b1;
        if (slot_v[j] && slot_wr[j] && !visible[j] && slot_id[j] == slot_id[i] && older(
                stamp[j], stamp[i]
            ))
          wr_open = 1'b1;
      end
      if (slot_v[i] && !bad_m[i] && !entered[i] && (slot_wr[i] ? data_in[i] && !wr_open : !rd_open))
        wait_exp[exp_cls[i]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    wait_live <= rst_n;
    for (int c = 0; c < NUM_CLS; c++) wait_q[c] <= wait_exp[c];
  end

  always_comb begin
    wait_match = 1'b1;
    for (int c = 0; c < NUM_CLS; c++) if (cls_wait[c] != wait_q[c]) wait_match = 1'b0;
  end

  a_cls_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_live |-> wait_match)
  else $error("hk_io: per-class wait flags differ from the operations ready to ask");

  a_offer_waits :
  assert property (@(posedge clk) disable iff (!rst_n) trk_req_valid |-> cls_wait[trk_req_cls])
  else
    $error("hk_io: slot %0d offered while its class %0d shows no wait", trk_req_slot, trk_req_cls);

  // A blocked class's operation is passed by another class's
  logic class_passed;

  always_comb begin
    class_passed = 1'b0;
    for (int j = 0; j < IO_SLOTS; j++) begin
      if (req_load && slot_v[j] && !bad_m[j] && !entered[j] && !ok_m[exp_cls[j]] && older(
              stamp[j], stamp[req_pick]
          ))
        class_passed = 1'b1;
    end
  end

  c_class_passed :
  cover property (@(posedge clk) disable iff (!rst_n) class_passed);

  // An offer taken back when its class stops being allowed
  logic offer_q;

  always_ff @(posedge clk) begin
    if (!rst_n) offer_q <= 1'b0;
    else offer_q <= trk_req_valid && !trk_admit;
  end

  c_offer_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n) offer_q && !trk_req_valid);

endmodule
