// ============================================================================
// hk_tracker.sv  Transaction trackers, line CAM and wait lists
// ============================================================================

module hk_tracker
  import hk_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
           hk_req_if.dst    req,
           hk_lookup_if.trk lookup,
           hk_busy_if.trk   busy,
           hk_trk_if.trk    trk,
           hk_atom_if.trk   atom,
           hk_io_trk_if.trk io,
           hk_qos_if.trk    qos,
           hk_msg_if.src    rsp_out,
           hk_err_if.src    err,
    output logic            alloc_valid,
    output tid_t            alloc_tid
);

  typedef enum logic [2:0] {
    PH_WAIT    = 3'd0,
    PH_READY   = 3'd1,
    PH_ISSUED  = 3'd2,
    PH_ACTIVE  = 3'd3,
    PH_PARKED  = 3'd4,
    PH_INSTALL = 3'd5
  } phase_e;


  function automatic way_mask_t way_bit(way_t w);
    return way_mask_t'(1) << w;
  endfunction

  // ---- Entry state ----------------------------------------------------------
  tid_mask_t        ent_v;
  line_t            line_q     [NUM_TRK];
  opcode_e          opcode_q   [NUM_TRK];
  agent_t           src_q      [NUM_TRK];
  txn_t             txn_q      [NUM_TRK];
  atom_op_e         atom_q     [NUM_TRK];
  logic       [2:0] word_q     [NUM_TRK];
  tid_t             next_q     [NUM_TRK];
  tid_mask_t        tail_q;
  phase_e           phase_q    [NUM_TRK];
  tid_mask_t        hold_v;
  set_t             hold_set_q [NUM_TRK];
  way_t             hold_way_q [NUM_TRK];
  tid_mask_t        claim_v;
  set_t             claim_set_q[NUM_TRK];
  way_t             claim_way_q[NUM_TRK];
  tid_mask_t        inst_q;
  tid_mask_t        io_q;
  tid_mask_t        walk_q;
  tid_mask_t        pass_q;
  stash_req_t       stash_q    [NUM_TRK];
  qos_t             qos_q      [NUM_TRK];
  tid_mask_t        part_q;
  cls_t             cls_q      [NUM_TRK];
  tid_t             aux_q      [NUM_TRK];
  ack_cnt_t         ack_q      [NUM_TRK];
  tid_mask_t        ack_zero_q;

  // The install flag of a recall is written a cycle after its allocation,
  // which keeps the recall CAM off its enables. Nothing reads it earlier.
  tid_mask_t        rec_late_m;
  tid_mask_t        new_late_m;
  logic             rec_inst_q;
  logic             rec_walk_q;

  trk_cnt_t         gen_free;
  logic             pend_v;
  tid_t             pend_tid;
  logic             wake_v;
  set_t             wake_set;
  logic             n_kill_q;

  tid_mask_t        wait_m;
  tid_mask_t        ready_m;
  tid_mask_t        parked_m;
  tid_mask_t        wake_m;

  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      wait_m[i]   = ent_v[i] & (phase_q[i] == PH_WAIT);
      ready_m[i]  = ent_v[i] & (phase_q[i] == PH_READY);
      parked_m[i] = ent_v[i] & (phase_q[i] == PH_PARKED);
    end
  end

  // ---- Free trackers --------------------------------------------------------
  // Requests take the lowest free general tracker and recalls the highest, so
  // both can allocate in one cycle.
  tid_mask_t free_m;
  tid_t      gen_lo;

  // An I/O read keeps its tracker after its release, until its data has left
  // on R and the I/O unit frees it.
  tid_mask_t io_keep;

  assign free_m = ~ent_v & ~io_keep;

  always_comb begin
    gen_lo = '0;
    for (int i = NUM_GEN_TRK - 1; i >= 0; i--) if (free_m[i]) gen_lo = tid_t'(i);
  end

  // The same choice one-hot, formed beside the index rather than decoded from it
  tid_mask_t gen_free_m;
  tid_mask_t gen_lo_m;

  assign gen_free_m = free_m & GEN_TRK_MASK;
  assign gen_lo_m   = gen_free_m & ~(tid_spread_up(gen_free_m) << 1);

  // ---- Releases -------------------------------------------------------------
  // A general tracker of an agent request or an I/O operation ends its
  // class's hold when it is freed: at its release, or at the I/O free for an
  // I/O read. A recall on a general tracker is held by no class.
  hk_retry_if rty ();

  tid_mask_t rel_m;
  tid_mask_t succ_m;
  trk_cnt_t  rel_gen;

  always_comb begin
    rel_m   = '0;
    succ_m  = '0;
    rel_gen = trk_cnt_t'(io.free_valid);
    for (int k = 0; k < 2; k++) begin
      rty.rel_valid[k] = 1'b0;
      rty.rel_io[k]    = io_q[trk.rel_tid[k]];
      rty.rel_cls[k]   = cls_q[trk.rel_tid[k]];
      if (trk.rel_valid[k]) begin
        rel_m = rel_m | tid_bit(1'b1, trk.rel_tid[k]);
        if (!tail_q[trk.rel_tid[k]]) succ_m = succ_m | tid_bit(1'b1, next_q[trk.rel_tid[k]]);
        if (int'(trk.rel_tid[k]) < NUM_GEN_TRK && !io_keep[trk.rel_tid[k]])
          rel_gen = rel_gen + 1'b1;
        rty.rel_valid[k] = part_q[trk.rel_tid[k]] & ~io_keep[trk.rel_tid[k]];
      end
    end
    rty.rel_valid[2] = io.free_valid;
    rty.rel_io[2]    = 1'b1;
    rty.rel_cls[2]   = cls_q[io.free_tid];
  end

  // ---- Request CAM ----------------------------------------------------------
  // Cycle-1 path: only the tail select and the hit OR follow the compare.
  line_t      req_line;
  logic       req_fire;
  logic       req_alloc;
  logic       req_hit;
  logic       n_fire;
  tid_mask_t  req_match;
  tid_mask_t  req_tail;
  opcode_e    new_opcode;
  agent_t     new_src;
  txn_t       new_txn;
  stash_req_t new_stash;

  // ---- I/O operations on the request port -----------------------------------
  // An I/O operation takes the port in a cycle without a request, or, after
  // waiting IO_WAIT_MAX cycles with a tracker available to it, from a request
  // that is then held off for the cycle. A cycle in which a waiting operation
  // may take a tracker counts before its offer is up, because the offer
  // follows shared_ok by a cycle and the turn holds grants back from then on.
  localparam int IO_WAIT_W = 4;
  localparam logic [IO_WAIT_W-1:0] IO_WAIT_MAX = '1;

  logic                 io_take;
  logic                 io_steal;
  logic                 io_alloc;
  logic [IO_WAIT_W-1:0] io_wait;

  // A pass that holds a recall tracker holds the port in P4 and P5, so no
  // request is allocated under its decision and none pends into it.
  logic                 req_hold;

  assign io_steal = io.req_valid & rty.io_ok & (io_wait == IO_WAIT_MAX);
  assign io_take  = io.req_valid & rty.io_ok & ~pend_v & ~req_hold
      & (io_steal | ~(req.valid & rty.req_ready));
  assign io_alloc = rty.io_admit;

  always_ff @(posedge clk) begin
    if (!rst_n || !(io.req_valid || rty.io_want_ok) || io_take) io_wait <= '0;
    else if ((io.req_valid ? rty.io_ok : rty.io_want_ok) && io_wait != IO_WAIT_MAX)
      io_wait <= io_wait + 1'b1;
  end

  assign io.admit       = io_alloc;
  assign io.tid         = gen_lo;
  assign rty.io_cls     = io.req_cls;
  assign rty.io_valid   = io_take;

  assign req_line       = io_take ? io.req_line : addr_line(req.hdr.addr);
  assign new_opcode     = io_take ? io.req_opcode : req.hdr.opcode;
  assign new_src        = io_take ? agent_t'(io.req_slot) : req.hdr.src;
  assign new_txn        = io_take ? '0 : req.hdr.txn;
  assign new_stash      = io_take ? io.req_stash : '0;
  assign req.ready      = rty.req_ready & ~pend_v & ~io_steal & ~req_hold;
  assign req_fire       = req.valid & req.ready;
  assign req_alloc      = rty.admit | io_alloc;
  assign n_fire         = req_alloc & lookup.n_take;

  assign rty.req_valid  = req_fire;
  assign rty.req_bad    = req.bad;
  assign rty.req_credit = req.hdr.credit;
  assign rty.req_cls    = req.hdr.cls;
  assign rty.req_src    = req.hdr.src;
  assign rty.req_txn    = req.hdr.txn;
  assign rty.req_addr   = req.hdr.addr;
  assign rty.gen_free   = gen_free;
  assign rty.gen_rel    = rel_gen;

  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      req_match[i] = ent_v[i] & ~rel_m[i] & (line_q[i] == req_line);
    end
  end

  assign req_tail = req_match & tail_q;
  assign req_hit  = |req_match;

  // ---- Recall and claim CAM -------------------------------------------------
  // A recall is refused when any tracker holds its line, including one being
  // released in this cycle and the request being allocated in this cycle.
  line_t     cam_line;
  tid_mask_t cam_match;
  tid_mask_t head_m;
  logic      rc_hit;
  logic      rc_same;
  logic      cl_head;
  logic      rec_gen;
  tid_t      rec_tid;
  tid_mask_t rec_cand;
  logic      rec_avail;
  logic      rc_fit;
  logic      rc_ok;
  logic      cl_valid;
  logic      cl_fit;
  logic      cl_ok;
  logic      wk_same;
  logic      wk_hit;
  logic      wk_fit;
  logic      wk_now;
  logic      wk_queue;
  logic      rec_fit;
  logic      rec_port;
  logic      rel_hold;
  logic      rec_active;
  logic      rec_behind;
  logic      rec_alloc;
  logic      link_to_recall;
  tid_t      head_next;
  logic      head_tail;

  assign cam_line = trk.rc_valid ? trk.rc_line : trk.wk_valid ? trk.wk_line : trk.cl_line;

  // The line is searched in P4, from the pipeline's victim choice, and the
  // result is registered so the P5 decisions start at flops. The lines
  // written into a request and a recall tracker in the search cycle are
  // compared as well, and replace those trackers' results.
  tid_mask_t vic_match_q;
  logic      new_same;
  logic      rec_same;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vic_match_q <= '0;
      new_same    <= 1'b0;
      rec_same    <= 1'b0;
    end else begin
      for (int i = 0; i < NUM_TRK; i++) vic_match_q[i] <= line_q[i] == busy.vic_line;
      new_same <= req_line == busy.vic_line;
      rec_same <= cam_line == busy.vic_line;
    end
  end

  tid_mask_t old_match;
  tid_mask_t fresh_new;
  tid_mask_t fresh_rec;
  logic      head_any;
  logic      head_rel;

  assign old_match = ent_v & vic_match_q & ~new_late_m & ~rec_late_m;
  assign fresh_new = ent_v & new_late_m;
  assign fresh_rec = ent_v & rec_late_m;

  always_comb begin
    head_next = '0;
    for (int i = 0; i < NUM_TRK; i++) begin
      cam_match[i] = old_match[i] | (fresh_new[i] & new_same) | (fresh_rec[i] & rec_same);
      head_m[i]    = cam_match[i] & ~wait_m[i];
      if (head_m[i]) head_next = head_next | next_q[i];
    end
  end

  // The refusals are formed from the three kinds of match apart, so the two
  // late compares do not fan out to every tracker on the way to them.
  assign head_any = |(old_match & ~wait_m) | (new_same & |(fresh_new & ~wait_m))
      | (rec_same & |(fresh_rec & ~wait_m));
  assign head_rel = |(old_match & ~wait_m & rel_m) | (new_same & |(fresh_new & ~wait_m & rel_m))
      | (rec_same & |(fresh_rec & ~wait_m & rel_m));

  assign head_tail = |(head_m & tail_q);
  assign rc_same = req_alloc & (req_line == trk.rc_line);
  assign rc_hit = |old_match | (new_same & |fresh_new) | (rec_same & |fresh_rec) | rc_same;
  assign cl_head = head_any & ~head_rel;

  assign rc_fit = trk.rc_valid & ~rc_hit;
  assign rc_ok = rc_fit & rec_avail;
  assign cl_valid = trk.cl_valid;
  assign cl_fit = cl_valid & ~trk.rc_valid & cl_head;
  assign cl_ok = cl_fit & rec_avail;

  // A walk recall starts at once on an idle line, or queues behind the head
  // as a claim does. The walk chose the line from the filter, so the head
  // hits when it looks up and needs no recall tracker of its own. A request
  // allocated on an idle line in this cycle is not in the CAM yet, so it
  // refuses both.
  assign wk_same = req_alloc & (req_line == trk.wk_line);
  assign wk_hit = |cam_match | wk_same;
  assign wk_fit = ~wk_hit | cl_head;
  assign wk_now = trk.wk_valid & ~wk_hit & rec_avail;
  assign wk_queue = trk.wk_valid & cl_head & rec_avail;
  assign rec_active = rc_ok | wk_now;
  assign rec_behind = cl_ok | wk_queue;
  assign rec_alloc = rec_active | rec_behind;

  // A request on the claimed line whose head is also its tail links behind the
  // new recall instead of the head.
  assign link_to_recall = req_alloc & rec_behind & |(head_m & req_tail);

  // ---- Recall queue ---------------------------------------------------------
  // A pass that could take a recall tracker but for its availability is
  // refused for want of one. A refusal because the line's head is released,
  // or a request for the line allocated, in the decision cycle counts as the
  // same, since a pass that holds a tracker holds both off.
  assign rec_fit = rc_fit | cl_fit | (trk.wk_valid & wk_fit);
  assign rec_port = (trk.rc_valid & (head_rel | rc_same)) | (cl_valid & ~trk.rc_valid & head_rel)
      | (trk.wk_valid & ~wk_fit);

  hk_tracker_recall u_recall (
      .clk      (clk),
      .rst_n    (rst_n),
      .free_m   (free_m),
      .parked_m (parked_m[NUM_GEN_TRK-1:0]),
      .wake_m   (wake_m[NUM_GEN_TRK-1:0]),
      .gen_ok   (rty.gen_ok),
      .pend_v   (pend_v),
      .rel_valid(trk.rel_valid),
      .rel_tid  (trk.rel_tid),
      .q_valid  (busy.q_valid),
      .q_req    (busy.q_req),
      .q_walk   (busy.q_walk),
      .q_tid    (busy.q_tid),
      .fit      (rec_fit),
      .port     (rec_port),
      .need     (trk.tk_need),
      .park     (trk.tk_park),
      .rec_alloc(rec_alloc),
      .avail    (rec_avail),
      .rec_tid  (rec_tid),
      .rec_cand (rec_cand),
      .rec_gen  (rec_gen),
      .req_hold (req_hold),
      .rel_hold (rel_hold)
  );

  assign rty.rec_gen = rec_alloc & rec_gen;

  assign trk.rc_ok = rc_ok;
  assign trk.rc_tid = rec_tid;
  assign trk.cl_ok = cl_ok;
  assign trk.wk_ok = wk_now | wk_queue;
  assign trk.wk_queued = wk_queue;
  assign trk.rel_hold = rel_hold;

  // ---- Allocation pulse -----------------------------------------------------
  // A recall allocated with a request in one cycle pulses first, and the
  // request's pulse follows in the next cycle while new requests are held off.
  always_comb begin
    alloc_valid = 1'b0;
    alloc_tid   = '0;
    if (rec_alloc) begin
      alloc_valid = 1'b1;
      alloc_tid   = rec_tid;
    end else if (pend_v) begin
      alloc_valid = 1'b1;
      alloc_tid   = pend_tid;
    end else if (req_alloc) begin
      alloc_valid = 1'b1;
      alloc_tid   = gen_lo;
    end
  end

  assign atom.opnd_valid = rty.admit & (req.hdr.opcode == OP_ATOMIC);
  assign atom.opnd_tid   = gen_lo;
  assign atom.opnd       = req.opnd;

  // ---- Operation masks ------------------------------------------------------
  tid_mask_t new_m;
  tid_mask_t rec_m;
  tid_mask_t take_m;
  tid_mask_t hold_m;
  tid_mask_t claim_m;
  tid_mask_t replay_m;
  tid_mask_t park_m;
  tid_mask_t inst_m;
  tid_mask_t aux_m;
  tid_mask_t pass_m;
  tid_mask_t wake_set_m;
  logic      q_valid;
  logic      q_fire;
  logic      cand_valid;
  tid_t      cand_tid;

  assign new_m    = req_alloc ? gen_lo_m : '0;
  assign rec_m    = rec_alloc ? rec_cand : '0;
  assign take_m   = tid_bit(q_fire, cand_tid);
  assign hold_m   = tid_bit(trk.hold_valid, trk.hold_tid);
  assign claim_m  = tid_bit(cl_ok, trk.cl_tid);
  assign replay_m = tid_bit(trk.replay_valid, trk.replay_tid);
  assign park_m   = tid_bit(trk.park_valid, trk.park_tid);
  assign inst_m   = tid_bit(trk.inst_valid, trk.inst_tid);
  assign aux_m    = tid_bit(trk.inst_valid, trk.inst_aux);
  assign pass_m   = tid_bit(trk.rel_pass_valid, trk.rel_pass_tid);

  // ---- Parking --------------------------------------------------------------
  // A resolved claim wakes its set one cycle later. A miss parking in that
  // cycle is woken at once, so no wake-up is lost.
  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      wake_set_m[i] = wake_v & (line_set(line_q[i]) == wake_set);
      wake_m[i] = wake_v & parked_m[i] & (line_set(line_q[i]) == wake_set);
    end
  end


  // ---- Entry control --------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ent_v   <= '0;
      tail_q  <= '0;
      hold_v  <= '0;
      claim_v <= '0;
      inst_q  <= '0;
      io_q    <= '0;
      part_q  <= '0;
      io_keep <= '0;
      walk_q  <= '0;
      pass_q  <= '0;
      for (int i = 0; i < NUM_TRK; i++) begin
        next_q[i]  <= '0;
        phase_q[i] <= PH_WAIT;
      end
    end else begin
      for (int i = 0; i < NUM_TRK; i++) begin
        // Valid and kind
        if (new_m[i] || rec_m[i]) begin
          ent_v[i] <= 1'b1;
        end else if (rel_m[i]) begin
          ent_v[i] <= 1'b0;
        end

        // Wait list links
        if (new_m[i]) begin
          tail_q[i] <= 1'b1;
        end else if (rec_m[i]) begin
          if (rec_active) begin
            tail_q[i] <= 1'b1;
          end else begin
            next_q[i] <= link_to_recall ? gen_lo : head_next;
            tail_q[i] <= ~link_to_recall & head_tail;
          end
        end else if (rec_behind && head_m[i]) begin
          next_q[i] <= rec_tid;
          tail_q[i] <= 1'b0;
        end else if (req_alloc && req_tail[i]) begin
          next_q[i] <= gen_lo;
          tail_q[i] <= 1'b0;
        end

        // Phase
        if (new_m[i]) begin
          phase_q[i] <= req_hit ? PH_WAIT : (n_fire ? PH_ISSUED : PH_READY);
        end else if (rec_m[i]) begin
          phase_q[i] <= rec_active ? PH_ACTIVE : PH_WAIT;
        end else if (succ_m[i]) begin
          phase_q[i] <= PH_READY;
        end else if (take_m[i]) begin
          phase_q[i] <= PH_ISSUED;
        end else if (replay_m[i] || pass_m[i]) begin
          phase_q[i] <= PH_READY;
        end else if (park_m[i]) begin
          phase_q[i] <= wake_set_m[i] ? PH_READY : PH_PARKED;
        end else if (claim_m[i]) begin
          phase_q[i] <= PH_INSTALL;
        end else if (inst_m[i] || aux_m[i] || hold_m[i]) begin
          phase_q[i] <= PH_ACTIVE;
        end else if (wake_m[i]) begin
          phase_q[i] <= PH_READY;
        end

        // Way hold
        if (new_m[i] || rec_m[i] || rel_m[i]) hold_v[i] <= 1'b0;
        else if (hold_m[i]) hold_v[i] <= 1'b1;

        // Claim and install pass
        if (new_m[i] || rec_m[i] || rel_m[i] || aux_m[i]) claim_v[i] <= 1'b0;
        else if (claim_m[i]) claim_v[i] <= 1'b1;

        if (rec_late_m[i]) inst_q[i] <= rec_inst_q;
        else if (rel_m[i] || inst_m[i]) inst_q[i] <= 1'b0;

        // I/O operations and class holds
        if (new_m[i]) io_q[i] <= io_alloc;
        else if (rec_m[i]) io_q[i] <= 1'b0;

        if (new_m[i]) part_q[i] <= 1'b1;
        else if (rec_m[i]) part_q[i] <= 1'b0;

        if (new_m[i] && io_alloc && io.req_opcode == OP_IO_READ) io_keep[i] <= 1'b1;
        else if (io.free_valid && io.free_tid == tid_t'(i)) io_keep[i] <= 1'b0;
        if (rec_late_m[i]) walk_q[i] <= rec_walk_q;
        else if (rel_m[i]) walk_q[i] <= 1'b0;

        // Release pass of a stash
        if (pass_m[i]) pass_q[i] <= 1'b1;
        else if (rel_m[i] || hold_m[i]) pass_q[i] <= 1'b0;
      end
    end
  end

  // ---- Entry payload --------------------------------------------------------
  // The free tracker a recall would take is written in every cycle, whether
  // or not the recall is allocated, so the recall CAM stays off the enables.
  // A free tracker's fields are never read.
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_TRK; i++) begin
      if (new_m[i]) begin
        line_q[i]   <= req_line;
        opcode_q[i] <= new_opcode;
        src_q[i]    <= new_src;
        txn_q[i]    <= new_txn;
        atom_q[i]   <= req.hdr.atom_op;
        word_q[i]   <= req.hdr.addr[5:3];
        stash_q[i]  <= new_stash;
        qos_q[i]    <= io_take ? io.req_qos : req.hdr.qos;
        cls_q[i]    <= io_take ? io.req_cls : req.hdr.cls;
      end else if (rec_cand[i]) begin
        line_q[i]   <= cam_line;
        opcode_q[i] <= OP_NONE;
        src_q[i]    <= '0;
        txn_q[i]    <= '0;
        atom_q[i]   <= ATOM_ADD;
        word_q[i]   <= '0;
        stash_q[i]  <= '0;
        qos_q[i]    <= qos.mem_qos;
        aux_q[i]    <= trk.cl_tid;
      end

      if (hold_m[i]) begin
        hold_set_q[i] <= trk.hold_set;
        hold_way_q[i] <= trk.hold_way;
      end

      if (claim_m[i]) begin
        claim_set_q[i] <= trk.cl_set;
        claim_way_q[i] <= trk.cl_way;
      end
    end
  end

  // ---- Counters and pending events ------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_late_m <= '0;
      new_late_m <= '0;
    end else begin
      rec_late_m <= rec_m;
      new_late_m <= new_m;
    end
  end

  always_ff @(posedge clk) begin
    if (rec_alloc) begin
      rec_inst_q <= cl_ok;
      rec_walk_q <= wk_queue;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_free <= trk_cnt_t'(NUM_GEN_TRK);
      pend_v   <= 1'b0;
      pend_tid <= '0;
      wake_v   <= 1'b0;
      wake_set <= '0;
      n_kill_q <= 1'b0;
    end else begin
      gen_free <= gen_free + rel_gen - trk_cnt_t'(req_alloc) - trk_cnt_t'(rec_alloc && rec_gen);
      pend_v   <= rec_alloc & req_alloc;
      pend_tid <= gen_lo;
      wake_v   <= trk.inst_valid;
      wake_set <= claim_set_q[trk.inst_aux];
      n_kill_q <= n_fire & req_hit;
    end
  end

  // ---- Ack counters ---------------------------------------------------------
  // A load and a decrement of one tracker in one cycle apply in that order. A
  // counter is cleared when its tracker is released rather than when it is
  // allocated, which keeps the recall CAM off the counters.
  ack_cnt_t ack_base [NUM_TRK];
  ack_cnt_t ack_dec_n[NUM_TRK];

  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      ack_base[i]  = ack_q[i];
      ack_dec_n[i] = '0;
      if (rel_m[i]) ack_base[i] = '0;
      else if (trk.ack_load_valid && int'(trk.ack_load_tid) == i) ack_base[i] = trk.ack_cnt;
      for (int k = 0; k < 2; k++) begin
        if (trk.ack_dec_valid[k] && int'(trk.ack_dec_tid[k]) == i)
          ack_dec_n[i] = ack_dec_n[i] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_zero_q <= '1;
      for (int i = 0; i < NUM_TRK; i++) ack_q[i] <= '0;
    end else begin
      for (int i = 0; i < NUM_TRK; i++) begin
        ack_q[i]      <= ack_base[i] - ack_dec_n[i];
        ack_zero_q[i] <= ack_base[i] == ack_dec_n[i];
      end
    end
  end

  assign trk.ack_zero = ack_zero_q;

  // ---- Lookup issue ---------------------------------------------------------
  logic      cand_load;
  tid_t      next_tid;
  tid_mask_t next_m;
  lk_op_t    next_op;
  lk_op_t    q_op_q;
  logic      next_inst;
  logic      next_io;
  logic      next_walk;
  logic      next_pass;
  way_t      next_way;
  tid_t      next_aux;

  hk_tracker_issue u_issue (
      .clk       (clk),
      .rst_n     (rst_n),
      .new_valid (req_alloc),
      .new_tid   (gen_lo),
      .rec_valid (rec_alloc),
      .rec_tid   (rec_tid),
      .ready     (ready_m),
      .take      (q_fire),
      .cand_valid(cand_valid),
      .cand_tid  (cand_tid),
      .cand_load (cand_load),
      .next_tid  (next_tid),
      .next_m    (next_m)
  );

  // The next tracker's fields are selected by its one-hot register.
  always_comb begin
    next_op   = '0;
    next_inst = 1'b0;
    next_io   = 1'b0;
    next_walk = 1'b0;
    next_pass = 1'b0;
    next_way  = '0;
    next_aux  = '0;
    for (int i = 0; i < NUM_TRK; i++) begin
      if (next_m[i]) begin
        next_inst      = next_inst | inst_q[i];
        next_io        = next_io | io_q[i];
        next_walk      = next_walk | walk_q[i];
        next_pass      = next_pass | pass_q[i];
        next_way       = next_way | hold_way_q[i];
        next_aux       = next_aux | aux_q[i];
        next_op.line   = next_op.line | line_q[i];
        next_op.opcode = opcode_e'(next_op.opcode | opcode_q[i]);
        next_op.src    = next_op.src | src_q[i];
        next_op.stash  = next_op.stash | stash_q[i];
      end
    end
    next_op.kind = next_pass ? LK_RELEASE : next_inst ? LK_INSTALL : next_walk ? LK_MAINT
        : next_io ? LK_IO : LK_REQ;
    next_op.mop = next_walk ? MNT_RECALL : MNT_SCRUB;
    next_op.tid = next_tid;
    if (next_inst) begin
      next_op.aux_tid   = next_aux;
      next_op.aux_line  = line_q[next_aux];
      next_op.claim_way = claim_way_q[next_aux];
    end
    if (next_pass) next_op.claim_way = next_way;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_op_q <= '0;
    end else if (cand_load) begin
      q_op_q <= next_op;
    end
  end

  // A candidate stays ready until it is taken (checked), so the offer needs
  // no select of its phase.
  assign q_valid        = cand_valid;
  assign q_fire         = q_valid & lookup.q_take;
  assign lookup.q_valid = q_valid;
  assign lookup.q_op    = q_op_q;

  always_comb begin
    lookup.n_op        = '0;
    lookup.n_op.kind   = io_take ? LK_IO : LK_REQ;
    lookup.n_op.tid    = gen_lo;
    lookup.n_op.line   = req_line;
    lookup.n_op.opcode = new_opcode;
    lookup.n_op.src    = new_src;
    lookup.n_op.stash  = new_stash;
  end

  assign lookup.n_valid = req_alloc;
  assign lookup.n_kill  = n_kill_q;

  // ---- Busy query -----------------------------------------------------------
  // Holds and claims recorded in the query cycle are included.
  way_mask_t busy_d;
  way_mask_t claimed_d;
  way_mask_t busy_q;
  way_mask_t claimed_q;

  always_comb begin
    busy_d    = '0;
    claimed_d = '0;
    for (int i = 0; i < NUM_TRK; i++) begin
      if (hold_v[i] && hold_set_q[i] == busy.q_set) busy_d = busy_d | way_bit(hold_way_q[i]);
      if (claim_v[i] && claim_set_q[i] == busy.q_set)
        claimed_d = claimed_d | way_bit(claim_way_q[i]);
    end
    if (trk.hold_valid && trk.hold_set == busy.q_set) busy_d = busy_d | way_bit(trk.hold_way);
    if (cl_ok && trk.cl_set == busy.q_set) claimed_d = claimed_d | way_bit(trk.cl_way);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q    <= '0;
      claimed_q <= '0;
    end else if (busy.q_valid) begin
      busy_q    <= busy_d;
      claimed_q <= claimed_d;
    end
  end

  assign busy.busy       = busy_q;
  assign busy.claimed    = claimed_q;

  // ---- Entry view -----------------------------------------------------------
  assign trk.ent_valid   = ent_v;
  assign trk.ent_line    = line_q;

  assign trk.ent_opcode  = opcode_q;
  assign trk.ent_src     = src_q;
  assign trk.ent_txn     = txn_q;
  assign trk.ent_atom_op = atom_q;
  assign trk.ent_word    = word_q;
  assign trk.ent_stash   = stash_q;
  assign trk.ent_qos     = qos_q;

  // ---- Retry, credit grants and the class partition -------------------------
  always_comb begin
    for (int c = 0; c < NUM_CLS; c++) begin
      io.cls_ok[c]   = rty.cls_ok[c];
      rty.io_want[c] = io.cls_wait[c];
    end
  end

  hk_retry u_retry (
      .clk    (clk),
      .rst_n  (rst_n),
      .ctl    (rty.rty),
      .qos    (qos),
      .rsp_out(rsp_out),
      .err    (err)
  );

  // Header fields a request does not use
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_hdr;
  assign unused_hdr = ^{req.hdr.dst, req.hdr.htid, req.hdr.fwd_id,
                        req.hdr.fwd_txn, req.hdr.state, req.hdr.beat, req.hdr.poison, req.hdr.err};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
