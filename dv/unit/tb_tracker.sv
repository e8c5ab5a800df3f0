// ============================================================================
// tb_tracker.sv  Unit testbench for the trackers and Retry
// ============================================================================

module tb_tracker;
  import hk_pkg::*;

  // ---- Limits ---------------------------------------------------------------
  localparam int PERIOD = 10;
  localparam int MAX_SETS = 4;
  localparam int MAX_LINES = 64;
  localparam int READY_LIMIT = 3000;
  localparam int DRAIN_LIMIT = 30000;
  localparam int RSPQ_DEPTH = 4;

  // Model phases of a tracker
  localparam int M_WAIT = 0;
  localparam int M_READY = 1;
  localparam int M_ISSUED = 2;
  localparam int M_ACTIVE = 3;
  localparam int M_PARKED = 4;
  localparam int M_INSTALL = 5;

  // ---- Design under test ----------------------------------------------------
  logic clk;
  logic rst_n;
  logic alloc_valid;
  tid_t alloc_tid;

  hk_req_if req_bus ();
  hk_lookup_if lookup_bus ();
  hk_busy_if busy_bus ();
  hk_trk_if trk_bus ();
  hk_atom_if atom_bus ();
  hk_msg_if rsp_bus ();
  hk_io_trk_if io_bus ();
  hk_qos_if qos_bus ();
  hk_err_if err_bus ();

  hk_tracker dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req_bus.dst),
      .lookup     (lookup_bus.trk),
      .busy       (busy_bus.trk),
      .trk        (trk_bus.trk),
      .atom       (atom_bus.trk),
      .io         (io_bus.trk),
      .qos        (qos_bus.trk),
      .rsp_out    (rsp_bus.src),
      .err        (err_bus.src),
      .alloc_valid(alloc_valid),
      .alloc_tid  (alloc_tid)
  );

  // No I/O operations in this bench
  assign io_bus.req_valid  = 1'b0;
  assign io_bus.req_line   = '0;
  assign io_bus.req_opcode = OP_NONE;
  assign io_bus.req_slot   = '0;
  assign io_bus.req_stash  = '0;
  assign io_bus.req_qos    = '0;
  assign io_bus.req_cls    = '0;
  assign io_bus.free_valid = 1'b0;
  assign io_bus.free_tid   = '0;

  always_comb begin
    for (int c = 0; c < NUM_CLS; c++) io_bus.cls_wait[c] = 1'b0;
  end

  // Partition registers, as the maintenance unit would hold them
  trk_cnt_t drv_res[NUM_CLS];
  trk_cnt_t drv_lim[NUM_CLS];

  assign qos_bus.map     = '0;
  assign qos_bus.mem_qos = '0;

  always_comb begin
    for (int c = 0; c < NUM_CLS; c++) begin
      qos_bus.reserve[c] = drv_res[c];
      qos_bus.limit[c]   = drv_lim[c];
    end
  end

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  // ---- Random numbers -------------------------------------------------------
  int unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int below(int n);
    return int'(rnd() % $unsigned(n));
  endfunction

  function automatic bit chance(int pct);
    return below(100) < pct;
  endfunction

  function automatic int between(int lo, int hi);
    return lo + below(hi - lo + 1);
  endfunction

  // ---- Test settings --------------------------------------------------------
  int    seed;
  string test;
  int    n_sets;
  int    n_tags;
  int    n_lines;
  int    n_agents;
  int    req_pct;
  int    bad_pct;
  int    gen_cycles;
  int    rel_min;
  int    rel_max;
  int    rc_rel_min;
  int    rc_rel_max;
  int    take_pct;
  int    rsp_ready_pct;
  int    net_delay;
  int    replay_pct;
  bit    fair_mode;
  int    hot_rel_max;
  bit    wake_mode;
  int    release_pct;
  bit    part_mode;
  int    wrong_pct;
  int    reg_pct;

  line_t lines         [MAX_LINES];
  set_t  set_vals      [ MAX_SETS];
  int    line_set_ix   [MAX_LINES];

  function automatic int line_index(line_t l);
    for (int k = 0; k < n_lines; k++) if (lines[k] == l) return k;
    return -1;
  endfunction

  // ---- Reference model: trackers --------------------------------------------
  bit        m_valid     [   NUM_TRK];
  bit        m_recall    [   NUM_TRK];
  bit        m_inst      [   NUM_TRK];
  int        m_aux       [   NUM_TRK];
  int        m_lidx      [   NUM_TRK];
  int        m_rid       [   NUM_TRK];
  int        m_seq       [   NUM_TRK];
  int        m_phase     [   NUM_TRK];
  int        m_since     [   NUM_TRK];
  bit        m_hold_v    [   NUM_TRK];
  int        m_hold_six  [   NUM_TRK];
  int        m_hold_way  [   NUM_TRK];
  bit        m_claim_v   [   NUM_TRK];
  int        m_claim_six [   NUM_TRK];
  int        m_claim_way [   NUM_TRK];
  int        m_ack       [   NUM_TRK];
  bit        m_ack_want  [   NUM_TRK];
  int        m_rel_at    [   NUM_TRK];

  int        lst         [ MAX_LINES] [      $];
  bit        dir_v       [  MAX_SETS] [   WAYS];
  int        dir_l       [  MAX_SETS] [   WAYS];
  int        seq_ctr;
  bit        m_wake_v;
  int        m_wake_six;

  // ---- Reference model: Retry and grants ------------------------------------
  // Counts per class as registered at the start of a cycle, the unspent
  // grants per agent and class, and the grant queue in Retry order
  int        m_gen_free;
  int        m_prom      [   NUM_CLS];
  int        m_held      [   NUM_CLS];
  int        m_unspent   [NUM_AGENTS] [NUM_CLS];
  int        m_q_agent   [         $];
  int        m_q_cls     [         $];
  int        m_res_used  [   NUM_CLS];
  int        m_lim_used  [   NUM_CLS];
  int        m_cls       [   NUM_TRK];
  bit        m_err_pend;
  bit        m_rty_pend;
  int        m_rty_cls;
  err_rec_t  m_err_rec;
  flit_hdr_t m_rspq      [         $];
  bit        m_pend;
  tid_t      m_pend_tid;

  // ---- Reference model: recall queue ----------------------------------------
  // Tickets of the misses, their take order and gifts, and the decision of
  // the previous cycle, which the queue acts on
  bit        tk_held     [NUM_TICKET];
  bit        tk_given    [NUM_TICKET];
  int        tk_stamp    [NUM_TICKET];
  int        tk_since    [NUM_TICKET];
  int        tk_ctr;
  bit        ev_v;
  int        ev_t;
  bit        ev_held;
  bit        ev_asg;
  bit        ev_use;
  bit        ev_need;
  bit        ev_park;
  bit        ev_want;
  bit        ev_port;
  // Whether a ticket waits without a tracker, as the trackers register it for
  // the next cycle: a miss that parks in a cycle still counts as waiting
  bit        tk_wait_any;
  bit        tk_parked_at[NUM_TICKET];

  // ---- Agents, requests and network -----------------------------------------
  typedef struct packed {
    int        due;
    flit_hdr_t hdr;
  } agent_msg_t;

  typedef struct packed {
    int due;
    int rid;
  } home_msg_t;

  int               rq_agent      [int];
  int               rq_lidx       [int];
  opcode_e          rq_op         [int];
  txn_t             rq_txn        [int];
  bit               rq_bad        [int];
  bit               rq_credit     [int];
  int               rq_cls        [int];
  bit               rq_wrong      [int];
  int               rq_sent_cls   [int];
  int               rq_first      [int];
  int               rq_snap       [int];
  atom_op_e         rq_atom       [int];
  logic       [2:0] rq_word       [int];
  opnd_t            rq_opnd       [int];
  int               txn_map       [int];
  int               rid_ctr;

  int               ag_out        [NUM_AGENTS];
  int               ag_grants     [NUM_AGENTS] [  NUM_CLS];
  int               ag_txn        [NUM_AGENTS];
  int               ag_hot        [NUM_AGENTS];
  int               ag_retried    [NUM_AGENTS] [        $];
  bit               ag_line       [NUM_AGENTS] [MAX_LINES];

  agent_msg_t       net_agent     [         $];
  home_msg_t        net_home      [         $];
  int               ing_q         [         $];

  // ---- Pipeline model -------------------------------------------------------
  lk_op_t           pipe_op       [         5];
  bit               pipe_v        [         5];
  bit               pipe_n        [         5];
  bit               pipe_kill     [         5];
  // The way and line a miss in P4 would take, chosen in P4 as the pipeline
  // does, or -1
  int               pipe_vway     [         5];
  int               pipe_vic      [         5];
  // The ticket of a pass as it stood when the pass was in P3
  bit               pipe_held     [         5];
  bit               pipe_asg      [         5];
  int               race_line;

  bit               bq_pending;
  way_mask_t        bq_busy;
  way_mask_t        bq_claimed;

  // Loop bounds kept in variables so the simulator does not unroll the loops
  int               n_trk;
  int               n_agt;
  int               n_max_lines;

  // ---- Statistics -----------------------------------------------------------
  int               cyc;
  int               errors;
  bit               req_stalled;
  int               alloc_cnt_line[ MAX_LINES];
  int               max_ahead;
  int               n_alloc;
  int               n_retry;
  int               n_grant;
  int               n_err;
  int               n_wrong;
  int               n_reg;
  int               n_kept_alloc;
  int               n_limit_retry;
  int               n_rc_ok;
  int               n_rc_no;
  int               n_claim;
  int               n_claim_no;
  int               n_park;
  int               n_inst;
  int               n_wake;
  int               n_rel;
  int               n_kill_seen;
  int               n_link_recall;
  int               n_pend;
  int               last_rel;
  int               n_tk_take;
  int               n_tk_give;
  int               n_tk_pass;
  int               n_tk_end;
  int               n_tk_port;
  int               max_tk_wait;

  // ---- Wake-up probes ------------------------------------------------------------
  // In the wake test an install pass that will wake a parked miss holding a
  // ticket is taken when offered, and a new miss on the quiet set is taken two
  // cycles later, so that it decides in the cycle after the wake-up.
  int               probe_at;
  int               probe_tid;
  int               probe_inst_t;
  bit               tk_woke;
  bit               tk_wait_other;
  int               n_tk_woke;
  int               n_probe;
  int               n_probe_woke;
  int               n_probe_alone;

  // The verdict is printed before the first $error, because some simulators
  // stop at the first $error.
  function automatic void fail(string msg);
    errors++;
    if (errors == 1) $display("TEST FAILED tb_tracker %s seed=%0d", test, seed);
    $error("cycle %0d: %s", cyc, msg);
    if (errors >= 5) $finish;
  endfunction

  // ---- Configuration --------------------------------------------------------
  function automatic void configure();
    n_sets        = 3;
    n_tags        = 16;
    n_agents      = NUM_AGENTS;
    req_pct       = 60;
    bad_pct       = 2;
    gen_cycles    = 6000;
    rel_min       = 5;
    rel_max       = 80;
    rc_rel_min    = 10;
    rc_rel_max    = 60;
    take_pct      = 85;
    rsp_ready_pct = 80;
    net_delay     = 20;
    replay_pct    = 5;
    fair_mode     = 1'b0;
    hot_rel_max   = 12;
    wake_mode     = 1'b0;
    release_pct   = 30;
    part_mode     = 1'b0;
    wrong_pct     = 0;
    reg_pct       = 0;
    case (test)
      "smoke": begin
        n_sets     = 2;
        n_tags     = 8;
        n_agents   = 4;
        req_pct    = 30;
        gen_cycles = 1500;
      end
      "random": begin
      end
      "claim": begin
        n_sets     = 1;
        n_tags     = 30;
        req_pct    = 50;
        rel_min    = 40;
        rel_max    = 200;
        rc_rel_min = 20;
        rc_rel_max = 120;
        gen_cycles = 5000;
      end
      "park": begin
        n_sets     = 1;
        n_tags     = 40;
        req_pct    = 20;
        rel_min    = 300;
        rel_max    = 500;
        rc_rel_min = 100;
        rc_rel_max = 250;
        gen_cycles = 5000;
      end
      "wake": begin
        n_sets      = 2;
        n_tags      = 30;
        n_agents    = 6;
        req_pct     = 8;
        rel_min     = 500;
        rel_max     = 900;
        rc_rel_min  = 60;
        rc_rel_max  = 150;
        replay_pct  = 3;
        gen_cycles  = 8000;
        wake_mode   = 1'b1;
        release_pct = 50;
      end
      "queue": begin
        n_sets     = 2;
        n_tags     = 30;
        req_pct    = 60;
        rel_min    = 40;
        rel_max    = 160;
        rc_rel_min = 150;
        rc_rel_max = 400;
        replay_pct = 8;
        gen_cycles = 6000;
      end
      "fair": begin
        n_sets        = 4;
        n_tags        = 12;
        req_pct       = 90;
        bad_pct       = 0;
        rel_min       = 150;
        rel_max       = 300;
        gen_cycles    = 8000;
        fair_mode     = 1'b1;
        replay_pct    = 0;
        rsp_ready_pct = 95;
      end
      "partition": begin
        n_sets     = 3;
        n_tags     = 16;
        req_pct    = 70;
        bad_pct    = 1;
        rel_min    = 20;
        rel_max    = 120;
        rc_rel_min = 150;
        rc_rel_max = 400;
        gen_cycles = 8000;
        part_mode  = 1'b1;
        wrong_pct  = 10;
        reg_pct    = 2;
      end
      default: begin
        fail($sformatf("unknown test %s", test));
        $finish;
      end
    endcase

    void'($value$plusargs("req_pct=%d", req_pct));
    void'($value$plusargs("rel_min=%d", rel_min));
    void'($value$plusargs("rel_max=%d", rel_max));
    void'($value$plusargs("rc_rel_min=%d", rc_rel_min));
    void'($value$plusargs("rc_rel_max=%d", rc_rel_max));
    void'($value$plusargs("n_tags=%d", n_tags));
    void'($value$plusargs("n_agents=%d", n_agents));
    void'($value$plusargs("release_pct=%d", release_pct));
    void'($value$plusargs("gen_cycles=%d", gen_cycles));

    n_lines = n_sets * n_tags;
    for (int s = 0; s < n_sets; s++) set_vals[s] = set_t'(37 * s + 5);
    for (int s = 0; s < n_sets; s++) begin
      for (int t = 0; t < n_tags; t++) begin
        int k;
        k              = s * n_tags + t;
        lines[k]       = make_line(tag_t'(1000 + 17 * t + 3 * s), set_vals[s], slice_t'(0));
        line_set_ix[k] = s;
      end
    end
  endfunction

  // ---- Requests -------------------------------------------------------------
  function automatic void send_home(int rid);
    home_msg_t msg;
    msg.due = cyc + below(net_delay + 1);
    msg.rid = rid;
    net_home.push_back(msg);
  endfunction

  function automatic void new_request(int agent, int lidx, bit at_front = 1'b0);
    int rid;
    rid            = rid_ctr++;
    rq_agent[rid]  = agent;
    rq_lidx[rid]   = lidx;
    rq_txn[rid]    = txn_t'(ag_txn[agent]);
    ag_txn[agent]  = (ag_txn[agent] + 1) % 256;
    rq_bad[rid]    = chance(bad_pct);
    rq_credit[rid] = 1'b0;
    rq_cls[rid]    = part_mode ? below(NUM_CLS) : 0;
    rq_wrong[rid]  = 1'b0;
    rq_first[rid]  = -1;
    rq_snap[rid]   = 0;
    rq_atom[rid]   = atom_op_e'(below(7));
    rq_word[rid]   = 3'(below(8));
    rq_opnd[rid]   = {rnd(), rnd(), rnd(), rnd()};
    case (below(
        6
    ))
      0:       rq_op[rid] = OP_READ_SHARED;
      1:       rq_op[rid] = OP_READ_UNIQUE;
      2:       rq_op[rid] = OP_CLEAN_UNIQUE;
      3:       rq_op[rid] = OP_WRITE_BACK;
      4:       rq_op[rid] = OP_EVICT;
      default: rq_op[rid] = OP_ATOMIC;
    endcase
    if (fair_mode) rq_op[rid] = OP_READ_UNIQUE;
    txn_map[agent*256+int'(rq_txn[rid])] = rid;
    ag_out[agent]++;
    ag_line[agent][lidx] = 1'b1;
    if (fair_mode && lidx == 0) ag_hot[agent] = 1;
    if (at_front) ing_q.push_front(rid);
    else send_home(rid);
  endfunction

  function automatic void finish_request(int rid);
    int a;
    a = rq_agent[rid];
    ag_out[a]--;
    ag_line[a][rq_lidx[rid]] = 1'b0;
    if (fair_mode && rq_lidx[rid] == 0) ag_hot[a] = 0;
    txn_map.delete(a * 256 + int'(rq_txn[rid]));
  endfunction

  function automatic void generate_requests();
    if (cyc > gen_cycles) return;
    if (fair_mode) begin
      for (int a = 0; a < n_agents; a++) begin
        if (ag_out[a] < MAX_AGENT_REQ && chance(req_pct / 4)) begin
          if (ag_hot[a] == 0) begin
            new_request(a, 0);
          end else begin
            int lidx;
            lidx = 1 + below(n_lines - 1);
            if (!ag_line[a][lidx]) new_request(a, lidx);
          end
        end
      end
    end else if (chance(req_pct)) begin
      int a;
      int lidx;
      a    = below(n_agents);
      lidx = below(wake_mode ? n_tags : n_lines);
      if (ag_out[a] < MAX_AGENT_REQ && !ag_line[a][lidx]) new_request(a, lidx);
    end
  endfunction

  // Agents spend each grant on their oldest retried request
  function automatic void deliver_agent_msgs();
    for (int k = net_agent.size() - 1; k >= 0; k--) begin
      if (net_agent[k].due <= cyc) begin
        flit_hdr_t h;
        int        a;
        h = net_agent[k].hdr;
        a = int'(h.dst);
        net_agent.delete(k);
        case (h.opcode)
          OP_RETRY: begin
            if (!txn_map.exists(a * 256 + int'(h.txn)))
              fail($sformatf("Retry for unknown txn %0d of agent %0d", h.txn, a));
            else if (int'(h.cls) != rq_cls[txn_map[a*256+int'(h.txn)]])
              fail($sformatf("Retry of agent %0d txn %0d names class %0d", a, h.txn, h.cls));
            else ag_retried[a].push_back(txn_map[a*256+int'(h.txn)]);
          end
          OP_CREDIT_GRANT: ag_grants[a][h.cls]++;
          OP_COMP: begin
            if (!h.err || !txn_map.exists(a * 256 + int'(h.txn))) fail("unexpected Comp");
            else finish_request(txn_map[a*256+int'(h.txn)]);
          end
          default: fail($sformatf("unexpected message opcode %0h", h.opcode));
        endcase
      end
    end
    for (int a = 0; a < n_agt; a++) begin
      for (int k = 0; k < ag_retried[a].size(); k++) begin
        int rid;
        rid = ag_retried[a][k];
        if (ag_grants[a][rq_cls[rid]] > 0) begin
          ag_retried[a].delete(k);
          k--;
          ag_grants[a][rq_cls[rid]]--;
          rq_credit[rid] = 1'b1;
          send_home(rid);
        end
      end
    end
  endfunction

  function automatic void deliver_home_msgs();
    for (int k = 0; k < net_home.size(); k++) begin
      if (net_home[k].due <= cyc) begin
        ing_q.push_back(net_home[k].rid);
        net_home.delete(k);
        k--;
      end
    end
  endfunction

  // ---- Busy ways in the model -----------------------------------------------
  function automatic way_mask_t model_busy(int six);
    way_mask_t m;
    m = '0;
    for (int t = 0; t < n_trk; t++) begin
      if (m_valid[t] && m_hold_v[t] && m_hold_six[t] == six) m[m_hold_way[t]] = 1'b1;
    end
    return m;
  endfunction

  function automatic way_mask_t model_claimed(int six);
    way_mask_t m;
    m = '0;
    for (int t = 0; t < n_trk; t++) begin
      if (m_valid[t] && m_claim_v[t] && m_claim_six[t] == six) m[m_claim_way[t]] = 1'b1;
    end
    return m;
  endfunction

  function automatic bit line_tracked(int lidx);
    for (int t = 0; t < n_trk; t++) if (m_valid[t] && m_lidx[t] == lidx) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int free_reserved();
    for (int t = NUM_GEN_TRK; t < n_trk; t++) if (!m_valid[t]) return t;
    return -1;
  endfunction

  // Free reserved trackers not given to a ticket
  function automatic int tk_spare();
    int n;
    n = 0;
    for (int t = NUM_GEN_TRK; t < n_trk; t++) if (!m_valid[t]) n++;
    for (int k = 0; k < NUM_TICKET; k++) if (tk_given[k]) n--;
    return n;
  endfunction

  // A ticket that holds no tracker and whose miss can proceed: not parked,
  // and not parking by the decision of the previous cycle
  function automatic bit tk_eligible(int k);
    return tk_held[k] && !tk_given[k] && !(k < NUM_GEN_TRK && m_phase[k] == M_PARKED) &&
        !(ev_v && ev_t == k && ev_park);
  endfunction

  // The pass of a miss in pipeline slot k, which can hold a ticket
  function automatic bit tk_pass_in(int k);
    return pipe_v[k] && !pipe_kill[k] && pipe_op[k].kind == LK_REQ;
  endfunction

  // The install pass of tracker t will wake a parked miss that holds a ticket
  function automatic bit wakes_ticket(tid_t t);
    int six;
    if (!m_valid[t] || !m_inst[t]) return 1'b0;
    six = m_claim_six[m_aux[t]];
    for (int k = 0; k < NUM_GEN_TRK; k++) begin
      if (tk_held[k] && m_valid[k] && m_phase[k] == M_PARKED && line_set_ix[m_lidx[k]] == six)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // A new miss on a line of the quiet set that the filter does not hold, sent
  // to the front of the ingress
  function automatic void plant_probe();
    for (int tries = 0; tries < 16; tries++) begin
      int a;
      int lidx;
      bit cached;
      a      = below(n_agents);
      lidx   = n_tags + below(n_tags);
      cached = 1'b0;
      for (int w = 0; w < WAYS; w++) if (dir_v[1][w] && dir_l[1][w] == lidx) cached = 1'b1;
      if (!cached && !line_tracked(lidx) && ag_out[a] < MAX_AGENT_REQ && !ag_line[a][lidx]) begin
        new_request(a, lidx, 1'b1);
        rq_bad[rid_ctr-1] = 1'b0;
        return;
      end
    end
  endfunction

  // ---- Checks at the start of a cycle ---------------------------------------
  function automatic void check_registered();
    for (int t = 0; t < n_trk; t++) begin
      if (trk_bus.ent_valid[t] !== m_valid[t]) begin
        fail($sformatf(
             "tracker %0d valid: expected %0b, seen %0b", t, m_valid[t], trk_bus.ent_valid[t]));
      end else if (m_valid[t]) begin
        if (trk_bus.ent_line[t] !== lines[m_lidx[t]]) fail($sformatf("tracker %0d line", t));
        if (!m_recall[t]) begin
          int rid;
          rid = m_rid[t];
          if (trk_bus.ent_opcode[t] !== rq_op[rid] || trk_bus.ent_src[t] !== agent_t'(rq_agent[rid]) ||
              trk_bus.ent_txn[t] !== rq_txn[rid] || trk_bus.ent_word[t] !== rq_word[rid] ||
              trk_bus.ent_atom_op[t] !== rq_atom[rid]) begin
            fail($sformatf("tracker %0d request fields", t));
          end
        end
        if (trk_bus.ack_zero[t] !== (m_ack[t] == 0)) begin
          fail($sformatf("tracker %0d ack_zero: expected %0b", t, m_ack[t] == 0));
        end
      end
      if (m_phase[t] == M_READY && m_valid[t] && cyc - m_since[t] > READY_LIMIT) begin
        fail($sformatf("tracker %0d ready for %0d cycles without issue", t, cyc - m_since[t]));
      end
    end

    if (bq_pending) begin
      if (busy_bus.busy !== bq_busy || busy_bus.claimed !== bq_claimed) begin
        fail($sformatf(
             "busy query: expected %h/%h, seen %h/%h",
             bq_busy,
             bq_claimed,
             busy_bus.busy,
             busy_bus.claimed
             ));
      end
    end

    for (int c = 0; c < NUM_CLS; c++) begin
      if (int'(qos_bus.held[c]) != m_held[c] || int'(dut.u_retry.promised[c]) != m_prom[c]) begin
        fail($sformatf(
             "class %0d: held %0d promised %0d, expected %0d and %0d",
             c,
             qos_bus.held[c],
             dut.u_retry.promised[c],
             m_held[c],
             m_prom[c]
             ));
      end
    end

    if (lookup_bus.n_kill !== (pipe_v[1] && pipe_n[1] && pipe_kill[1])) begin
      fail($sformatf("n_kill: expected %0b", pipe_v[1] && pipe_n[1] && pipe_kill[1]));
    end
  endfunction

  // ---- One cycle ------------------------------------------------------------
  // ---- State of the current cycle -------------------------------------------
  // Drives
  int     rel_k;
  int     rel_t       [      2];
  bit     rel_do      [      2];
  bit     load_do;
  int     load_t;
  int     load_n;
  bit     dec_do      [      2];
  int     dec_t       [      2];
  bit     p5_v;
  lk_op_t p5;
  int     p5_t;
  int     plan;
  int     plan_six;
  int     plan_way;
  int     plan_victim;
  bit     hold_do;
  int     hold_t;
  int     hold_six;
  int     hold_way;
  bit     replay_do;
  bit     park_do;
  bit     inst_do;
  bit     active_do;
  int     six;
  int     rid;
  bit     req_pres;
  bit     bq_do;
  int     bq_six;
  bit     rsp_rdy;
  // Expectations
  bit     ready_exp;
  bit     fire;
  bit     take_resv;
  bit     give_back;
  bit     cred_err;
  bit     err_spend;
  int     spend_cls;
  bit     unc_admit;
  bit     admit;
  bit     gen_ok;
  bit     grant;
  int     pick_k;
  int     req_c;
  int     m_shared;
  int     m_kept      [NUM_CLS];
  bit     kept_ok     [NUM_CLS];
  bit     shared_ok   [NUM_CLS];
  bit     elig        [NUM_CLS];
  bit     elig_any;
  int     m_qn        [NUM_CLS];
  bit     rsv_free;
  bit     rec_avail;
  bit     rc_ok_exp;
  bit     cl_ok_exp;
  bit     rec_ok;
  bit     line_busy;
  int     head_t;
  tid_t   new_t;
  tid_t   rec_t;
  bit     q_take;
  bit     n_take;
  bit     inst_offer;
  bit     rel_mask    [NUM_TRK];
  // Recall queue
  bit     need_do;
  bit     hold4;
  bit     hold5;
  bit     p5_held;
  bit     p5_asg;
  bit     use_rsv;
  bit     rec_fit;
  bit     rec_port;
  bit     tk_take;
  bit     tk_leave;
  bit     tk_pass;
  bit     tk_give;
  int     tk_give_t;


  // The way chosen in P4 still holds its line and is still a candidate: not
  // held for a victim, not claimed for a claim.
  function automatic bit vic_fits(int six, bit claim);
    way_mask_t held;
    if (pipe_vway[4] < 0) return 1'b0;
    if (!dir_v[six][pipe_vway[4]] || dir_l[six][pipe_vway[4]] != pipe_vic[4]) return 1'b0;
    held = claim ? model_claimed(six) : (model_busy(six) | model_claimed(six));
    return !held[pipe_vway[4]];
  endfunction

  // ---- Idle inputs ----------------------------------------------------------
  function automatic void quiet_inputs();
    req_bus.valid            = 1'b0;
    req_bus.hdr              = '0;
    req_bus.bad              = 1'b0;
    req_bus.opnd             = '0;
    lookup_bus.q_take        = 1'b0;
    lookup_bus.n_take        = 1'b0;
    trk_bus.hold_valid       = 1'b0;
    trk_bus.rc_valid         = 1'b0;
    trk_bus.cl_valid         = 1'b0;
    trk_bus.wk_valid         = 1'b0;
    trk_bus.tk_need          = 1'b0;
    trk_bus.tk_park          = 1'b0;
    trk_bus.wk_line          = '0;
    trk_bus.park_valid       = 1'b0;
    trk_bus.replay_valid     = 1'b0;
    trk_bus.inst_valid       = 1'b0;
    trk_bus.rel_pass_valid   = 1'b0;
    trk_bus.rel_pass_tid     = '0;
    trk_bus.ack_load_valid   = 1'b0;
    trk_bus.rel_valid[0]     = 1'b0;
    trk_bus.rel_valid[1]     = 1'b0;
    trk_bus.ack_dec_valid[0] = 1'b0;
    trk_bus.ack_dec_valid[1] = 1'b0;
  endfunction

  // ---- One cycle: drives ----------------------------------------------------
  function automatic void drive_cycle();
    cyc++;
    check_registered();

    // ---- Agents and network
    deliver_agent_msgs();
    generate_requests();
    deliver_home_msgs();

    // ---- Defaults
    quiet_inputs();

    // ---- Partition register writes
    if (part_mode && chance(reg_pct)) begin
      int c;
      int lim;
      int room;
      c    = below(NUM_CLS);
      lim  = chance(50) ? between(1, 12) : between(1, NUM_GEN_TRK);
      room = RESERVE_SUM_MAX;
      for (int d = 0; d < NUM_CLS; d++) if (d != c) room -= int'(drv_res[d]);
      if (room > lim) room = lim;
      drv_lim[c] = trk_cnt_t'(lim);
      drv_res[c] = trk_cnt_t'(chance(40) ? 0 : between(0, room));
      n_reg++;
    end
    for (int t = 0; t < n_trk; t++) rel_mask[t] = 1'b0;

    // ---- Releases and acks
    for (int k = 0; k < 2; k++) begin
      rel_do[k] = 1'b0;
      dec_do[k] = 1'b0;
    end
    // No release leaves in the decision cycle of a pass holding a recall tracker
    hold4 = tk_pass_in(3) && pipe_asg[3];
    hold5 = tk_pass_in(4) && pipe_asg[4];
    rel_k = 0;
    for (int tries = 0; tries < 8 && rel_k < 2 && !hold5; tries++) begin
      int t;
      t = below(NUM_TRK);
      if (m_valid[t] && m_phase[t] == M_ACTIVE && m_ack[t] == 0 && m_rel_at[t] <= cyc && !rel_mask[t] &&
          !m_ack_want[t]) begin
        rel_do[rel_k]            = 1'b1;
        rel_t[rel_k]             = t;
        rel_mask[t]              = 1'b1;
        trk_bus.rel_valid[rel_k] = 1'b1;
        trk_bus.rel_tid[rel_k]   = tid_t'(t);
        rel_k++;
      end
    end

    load_do = 1'b0;
    for (int tries = 0; tries < 4 && !load_do; tries++) begin
      int t;
      t = below(NUM_TRK);
      if (m_valid[t] && m_phase[t] == M_ACTIVE && m_ack_want[t] && !rel_mask[t]) begin
        load_do                = 1'b1;
        load_t                 = t;
        load_n                 = between(1, 5);
        trk_bus.ack_load_valid = 1'b1;
        trk_bus.ack_load_tid   = tid_t'(t);
        trk_bus.ack_cnt        = ack_cnt_t'(load_n);
      end
    end
    for (int k = 0; k < 2; k++) begin
      for (int tries = 0; tries < 4 && !dec_do[k]; tries++) begin
        int t;
        int pending;
        t       = below(NUM_TRK);
        pending = m_ack[t] - ((k == 1 && dec_do[0] && dec_t[0] == t) ? 1 : 0);
        if (m_valid[t] && pending > 0 && !(load_do && load_t == t) && chance(50)) begin
          dec_do[k]                = 1'b1;
          dec_t[k]                 = t;
          trk_bus.ack_dec_valid[k] = 1'b1;
          trk_bus.ack_dec_tid[k]   = tid_t'(t);
        end
      end
    end

    // ---- Decision for the lookup in P5
    p5_v        = pipe_v[4] && !pipe_kill[4];
    p5          = pipe_op[4];
    p5_t        = int'(p5.tid);
    plan        = 0;
    hold_do     = 1'b0;
    replay_do   = 1'b0;
    park_do     = 1'b0;
    inst_do     = 1'b0;
    active_do   = 1'b0;
    plan_six    = 0;
    plan_way    = 0;
    plan_victim = 0;
    hold_t      = 0;
    hold_six    = 0;
    hold_way    = 0;
    need_do     = 1'b0;
    if (p5_v) begin
      int lidx;
      lidx = m_lidx[p5_t];
      six  = line_set_ix[lidx];
      if (!m_valid[p5_t] || m_phase[p5_t] != M_ISSUED || lst[lidx].size() == 0 || lst[lidx][0] != p5_t) begin
        fail($sformatf("lookup of tracker %0d that is not an issued head", p5_t));
      end
      if (p5.kind == LK_INSTALL) begin
        int aux;
        aux = m_aux[p5_t];
        if (!m_inst[p5_t] || int'(p5.aux_tid) != aux || p5.aux_line != lines[m_lidx[aux]] ||
            int'(p5.claim_way) != m_claim_way[aux] || m_phase[aux] != M_INSTALL) begin
          fail($sformatf("install pass of tracker %0d has wrong fields", p5_t));
        end
        six = m_claim_six[aux];
        if (!(wake_mode && p5_t == probe_inst_t) && chance(10)) begin
          replay_do = 1'b1;
        end else begin
          if (!dir_v[six][m_claim_way[aux]] || dir_l[six][m_claim_way[aux]] != lidx) begin
            fail("claimed way no longer holds the victim");
          end
          inst_do  = 1'b1;
          hold_do  = 1'b1;
          hold_t   = aux;
          hold_six = six;
          hold_way = m_claim_way[aux];
        end
      end else begin
        int        hit_way;
        way_mask_t busy_m;
        int        cands   [$];
        hit_way = -1;
        for (int w = 0; w < WAYS; w++) if (dir_v[six][w] && dir_l[six][w] == lidx) hit_way = w;
        busy_m = model_busy(six) | model_claimed(six);
        if (p5.kind != LK_REQ || int'(p5.tid) >= NUM_TRK || m_inst[p5_t]) fail("bad lookup kind");
        if (chance(replay_pct)) begin
          // A replay for another reason, such as a snoop unit that cannot take
          // the job, with or without a victim in view
          replay_do = 1'b1;
          need_do   = chance(50);
        end else if (hit_way >= 0) begin
          hold_do  = 1'b1;
          hold_way = hit_way;
        end else if (chance(5)) begin
          active_do = 1'b1;
        end else begin
          for (int w = 0; w < WAYS; w++) if (!dir_v[six][w] && !busy_m[w]) cands.push_back(w);
          if (cands.size() > 0) begin
            plan     = 1;
            hold_do  = 1'b1;
            hold_way = cands[below(cands.size())];
          end else begin
            // The way was chosen in P4. A choice that no longer fits replays.
            for (int w = 0; w < WAYS; w++) if (!busy_m[w]) cands.push_back(w);
            if (cands.size() > 0) begin
              if (vic_fits(six, 1'b0)) begin
                plan             = 2;
                plan_way         = pipe_vway[4];
                plan_victim      = pipe_vic[4];
                trk_bus.rc_valid = 1'b1;
                trk_bus.rc_line  = lines[plan_victim];
              end else begin
                replay_do = 1'b1;
              end
              need_do = 1'b1;
            end else begin
              way_mask_t claimed_m;
              claimed_m = model_claimed(six);
              for (int w = 0; w < WAYS; w++) if (!claimed_m[w]) cands.push_back(w);
              if (cands.size() > 0) begin
                if (vic_fits(six, 1'b1)) begin
                  plan             = 3;
                  plan_way         = pipe_vway[4];
                  plan_victim      = pipe_vic[4];
                  trk_bus.cl_valid = 1'b1;
                  trk_bus.cl_tid   = tid_t'(p5_t);
                  trk_bus.cl_set   = set_vals[six];
                  trk_bus.cl_way   = way_t'(plan_way);
                  trk_bus.cl_line  = lines[plan_victim];
                end else begin
                  replay_do = 1'b1;
                end
                need_do = 1'b1;
              end else begin
                park_do = 1'b1;
              end
            end
          end
        end
        if (hold_do) begin
          hold_t   = p5_t;
          hold_six = six;
        end
      end
      plan_six = six;
    end
    // ---- Victim choice for the lookup in P4
    pipe_vway[3]      = -1;
    pipe_vic[3]       = -1;
    busy_bus.vic_line = '0;
    if (pipe_v[3] && !pipe_kill[3] && pipe_op[3].kind == LK_REQ) begin
      int        six4;
      way_mask_t busy4;
      way_mask_t claimed4;
      int        cands4   [$];
      six4     = line_set_ix[m_lidx[int'(pipe_op[3].tid)]];
      claimed4 = model_claimed(six4);
      busy4    = model_busy(six4) | claimed4;
      // The way the lookup in P5 takes in this cycle is left out, as the
      // pipeline's same-set wait would keep the two lookups apart.
      if (plan_six == six4 && (plan == 2 || plan == 3)) begin
        busy4[plan_way]    = 1'b1;
        claimed4[plan_way] = 1'b1;
      end
      if (hold_do && hold_six == six4) busy4[hold_way] = 1'b1;
      for (int w = 0; w < WAYS; w++) if (dir_v[six4][w] && !busy4[w]) cands4.push_back(w);
      if (cands4.size() == 0) begin
        for (int w = 0; w < WAYS; w++) if (dir_v[six4][w] && !claimed4[w]) cands4.push_back(w);
      end
      if (cands4.size() > 0) begin
        pipe_vway[3]      = cands4[below(cands4.size())];
        pipe_vic[3]       = dir_l[six4][pipe_vway[3]];
        busy_bus.vic_line = lines[pipe_vic[3]];
      end
    end

    // In the wake test the head of a claimed line is sometimes released in the
    // decision cycle of the claim. That refuses the claim and gives its miss a
    // ticket while recall trackers are free, and the miss parks with the
    // ticket when other misses claim every way first.
    if (wake_mode && plan == 3 && !hold5 && rel_k < 2 && lst[plan_victim].size() > 0) begin
      int h;
      bit free;
      h    = lst[plan_victim][0];
      free = m_phase[h] == M_ACTIVE && m_ack[h] == 0 && !m_ack_want[h] && !rel_mask[h];
      if (free && chance(release_pct)) begin
        rel_do[rel_k]            = 1'b1;
        rel_t[rel_k]             = h;
        rel_mask[h]              = 1'b1;
        trk_bus.rel_valid[rel_k] = 1'b1;
        trk_bus.rel_tid[rel_k]   = tid_t'(h);
        rel_k++;
      end
    end

    if (replay_do) begin
      trk_bus.replay_valid = 1'b1;
      trk_bus.replay_tid   = tid_t'(p5_t);
    end
    if (park_do) begin
      trk_bus.park_valid = 1'b1;
      trk_bus.park_tid   = tid_t'(p5_t);
    end
    trk_bus.tk_need = need_do;
    trk_bus.tk_park = park_do;
    if (inst_do) begin
      trk_bus.inst_valid = 1'b1;
      trk_bus.inst_tid   = tid_t'(p5_t);
      trk_bus.inst_aux   = tid_t'(m_aux[p5_t]);
    end

    // ---- Ingress
    // Requests arrive in any order, so a request on the line being recalled or
    // claimed in this cycle, or on the line chosen in P4 for the next cycle, is
    // sometimes moved to the front, or sent just now.
    race_line = -1;
    if (wake_mode && cyc == probe_at) begin
      if (!req_stalled) plant_probe();
    end else if ((plan == 2 || plan == 3) && chance(50)) race_line = plan_victim;
    else if (pipe_vic[3] >= 0 && chance(30)) race_line = pipe_vic[3];
    if (!req_stalled && race_line >= 0) begin
      for (int k = 1; k < ing_q.size(); k++) begin
        if (rq_lidx[ing_q[k]] == race_line) begin
          int moved;
          moved = ing_q[k];
          ing_q.delete(k);
          ing_q.push_front(moved);
          break;
        end
      end
      if (ing_q.size() == 0 || rq_lidx[ing_q[0]] != race_line) begin
        int a;
        a = below(n_agents);
        if (cyc <= gen_cycles && ag_out[a] < MAX_AGENT_REQ && !ag_line[a][race_line]) begin
          new_request(a, race_line, 1'b1);
        end
      end
    end
    req_pres = ing_q.size() > 0;
    rid      = req_pres ? ing_q[0] : -1;
    if (req_pres) begin
      req_bus.valid       = 1'b1;
      req_bus.bad         = rq_bad[rid];
      req_bus.opnd        = rq_opnd[rid];
      req_bus.hdr.opcode  = rq_op[rid];
      req_bus.hdr.src     = agent_t'(rq_agent[rid]);
      req_bus.hdr.txn     = rq_txn[rid];
      req_bus.hdr.addr    = {lines[rq_lidx[rid]], rq_word[rid], 3'b000};
      req_bus.hdr.atom_op = rq_atom[rid];
      req_bus.hdr.credit  = rq_credit[rid];

      // A credited resend sometimes names a class of which its agent holds no
      // grant, when the grant it spends is its lowest, so the home gives that
      // grant up. It is decided in a cycle in which the request is taken.
      if (!req_stalled) begin
        rq_sent_cls[rid] = rq_cls[rid];
        if (part_mode && rq_credit[rid] && !rq_bad[rid] && chance(
                wrong_pct
            ) && m_rspq.size() <= RSPQ_DEPTH - 2 && !m_pend && !hold4 && !hold5) begin
          int a;
          int c;
          int e;
          bit lowest;
          a      = rq_agent[rid];
          c      = rq_cls[rid];
          e      = below(NUM_CLS);
          lowest = m_unspent[a][c] > 0;
          for (int x = 0; x < c; x++) if (m_unspent[a][x] > 0) lowest = 1'b0;
          if (lowest && e != c && m_unspent[a][e] == 0) begin
            rq_wrong[rid]    = 1'b1;
            rq_sent_cls[rid] = e;
          end
        end
      end
      req_bus.hdr.cls = cls_t'(rq_sent_cls[rid]);
    end

    // ---- Busy query and response backpressure
    // The lookup in P2 asks for its own set and names its tracker. Without one,
    // a random set is asked for.
    bq_do           = chance(50);
    bq_six          = below(n_sets);
    busy_bus.q_req  = 1'b0;
    busy_bus.q_walk = 1'b0;
    busy_bus.q_tid  = '0;
    if (pipe_v[1] && !pipe_kill[1]) begin
      bq_do          = 1'b1;
      bq_six         = line_set_ix[m_lidx[int'(pipe_op[1].tid)]];
      busy_bus.q_req = pipe_op[1].kind == LK_REQ;
      busy_bus.q_tid = pipe_op[1].tid;
    end
    busy_bus.q_valid = bq_do;
    busy_bus.q_set   = set_vals[bq_six];
    rsp_rdy          = chance(rsp_ready_pct);
    rsp_bus.ready    = rsp_rdy;

  endfunction

  // ---- Partition of the general trackers ------------------------------------
  // From the counts at the start of the cycle and the registers of the cycle
  // before
  function automatic void partition();
    int p_sum;
    int k_sum;
    int free_unprom;
    p_sum = 0;
    k_sum = 0;
    for (int c = 0; c < NUM_CLS; c++) begin
      p_sum += m_prom[c];
      m_kept[c] = m_res_used[c] > m_held[c] ? m_res_used[c] - m_held[c] : 0;
      k_sum += m_kept[c];
      m_qn[c] = 0;
    end
    foreach (m_q_cls[k]) m_qn[m_q_cls[k]]++;
    free_unprom = m_gen_free - p_sum;
    m_shared    = free_unprom > k_sum ? free_unprom - k_sum : 0;
    elig_any    = 1'b0;
    for (int c = 0; c < NUM_CLS; c++) begin
      kept_ok[c]   = m_kept[c] > 0 && free_unprom > 0;
      shared_ok[c] = m_shared > 0 && m_held[c] + m_kept[c] < m_lim_used[c];
      elig[c]      = m_qn[c] > 0 && (kept_ok[c] || shared_ok[c]);
      elig_any     = elig_any | elig[c];
    end
  endfunction

  // ---- One cycle: answers ---------------------------------------------------
  function automatic void check_answers();

    // ---- Expected admission and grants, from the state at the start of the cycle
    ready_exp = m_rspq.size() <= RSPQ_DEPTH - 2 && !m_pend && !hold4 && !hold5;
    if (trk_bus.rel_hold !== hold4) fail($sformatf("rel_hold: expected %0b", hold4));
    if (req_bus.ready !== ready_exp) fail($sformatf("req.ready: expected %0b", ready_exp));
    fire = req_pres && ready_exp;
    partition();
    req_c     = fire ? rq_sent_cls[rid] : 0;
    take_resv = 1'b0;
    give_back = 1'b0;
    cred_err  = 1'b0;
    err_spend = 1'b0;
    spend_cls = 0;
    unc_admit = 1'b0;
    if (fire && rq_credit[rid]) begin
      int a;
      a = rq_agent[rid];
      if (m_unspent[a][req_c] > 0) begin
        take_resv = !rq_bad[rid];
        give_back = rq_bad[rid];
      end else begin
        cred_err = 1'b1;
        for (int d = NUM_CLS - 1; d >= 0; d--) begin
          if (m_unspent[a][d] > 0) begin
            err_spend = 1'b1;
            spend_cls = d;
          end
        end
      end
    end else if (fire && !rq_bad[rid]) begin
      unc_admit = m_qn[req_c] == 0 && (kept_ok[req_c] || shared_ok[req_c]) && !elig_any;
    end
    admit  = take_resv || unc_admit;
    gen_ok = !elig_any && m_shared > int'(unc_admit);
    grant  = elig_any && m_rspq.size() < RSPQ_DEPTH;
    pick_k = -1;
    if (grant) begin
      for (int k = 0; k < m_q_cls.size() && pick_k < 0; k++) if (elig[m_q_cls[k]]) pick_k = k;
    end

    // Credit error report of the previous cycle
    if (err_bus.valid !== m_err_pend) fail($sformatf("err.valid: expected %0b", m_err_pend));
    else if (m_err_pend && err_bus.rec !== m_err_rec) fail("credit error record");
    if (qos_bus.retry_valid !== m_rty_pend || (m_rty_pend && int'(qos_bus.retry_cls) != m_rty_cls))
      fail($sformatf("Retry count pulse: expected %0b class %0d", m_rty_pend, m_rty_cls));

    if (lookup_bus.n_valid !== admit) fail($sformatf("n_valid: expected %0b", admit));
    new_t = lookup_bus.n_op.tid;
    if (admit) begin
      if (int'(new_t) >= NUM_GEN_TRK || m_valid[new_t])
        fail($sformatf("request got tracker %0d", new_t));
      if (lookup_bus.n_op.kind != LK_REQ || lookup_bus.n_op.line != lines[rq_lidx[rid]] ||
          lookup_bus.n_op.opcode != rq_op[rid] || lookup_bus.n_op.src != agent_t'(rq_agent[rid])) begin
        fail("n_op fields");
      end
      if (atom_bus.opnd_valid !== (rq_op[rid] == OP_ATOMIC) ||
          (rq_op[rid] == OP_ATOMIC && (atom_bus.opnd_tid !== new_t || atom_bus.opnd !== rq_opnd[rid]))) begin
        fail("atomic operands");
      end
    end else if (atom_bus.opnd_valid !== 1'b0) begin
      fail("operands without an allocation");
    end

    // Line busy for the request: trackers left after this cycle's releases
    line_busy = 1'b0;
    if (fire) begin
      for (int t = 0; t < n_trk; t++) begin
        if (m_valid[t] && !rel_mask[t] && m_lidx[t] == rq_lidx[rid]) line_busy = 1'b1;
      end
    end

    // Recall and claim answers. A ticket holder takes its given tracker, and
    // a pass without a ticket takes one only when every ticket that can
    // proceed holds one.
    p5_held   = tk_pass_in(4) && pipe_held[4];
    p5_asg    = tk_pass_in(4) && pipe_asg[4];
    rsv_free  = tk_spare() > 0;
    rec_avail = p5_asg || (!p5_held && !m_pend && (rsv_free || gen_ok));
    if (tk_wait_any && !p5_asg) rec_avail = 1'b0;
    use_rsv   = p5_asg || rsv_free;
    rc_ok_exp = 1'b0;
    cl_ok_exp = 1'b0;
    rec_fit   = 1'b0;
    rec_port  = 1'b0;
    head_t    = -1;
    if (plan == 2) begin
      rec_fit = !line_tracked(plan_victim) && !(admit && rq_lidx[rid] == plan_victim);
      rec_port  = (admit && rq_lidx[rid] == plan_victim) ||
          (lst[plan_victim].size() > 0 && rel_mask[lst[plan_victim][0]]);
      rc_ok_exp = rec_avail && rec_fit;
      if (trk_bus.rc_ok !== rc_ok_exp) fail($sformatf("rc_ok: expected %0b", rc_ok_exp));
    end
    if (plan == 3) begin
      if (lst[plan_victim].size() > 0) head_t = lst[plan_victim][0];
      rec_fit   = head_t >= 0 && !rel_mask[head_t];
      rec_port  = head_t >= 0 && rel_mask[head_t];
      cl_ok_exp = rec_avail && rec_fit;
      if (trk_bus.cl_ok !== cl_ok_exp) fail($sformatf("cl_ok: expected %0b", cl_ok_exp));
    end
    rec_ok = rc_ok_exp || cl_ok_exp;
    rec_t  = trk_bus.rc_tid;
    if (rec_ok) begin
      if (m_valid[rec_t]) fail($sformatf("recall got busy tracker %0d", rec_t));
      if (use_rsv != (int'(rec_t) >= NUM_GEN_TRK))
        fail($sformatf("recall took tracker %0d, reserved expected %0b", rec_t, use_rsv));
      if (admit && rec_t == new_t) fail("request and recall got one tracker");
    end
    if (p5_asg && rec_fit && !rec_ok) fail("ticket holder refused its given tracker");

    // A probe deciding in the cycle after a wake-up. It is alone when only the
    // woken ticket keeps it from a free recall tracker.
    if (wake_mode && cyc == probe_at + 4 && tk_pass_in(4) && p5_t == probe_tid) begin
      n_probe++;
      if (tk_woke) begin
        n_probe_woke++;
        if ((plan == 2 || plan == 3) && !p5_held && rec_fit && !m_pend && (rsv_free || gen_ok) &&
            !tk_wait_other)
          n_probe_alone++;
      end
    end

    // Queue actions on the decision of the previous cycle, and the gift
    tk_take   = ev_v && !ev_held && !ev_use && (ev_want || ev_port);
    tk_leave  = ev_v && ev_held && (ev_use || (!ev_need && !ev_park));
    tk_pass   = ev_v && ev_held && !tk_leave && tk_given[ev_t] && (ev_asg || ev_park);
    tk_give   = 1'b0;
    tk_give_t = -1;
    for (int k = 0; k < NUM_TICKET; k++) begin
      if (tk_eligible(
              k
          ) && !(tk_leave && ev_t == k) && (tk_give_t < 0 || tk_stamp[k] < tk_stamp[tk_give_t]))
        tk_give_t = k;
    end
    if (tk_give_t >= 0 && tk_spare() > 0) begin
      tk_give = 1'b1;
      if (tk_pass_in(2) && int'(pipe_op[2].tid) == tk_give_t) tk_give = 1'b0;
      if (tk_pass_in(3) && int'(pipe_op[3].tid) == tk_give_t) tk_give = 1'b0;
    end
    for (int k = 0; k < NUM_TICKET; k++) begin
      if (dut.u_recall.tkt_take_m[k] !== (tk_take && ev_t == k) ||
          dut.u_recall.tkt_end_m[k] !== (tk_leave && ev_t == k) ||
          dut.u_recall.tkt_pass_m[k] !== (tk_pass && ev_t == k) ||
          dut.u_recall.tkt_give_m[k] !== (tk_give && tk_give_t == k)) begin
        fail($sformatf(
             "ticket %0d: take %0b end %0b pass %0b give %0b, expected %0b %0b %0b %0b",
             k,
             dut.u_recall.tkt_take_m[k],
             dut.u_recall.tkt_end_m[k],
             dut.u_recall.tkt_pass_m[k],
             dut.u_recall.tkt_give_m[k],
             tk_take && ev_t == k,
             tk_leave && ev_t == k,
             tk_pass && ev_t == k,
             tk_give && tk_give_t == k
             ));
      end
    end

    // Allocation pulse
    if (rec_ok) begin
      if (alloc_valid !== 1'b1 || alloc_tid !== rec_t) fail("recall allocation pulse");
    end else if (m_pend) begin
      if (alloc_valid !== 1'b1 || alloc_tid !== m_pend_tid) fail("pending request pulse");
    end else if (admit) begin
      if (alloc_valid !== 1'b1 || alloc_tid !== new_t) fail("request allocation pulse");
    end else if (alloc_valid !== 1'b0) begin
      fail("allocation pulse without an allocation");
    end

    // Response queue head
    if (rsp_bus.valid !== (m_rspq.size() > 0)) fail("rsp_out.valid");
    else if (m_rspq.size() > 0 && rsp_bus.hdr !== m_rspq[0]) begin
      fail($sformatf(
           "rsp_out header: expected op %0h dst %0d, seen op %0h dst %0d",
           m_rspq[0].opcode,
           m_rspq[0].dst,
           rsp_bus.hdr.opcode,
           rsp_bus.hdr.dst
           ));
    end

    // Follow-ups of the recall or claim answer
    if (plan == 2) begin
      if (rc_ok_exp) begin
        hold_do  = 1'b1;
        hold_t   = p5_t;
        hold_six = plan_six;
        hold_way = plan_way;
      end else begin
        replay_do            = 1'b1;
        trk_bus.replay_valid = 1'b1;
        trk_bus.replay_tid   = tid_t'(p5_t);
      end
    end
    if (plan == 3 && !cl_ok_exp) begin
      replay_do            = 1'b1;
      trk_bus.replay_valid = 1'b1;
      trk_bus.replay_tid   = tid_t'(p5_t);
    end
    if (hold_do) begin
      trk_bus.hold_valid = 1'b1;
      trk_bus.hold_tid   = tid_t'(hold_t);
      trk_bus.hold_set   = set_vals[hold_six];
      trk_bus.hold_way   = way_t'(hold_way);
    end

    // Pipeline takes
    q_take = 1'b0;
    n_take = 1'b0;
    if (chance(take_pct)) begin
      if (lookup_bus.q_valid && (!lookup_bus.n_valid || chance(70))) q_take = 1'b1;
      else if (lookup_bus.n_valid) n_take = 1'b1;
    end
    inst_offer = lookup_bus.q_valid && lookup_bus.q_op.kind == LK_INSTALL && cyc > probe_at + 4;
    if (wake_mode && cyc == probe_at) begin
      q_take    = 1'b0;
      n_take    = admit;
      probe_tid = admit ? int'(new_t) : -1;
    end else if (wake_mode && inst_offer && wakes_ticket(lookup_bus.q_op.tid)) begin
      q_take       = 1'b1;
      n_take       = 1'b0;
      probe_at     = cyc + 2;
      probe_inst_t = int'(lookup_bus.q_op.tid);
    end
    lookup_bus.q_take = q_take;
    lookup_bus.n_take = n_take;
    if (lookup_bus.q_valid) begin
      int t;
      t = int'(lookup_bus.q_op.tid);
      if (!m_valid[t] || m_phase[t] != M_READY)
        fail($sformatf("offered tracker %0d is not ready", t));
      else if (lookup_bus.q_op.line != lines[m_lidx[t]] ||
               (lookup_bus.q_op.kind == LK_INSTALL) != m_inst[t])
        fail("q_op fields");
    end

    // Busy expectation: state at the start of the cycle plus this cycle's hold and claim
    if (bq_do) begin
      bq_busy    = model_busy(bq_six);
      bq_claimed = model_claimed(bq_six);
      if (hold_do && hold_six == bq_six) bq_busy[hold_way] = 1'b1;
      if (cl_ok_exp && plan_six == bq_six) bq_claimed[plan_way] = 1'b1;
    end
    bq_pending = bq_do;

  endfunction

  // ---- One cycle: model update ----------------------------------------------
  function automatic void apply_cycle();
    for (int k = 0; k < NUM_GEN_TRK; k++) tk_parked_at[k] = m_valid[k] && m_phase[k] == M_PARKED;

    // ---- Apply the cycle to the model
    // Responses leave, then this cycle's answer and grant are queued
    if (rsp_bus.valid && rsp_rdy && m_rspq.size() > 0) begin
      agent_msg_t msg;
      msg.due = cyc + below(net_delay + 1);
      msg.hdr = m_rspq.pop_front();
      net_agent.push_back(msg);
    end

    // Releases
    for (int k = 0; k < 2; k++) begin
      if (rel_do[k]) begin
        int t;
        int lidx;
        t    = rel_t[k];
        lidx = m_lidx[t];
        if (lst[lidx].size() == 0 || lst[lidx][0] != t)
          fail($sformatf("released tracker %0d is not a head", t));
        else void'(lst[lidx].pop_front());
        if (lst[lidx].size() > 0) begin
          int s;
          s          = lst[lidx][0];
          m_phase[s] = M_READY;
          m_since[s] = cyc;
        end
        m_valid[t]  = 1'b0;
        m_hold_v[t] = 1'b0;
        if (t < NUM_GEN_TRK) m_gen_free++;
        if (!m_recall[t]) begin
          finish_request(m_rid[t]);
          m_held[m_cls[t]]--;
        end
        n_rel++;
        last_rel = cyc;
      end
    end

    // Answer to the request first, then the grant
    if (fire && !admit) begin
      flit_hdr_t a;
      a        = '0;
      a.opcode = (rq_bad[rid] || cred_err) ? OP_COMP : OP_RETRY;
      a.dst    = agent_t'(rq_agent[rid]);
      a.txn    = rq_txn[rid];
      a.addr   = {lines[rq_lidx[rid]], rq_word[rid], 3'b000};
      a.cls    = (rq_bad[rid] || cred_err) ? '0 : cls_t'(req_c);
      a.err    = rq_bad[rid] || cred_err;
      m_rspq.push_back(a);
    end
    if (grant) begin
      flit_hdr_t g;
      int        ga;
      int        gc;
      ga = m_q_agent[pick_k];
      gc = m_q_cls[pick_k];
      m_q_agent.delete(pick_k);
      m_q_cls.delete(pick_k);
      g        = '0;
      g.opcode = OP_CREDIT_GRANT;
      g.dst    = agent_t'(ga);
      g.cls    = cls_t'(gc);
      m_rspq.push_back(g);
      m_prom[gc]++;
      m_held[gc]++;
      m_unspent[ga][gc]++;
      n_grant++;
    end
    if (take_resv || give_back) begin
      m_unspent[rq_agent[rid]][req_c]--;
      m_prom[req_c]--;
      if (give_back) m_held[req_c]--;
    end
    if (err_spend) begin
      m_unspent[rq_agent[rid]][spend_cls]--;
      m_prom[spend_cls]--;
      m_held[spend_cls]--;
    end
    m_err_pend = cred_err;
    m_rty_pend = fire && !admit && !rq_bad[rid] && !cred_err;
    m_rty_cls  = req_c;
    if (cred_err) begin
      m_err_rec           = '0;
      m_err_rec.cls       = ERR_PROTO;
      m_err_rec.detail    = PE_CREDIT;
      m_err_rec.line      = lines[rq_lidx[rid]];
      m_err_rec.src_valid = 1'b1;
      m_err_rec.src       = ERR_SRC_W'(rq_agent[rid]);
    end

    // Recall or claim allocation, ordered after the request in age
    if (admit) m_seq[new_t] = seq_ctr++;
    if (rec_ok) begin
      int c;
      c             = int'(rec_t);
      m_valid[c]    = 1'b1;
      m_recall[c]   = 1'b1;
      m_lidx[c]     = plan_victim;
      m_rid[c]      = -1;
      m_seq[c]      = seq_ctr++;
      m_hold_v[c]   = 1'b0;
      m_claim_v[c]  = 1'b0;
      m_ack[c]      = 0;
      m_ack_want[c] = 1'b0;
      if (c < NUM_GEN_TRK) m_gen_free--;
      if (rc_ok_exp) begin
        if (lst[plan_victim].size() != 0) fail("recall on a tracked line");
        lst[plan_victim].push_back(c);
        m_inst[c] = 1'b0;
        m_phase[c] = M_ACTIVE;
        m_rel_at[c] = cyc + between(rc_rel_min, rc_rel_max);
        dir_l[plan_six][plan_way] = m_lidx[p5_t];
        n_rc_ok++;
      end else begin
        lst[plan_victim].insert(1, c);
        m_inst[c]         = 1'b1;
        m_aux[c]          = p5_t;
        m_phase[c]        = M_WAIT;
        m_phase[p5_t]     = M_INSTALL;
        m_claim_v[p5_t]   = 1'b1;
        m_claim_six[p5_t] = plan_six;
        m_claim_way[p5_t] = plan_way;
        n_claim++;
        if (admit && rq_lidx[rid] == plan_victim && lst[plan_victim].size() == 2) n_link_recall++;
      end
    end else if (plan == 2) begin
      n_rc_no++;
    end else if (plan == 3) begin
      n_claim_no++;
    end

    // Request outcome
    if (fire) begin
      int lidx;
      lidx = rq_lidx[rid];
      void'(ing_q.pop_front());
      if (rq_bad[rid]) begin
        n_err++;
      end else if (cred_err) begin
        n_wrong++;
      end else if (admit) begin
        m_cls[new_t] = req_c;
        if (unc_admit) begin
          m_held[req_c]++;
          if (kept_ok[req_c]) n_kept_alloc++;
        end
        m_valid[new_t]    = 1'b1;
        m_recall[new_t]   = 1'b0;
        m_inst[new_t]     = 1'b0;
        m_lidx[new_t]     = lidx;
        m_rid[new_t]      = rid;
        m_hold_v[new_t]   = 1'b0;
        m_claim_v[new_t]  = 1'b0;
        m_ack[new_t]      = 0;
        m_ack_want[new_t] = 1'b0;
        m_gen_free--;
        n_alloc++;
        lst[lidx].push_back(int'(new_t));
        if (line_busy) begin
          m_phase[new_t] = M_WAIT;
          if (lst[lidx].size() < 2) fail("model list lost its head");
        end else begin
          m_phase[new_t] = n_take ? M_ISSUED : M_READY;
          m_since[new_t] = cyc;
          if (lst[lidx].size() != 1) fail("request found a busy line idle");
        end
        if (rq_first[rid] >= 0) begin
          int ahead;
          ahead = alloc_cnt_line[lidx] - rq_snap[rid];
          if (ahead > max_ahead) max_ahead = ahead;
        end
        alloc_cnt_line[lidx]++;
      end else begin
        m_q_agent.push_back(rq_agent[rid]);
        m_q_cls.push_back(req_c);
        n_retry++;
        if (m_qn[req_c] == 0 && !elig_any && m_shared > 0 && !kept_ok[req_c]) n_limit_retry++;
        if (rq_first[rid] < 0) begin
          rq_first[rid] = cyc;
          rq_snap[rid]  = alloc_cnt_line[lidx];
        end
      end
    end
    if (admit && line_busy && n_take) n_kill_seen++;
    req_stalled = req_pres && !fire;
    m_pend      = rec_ok && admit;
    m_pend_tid  = new_t;
    if (m_pend) n_pend++;

    // Recall queue: this cycle's actions, then the decision for the next.
    // The pass entering P4 keeps the ticket as it stood in P3.
    begin
      bit held3;
      bit asg3;
      held3 = tk_pass_in(2) && tk_held[int'(pipe_op[2].tid)];
      asg3  = held3 && tk_given[int'(pipe_op[2].tid)];
      if (tk_take) begin
        tk_held[ev_t]  = 1'b1;
        tk_stamp[ev_t] = tk_ctr++;
        tk_since[ev_t] = cyc;
        n_tk_take++;
        if (!ev_want) n_tk_port++;
      end
      if (tk_leave) begin
        tk_held[ev_t]  = 1'b0;
        tk_given[ev_t] = 1'b0;
        n_tk_end++;
      end
      if (tk_pass) begin
        tk_given[ev_t] = 1'b0;
        tk_since[ev_t] = cyc;
        n_tk_pass++;
      end
      if (tk_give) begin
        tk_given[tk_give_t] = 1'b1;
        if (cyc - tk_since[tk_give_t] > max_tk_wait) max_tk_wait = cyc - tk_since[tk_give_t];
        n_tk_give++;
      end
      ev_v    = p5_v && p5.kind == LK_REQ;
      ev_t    = p5_t;
      ev_held = p5_held;
      ev_asg  = p5_asg;
      ev_use  = rec_ok;
      ev_need = need_do;
      ev_park = park_do;
      ev_want = rec_fit && !rec_ok;
      ev_port = rec_port;
      for (int k = 4; k > 3; k--) begin
        pipe_held[k] = pipe_held[k-1];
        pipe_asg[k]  = pipe_asg[k-1];
      end
      pipe_held[3] = held3;
      pipe_asg[3]  = asg3;
    end

    // Lookup issue
    for (int k = 4; k > 0; k--) begin
      pipe_op[k]   = pipe_op[k-1];
      pipe_v[k]    = pipe_v[k-1];
      pipe_n[k]    = pipe_n[k-1];
      pipe_kill[k] = pipe_kill[k-1];
      pipe_vway[k] = pipe_vway[k-1];
      pipe_vic[k]  = pipe_vic[k-1];
    end
    pipe_v[1] = 1'b0;
    if (q_take) begin
      int t;
      t            = int'(lookup_bus.q_op.tid);
      pipe_op[1]   = lookup_bus.q_op;
      pipe_v[1]    = 1'b1;
      pipe_n[1]    = 1'b0;
      pipe_kill[1] = 1'b0;
      // Trackers that became ready together are issued oldest first
      for (int u = 0; u < n_trk; u++) begin
        if (u != t && m_valid[u] && m_phase[u] == M_READY && m_since[u] == m_since[t] && m_seq[u] < m_seq[t]) begin
          fail($sformatf(
               "tracker %0d issued before older tracker %0d, both ready since cycle %0d",
               t,
               u,
               m_since[t]
               ));
        end
      end
      m_phase[t] = M_ISSUED;
    end else if (n_take) begin
      pipe_op[1]   = lookup_bus.n_op;
      pipe_v[1]    = 1'b1;
      pipe_n[1]    = 1'b1;
      pipe_kill[1] = line_busy;
    end

    // Claims resolved in the previous cycle wake their set
    if (m_wake_v) begin
      for (int t = 0; t < n_trk; t++) begin
        if (m_valid[t] && m_phase[t] == M_PARKED && line_set_ix[m_lidx[t]] == m_wake_six) begin
          m_phase[t] = M_READY;
          m_since[t] = cyc;
          n_wake++;
        end
      end
    end

    // Effects of the P5 decision
    if (replay_do) begin
      m_phase[p5_t] = M_READY;
      m_since[p5_t] = cyc;
    end
    if (park_do) begin
      n_park++;
      if (m_wake_v && m_wake_six == plan_six) begin
        m_phase[p5_t] = M_READY;
        m_since[p5_t] = cyc;
      end else begin
        m_phase[p5_t] = M_PARKED;
      end
    end
    if (active_do) begin
      m_phase[p5_t]    = M_ACTIVE;
      m_rel_at[p5_t]   = cyc + between(rel_min, rel_max);
      m_ack_want[p5_t] = chance(40);
    end
    if (hold_do) begin
      int hl;
      hl = m_lidx[hold_t];
      m_hold_v[hold_t] = 1'b1;
      m_hold_six[hold_t] = hold_six;
      m_hold_way[hold_t] = hold_way;
      m_phase[hold_t] = M_ACTIVE;
      m_rel_at[hold_t] = cyc +
          ((fair_mode && hl == 0) ? between(2, hot_rel_max) : between(rel_min, rel_max));
      m_ack_want[hold_t] = chance(40);
      if (plan == 1) begin
        dir_v[hold_six][hold_way] = 1'b1;
        dir_l[hold_six][hold_way] = hl;
      end
    end
    m_wake_v = 1'b0;
    if (p5_v && p5_t == probe_inst_t) probe_inst_t = -1;
    if (inst_do) begin
      int aux;
      aux                       = m_aux[p5_t];
      m_inst[p5_t]              = 1'b0;
      m_phase[p5_t]             = M_ACTIVE;
      m_rel_at[p5_t]            = cyc + between(rc_rel_min, rc_rel_max);
      m_claim_v[aux]            = 1'b0;
      dir_l[hold_six][hold_way] = m_lidx[aux];
      m_wake_v                  = 1'b1;
      m_wake_six                = hold_six;
      n_inst++;
    end

    tk_wait_any   = 1'b0;
    tk_woke       = 1'b0;
    tk_wait_other = 1'b0;
    for (int k = 0; k < NUM_TICKET; k++) begin
      if (tk_held[k] && !tk_given[k] &&
          !(k < NUM_GEN_TRK && tk_parked_at[k] && m_phase[k] == M_PARKED))
        tk_wait_any = 1'b1;
      if (tk_held[k] && !tk_given[k] && k < NUM_GEN_TRK && tk_parked_at[k]) begin
        if (m_phase[k] != M_PARKED) begin
          tk_woke = 1'b1;
          n_tk_woke++;
        end
      end else if (tk_held[k] && !tk_given[k]) begin
        tk_wait_other = 1'b1;
      end
    end

    // Ack counters
    if (load_do) begin
      m_ack[load_t]      = load_n;
      m_ack_want[load_t] = 1'b0;
    end
    for (int k = 0; k < 2; k++) if (dec_do[k]) m_ack[dec_t[k]]--;

    // The registers written in this cycle are used from the next
    for (int c = 0; c < NUM_CLS; c++) begin
      m_res_used[c] = int'(drv_res[c]);
      m_lim_used[c] = int'(drv_lim[c]);
    end
  endfunction

  // ---- Drain ----------------------------------------------------------------
  function automatic bit idle();
    if (ing_q.size() > 0 || net_home.size() > 0 || net_agent.size() > 0 || m_rspq.size() > 0)
      return 1'b0;
    for (int a = 0; a < n_agt; a++) if (ag_out[a] > 0) return 1'b0;
    for (int t = 0; t < n_trk; t++) if (m_valid[t]) return 1'b0;
    return 1'b1;
  endfunction

  // ---- Main -----------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "random";
    rng_state = 32'h9e37_79b9 ^ ($unsigned(seed) * 32'h85eb_ca6b);
    if (rng_state == 0) rng_state = 1;
    n_trk       = NUM_TRK;
    n_agt       = NUM_AGENTS;
    n_max_lines = MAX_LINES;
    configure();

    tk_woke       = 1'b0;
    tk_wait_other = 1'b0;
    probe_at      = -100;
    probe_tid     = -1;
    probe_inst_t  = -1;
    n_tk_woke     = 0;
    n_probe       = 0;
    n_probe_woke  = 0;
    n_probe_alone = 0;

    for (int t = 0; t < n_trk; t++) begin
      m_valid[t]   = 1'b0;
      m_phase[t]   = M_WAIT;
      m_hold_v[t]  = 1'b0;
      m_claim_v[t] = 1'b0;
      m_inst[t]    = 1'b0;
      m_ack[t]     = 0;
    end
    for (int s = 0; s < MAX_SETS; s++) for (int w = 0; w < WAYS; w++) dir_v[s][w] = 1'b0;

    // The wake test starts with both sets full, so every miss needs a recall
    if (wake_mode) begin
      for (int s = 0; s < n_sets; s++) begin
        for (int w = 0; w < WAYS; w++) begin
          dir_v[s][w] = 1'b1;
          dir_l[s][w] = s * n_tags + w;
        end
      end
    end
    for (int k = 0; k < n_max_lines; k++) alloc_cnt_line[k] = 0;
    for (int a = 0; a < n_agt; a++) begin
      ag_out[a] = 0;
      for (int c = 0; c < NUM_CLS; c++) begin
        ag_grants[a][c] = 0;
        m_unspent[a][c] = 0;
      end
      ag_txn[a] = 0;
      ag_hot[a] = 0;
      for (int k = 0; k < n_max_lines; k++) ag_line[a][k] = 1'b0;
    end
    for (int k = 0; k < 5; k++) begin
      pipe_v[k]    = 1'b0;
      pipe_n[k]    = 1'b0;
      pipe_kill[k] = 1'b0;
      pipe_vway[k] = -1;
      pipe_vic[k]  = -1;
    end
    for (int k = 0; k < NUM_TICKET; k++) begin
      tk_held[k]  = 1'b0;
      tk_given[k] = 1'b0;
      tk_stamp[k] = 0;
      tk_since[k] = 0;
    end
    for (int k = 0; k < 5; k++) begin
      pipe_held[k] = 1'b0;
      pipe_asg[k]  = 1'b0;
    end
    tk_ctr      = 0;
    ev_v        = 1'b0;
    tk_wait_any = 1'b0;
    m_gen_free  = NUM_GEN_TRK;
    for (int c = 0; c < NUM_CLS; c++) begin
      m_prom[c]     = 0;
      m_held[c]     = 0;
      m_res_used[c] = 0;
      m_lim_used[c] = NUM_GEN_TRK;
      drv_res[c]    = '0;
      drv_lim[c]    = trk_cnt_t'(NUM_GEN_TRK);
    end
    m_err_pend    = 1'b0;
    m_rty_pend    = 1'b0;
    m_rty_cls     = 0;
    m_err_rec     = '0;
    n_wrong       = 0;
    n_reg         = 0;
    n_kept_alloc  = 0;
    n_limit_retry = 0;
    m_pend        = 1'b0;
    m_wake_v      = 1'b0;
    bq_pending    = 1'b0;
    req_stalled   = 1'b0;
    seq_ctr       = 0;
    rid_ctr       = 0;
    errors        = 0;
    max_ahead     = 0;
    last_rel      = 0;
    cyc           = 0;

    // Reset with the inputs quiet
    rst_n         = 1'b0;
    quiet_inputs();
    busy_bus.q_valid  = 1'b0;
    busy_bus.q_set    = '0;
    busy_bus.vic_line = '0;
    busy_bus.q_req    = 1'b0;
    busy_bus.q_walk   = 1'b0;
    busy_bus.q_tid    = '0;
    rsp_bus.ready     = 1'b0;
    rsp_bus.done      = 1'b0;
    rsp_bus.done_tid  = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    forever begin
      @(negedge clk);
      drive_cycle();
      #1;
      check_answers();
      #1;
      apply_cycle();
      if (cyc > gen_cycles && idle()) break;
      if (cyc > gen_cycles + DRAIN_LIMIT) begin
        fail("trackers did not drain");
        break;
      end
      if (cyc - last_rel > 5000 && !idle()) begin
        fail("no release for 5000 cycles");
        break;
      end
    end

    repeat (3) begin
      @(negedge clk);
      drive_cycle();
      #1;
      check_answers();
      #1;
      apply_cycle();
    end
    if (trk_bus.ent_valid !== '0) fail("trackers left valid after drain");
    for (int a = 0; a < n_agt; a++)
    for (int c = 0; c < NUM_CLS; c++) begin
      if (ag_grants[a][c] != 0)
        fail($sformatf("agent %0d kept %0d grants of class %0d", a, ag_grants[a][c], c));
    end
    for (int c = 0; c < NUM_CLS; c++) begin
      if (m_prom[c] != 0 || m_held[c] != 0)
        fail($sformatf("class %0d left %0d promised, %0d held after drain", c, m_prom[c], m_held[c]
             ));
    end
    if (m_q_cls.size() != 0) fail("grant queue left after drain");

    $display(
        "tb_tracker %s: %0d cycles, %0d allocations, %0d retries, %0d grants, %0d errors answered",
        test, cyc, n_alloc, n_retry, n_grant, n_err);
    $display(
        "tb_tracker %s: recalls %0d taken %0d refused, claims %0d taken %0d refused, %0d parks, %0d wakes",
        test, n_rc_ok, n_rc_no, n_claim, n_claim_no, n_park, n_wake);
    $display(
        "tb_tracker %s: %0d installs, %0d releases, %0d killed offers, %0d links behind a new recall, %0d held pulses",
        test, n_inst, n_rel, n_kill_seen, n_link_recall, n_pend);
    $display(
        "tb_tracker %s: tickets %0d taken (%0d for a head or request in the decision cycle), %0d gifts, %0d passed on, %0d ended, longest wait %0d cycles",
        test, n_tk_take, n_tk_port, n_tk_give, n_tk_pass, n_tk_end, max_tk_wait);
    $display(
        "tb_tracker %s: most other allocations on a line between a Retry and its allocation: %0d",
        test, max_ahead);
    if (wake_mode) begin
      $display(
          "tb_tracker %s: %0d wake-ups of a ticket, %0d probes, %0d after a wake-up, %0d with only the woken ticket waiting",
          test, n_tk_woke, n_probe, n_probe_woke, n_probe_alone);
      if (n_probe_alone == 0)
        fail("no probe decided after a wake-up with only the woken ticket waiting");
    end
    for (int k = 0; k < NUM_TICKET; k++)
    if (tk_held[k]) fail($sformatf("ticket %0d left after drain", k));
    if (test == "queue" && (n_tk_give < 20 || n_tk_pass == 0))
      fail("the queue test gave too few tickets a tracker or passed none on");
    if (part_mode) begin
      $display(
          "tb_tracker %s: %0d register writes, %0d wrong-class credited requests, %0d kept allocations, %0d retries at a limit",
          test, n_reg, n_wrong, n_kept_alloc, n_limit_retry);
      if (n_reg == 0 || n_wrong == 0 || n_kept_alloc == 0 || n_limit_retry == 0)
        fail(
            "the partition test missed a register write, a wrong class, a kept allocation or a limit");
    end
    if (!part_mode && max_ahead > NUM_AGENTS - 1)
      fail($sformatf("a retried request was passed by %0d others on its line", max_ahead));

    if (errors == 0) $display("TEST PASSED tb_tracker %s seed=%0d", test, seed);
    $finish;
  end

  // ---- Watchdog -------------------------------------------------------------
  initial begin
    #(64'(PERIOD) * 200000);
    fail("watchdog expired");
    $finish;
  end

endmodule

// Cover points of the partition, counted when the bench runs with coverage
bind hk_retry hk_tb_cov_retry u_tb_cov_retry (
    .clk       (clk),
    .rst_n     (u_arm.armed),
    .req_valid (ctl.req_valid),
    .req_credit(ctl.req_credit),
    .req_cls   (ctl.req_cls),
    .gen_free  (ctl.gen_free),
    .admit     (ctl.admit),
    .unc_admit (unc_admit),
    .retry     (retry),
    .cred_err  (cred_err),
    .err_spend (err_spend),
    .grant     (grant),
    .pick_cls  (pick_cls),
    .rec_gen   (ctl.rec_gen),
    .rsp_valid (rsp_out.valid),
    .rsp_ready (rsp_out.ready),
    .rsp_opcode(rsp_out.hdr.opcode),
    .elig_any  (elig_any),
    .kept_ok   (u_chk.kept_ok_c),
    .shared_ok (shared_ok),
    .shared_gt0(shared_gt0),
    .queued    (queued),
    .reserve   (qos.reserve),
    .limit     (qos.limit)
);
