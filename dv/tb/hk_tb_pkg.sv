// ============================================================================
// hk_tb_pkg.sv  Testbench types, knobs and model imports
// ============================================================================

package hk_tb_pkg;
  import hk_pkg::*;

  // ---- Reference model -------------------------------------------------------
  typedef bit [HDR_W-1:0] hdr_bits_t;
  typedef bit [2*DATA_W-1:0] line_data_t;

  import "DPI-C" function void hkm_init(
    input int num_agents,
    input int seed,
    input int verbose
  );
  import "DPI-C" function int hkm_flit(
    input int cycle,
    input int where,
    input int src_node,
    input int dst_node,
    input bit [HDR_W-1:0] hdr,
    input bit [255:0] data
  );
  import "DPI-C" function int hkm_store(
    input int cycle,
    input int agent,
    input longint line,
    input bit [511:0] value
  );
  import "DPI-C" function int hkm_commit(
    input int cycle,
    input longint line,
    input int state,
    input bit [63:0] sharers,
    input int owner,
    input int tid
  );
  import "DPI-C" function int hkm_victim(
    input int cycle,
    input longint line,
    input int tid
  );
  import "DPI-C" function int hkm_mem_read(
    input int cycle,
    input longint line,
    input bit [511:0] value,
    input int poison
  );
  import "DPI-C" function int hkm_mem_write(
    input int cycle,
    input longint line,
    input bit [511:0] value,
    input int poison
  );
  import "DPI-C" function int hkm_cycle(input int cycle);
  import "DPI-C" function int hkm_final(input int cycle);
  import "DPI-C" function void hkm_slice(input int slice_id);
  import "DPI-C" function int hkm_fence(
    input int cycle,
    input longint line
  );
  import "DPI-C" function int hkm_expect_agent_fault(
    input int cycle,
    input int agent
  );
  import "DPI-C" function int hkm_max_retry_wait();
  import "DPI-C" function longint hkm_stat(input int id);
  import "DPI-C" function string hkm_stat_name(input int id);
  import "DPI-C" function void hkm_report();
  import "DPI-C" function int hkm_apb(
    input int cycle,
    input int write,
    input int addr,
    input int data
  );
  import "DPI-C" function int hkm_apb_err(
    input int cycle,
    input int write,
    input int addr,
    input int data
  );
  import "DPI-C" function int hkm_mem_qos(
    input int cycle,
    input int write,
    input longint line,
    input int qos
  );

  // ---- Nodes and flits -------------------------------------------------------
  localparam int HOME = NUM_AGENTS;
  localparam int NUM_NODES = NUM_AGENTS + 1;
  localparam int WHEEL = 4096;
  localparam int MAX_DELAY = WHEEL - 1;

  typedef struct {
    int        src;
    int        dst;
    chan_e     ch;
    flit_hdr_t hdr;
    beat_t     data;
  } tb_flit_t;

  // Core operations drawn by the agents
  typedef enum int {
    CORE_RS  = 0,
    CORE_RU  = 1,
    CORE_CU  = 2,
    CORE_WB  = 3,
    CORE_EV  = 4,
    CORE_AT  = 5,
    CORE_ST  = 6,
    CORE_NUM = 7
  } core_op_e;

  // ---- Reset timing -------------------------------------------------------------
  // Cycle n of a deassertion follows edge n, the first edge with rst_n sampled
  // high being edge 0
  localparam int RST_IO_CYCLE = 257;
  localparam int RST_CRD_CYCLE = 258;
  localparam int RST_STEADY_CYCLE = 1000;

  // ---- Shared run state --------------------------------------------------------
  // cycle is the index of the cycle in progress. It is updated with <=, so a
  // block that samples at the rising edge sees the cycle that just ended.
  int cycle;
  int seed;
  int slice;
  int verbose;
  bit model_on;
  int model_errors;
  int tb_errors;
  int last_progress;
  int mem_pending;
  int outstanding;
  longint cold_next;

  // ---- Knobs -------------------------------------------------------------------
  // Network
  int net_delay_min;
  int net_delay_max;
  int net_extra[32];
  int net_extra_src[NUM_NODES];
  int in_skip_pct[3];
  int in_stall_pm;
  int in_stall_len;
  int out_depth;
  int out_rtn_pct[NUM_CH];
  int out_stall_pm;
  int out_stall_len;

  // Agents
  int active_agents;
  int issue_pm;
  int agent_max_out;
  int global_max_out;
  int weight[CORE_NUM];
  int cu_from_i;
  longint pool[$];
  bit hot_on;
  longint hot_line;
  int stream_mode;
  int stream_from;
  int cold_set;
  int cold_sets[$];
  bit random_on;

  // Stashing: agents that decline, StashAck hold in the network, and the
  // share of random I/O writes that ask for a stash
  int stash_decline_pct;
  bit [63:0] stash_decline_force;
  int stash_ack_hold;
  int stash_pct;

  // Memory
  int mem_lat;
  int mem_jitter;
  int mem_ar_pct;
  int mem_aw_pct;
  int mem_w_pct;
  int mem_r_gap_pct;
  int mem_b_gap_pct;
  bit mem_interleave;
  int mem_err_pct;
  int mem_poison_pct;
  int mem_bresp_err_pct;
  int mem_err_line[longint];

  // Watchdog
  int wd_idle;
  int wd_budget;

  // Measurements
  bit meas_on;
  int meas_rbusy;
  int meas_aw;
  int hot_commits;
  int hot_wait_start[NUM_AGENTS];
  int hot_wait_max;
  int hot_done;

  // Stash messages seen at the agents
  int stash_data_seen;
  int stash_acc_sent;
  int stash_dec_sent;

  // Directory commit of the cycle, driven by the commit monitor for the I/O
  // slot checker
  logic       hook_valid;
  line_t      hook_line;
  dir_entry_t hook_entry;
  tid_t       hook_tid;
  logic       hook_vic_valid;
  line_t      hook_vic_line;

  // Event logs of the directed tests: every inbound flit and every commit
  typedef struct {
    int      cycle;
    int      src;
    opcode_e op;
    longint  line;
  } tb_accept_t;

  typedef struct {
    int     cycle;
    longint line;
    int     state;
    int     owner;
    bit     victim;
    longint victim_line;
  } tb_commit_t;

  bit log_on;
  tb_accept_t accept_log[$];
  tb_commit_t commit_log[$];

  // Waits of the recall queue tickets (one per general tracker, one for the
  // walk), each from its start to the gift of a recall tracker or to the
  // cycle it was given up (finish), with its position in the queue and the
  // cycle in which the ticket next used or passed on the tracker given (used)
  localparam int TICKET_SLOTS = NUM_GEN_TRK + 1;
  localparam int TICKET_WAIT_TAKE = 0;
  localparam int TICKET_WAIT_PASS = 1;
  localparam int TICKET_WAIT_WAKE = 2;

  typedef struct {
    int ticket;
    int kind;
    int taken;
    int start;
    int finish;
    bit gift;
    int used;
    int position;
  } tb_ticket_wait_t;

  tb_ticket_wait_t ticket_waits[$];
  int ticket_wait_list[TICKET_SLOTS][$];
  int ticket_takes;
  int ticket_gives;
  int ticket_passes;
  int ticket_stops;
  int ticket_leaves;
  int ticket_live;
  int ticket_longest_queue;

  // CompData checked against memory: served while memory still held older data
  bit bypass_watch[longint];
  int bypass_served;
  int bypass_checked;

  localparam int MEM_ERR_SLVERR = 1;
  localparam int MEM_ERR_POISON = 2;

  function automatic void set_defaults();
    net_delay_min = 0;
    net_delay_max = 20;
    foreach (net_extra[i]) net_extra[i] = 0;
    foreach (net_extra_src[i]) net_extra_src[i] = 0;
    foreach (in_skip_pct[i]) in_skip_pct[i] = 0;
    in_stall_pm  = 0;
    in_stall_len = 0;
    out_depth    = 8;
    foreach (out_rtn_pct[i]) out_rtn_pct[i] = 100;
    out_stall_pm    = 0;
    out_stall_len   = 0;
    active_agents   = NUM_AGENTS;
    issue_pm        = 100;
    agent_max_out   = MAX_AGENT_REQ;
    global_max_out  = 1 << 20;
    weight[CORE_RS] = 30;
    weight[CORE_RU] = 20;
    weight[CORE_CU] = 15;
    weight[CORE_WB] = 15;
    weight[CORE_EV] = 10;
    weight[CORE_AT] = 5;
    weight[CORE_ST] = 25;
    cu_from_i       = 0;
    pool.delete();
    hot_on      = 1'b0;
    hot_line    = 0;
    stream_mode = 0;
    stream_from = 0;
    cold_set    = -1;
    cold_sets.delete();
    random_on         = 1'b0;
    stash_decline_pct   = 0;
    stash_decline_force = '0;
    stash_ack_hold      = 0;
    stash_pct           = 0;
    stash_data_seen     = 0;
    stash_acc_sent      = 0;
    stash_dec_sent      = 0;
    mem_lat           = 50;
    mem_jitter        = 0;
    mem_ar_pct        = 100;
    mem_aw_pct        = 100;
    mem_w_pct         = 100;
    mem_r_gap_pct     = 0;
    mem_b_gap_pct     = 0;
    mem_interleave    = 1'b0;
    mem_err_pct       = 0;
    mem_poison_pct    = 0;
    mem_bresp_err_pct = 0;
    mem_err_line.delete();
    wd_idle     = 5000;
    wd_budget   = 400000;
    meas_on     = 1'b0;
    meas_rbusy  = 0;
    meas_aw     = 0;
    hot_commits = 0;
    foreach (hot_wait_start[i]) hot_wait_start[i] = -1;
    hot_wait_max = 0;
    hot_done     = 0;
    log_on       = 1'b0;
    accept_log.delete();
    commit_log.delete();
    bypass_watch.delete();
    bypass_served  = 0;
    bypass_checked = 0;
  endfunction

  // ---- Helpers -------------------------------------------------------------------
  // Initial memory contents, shared with the reference model by definition.
  function automatic line_data_t mem_init_value(longint line);
    line_data_t v;
    bit [63:0] k;
    for (int w = 0; w < 8; w++) begin
      k = 64'(line) * 64'd8 + 64'(w);
      v[w*64+:64] = k * 64'h9E3779B97F4A7C15;
    end
    return v;
  endfunction

  function automatic void model_add(int errors);
    model_errors += errors;
  endfunction

  function automatic void trace_flit(int where, tb_flit_t f);
    $display(
        "%8d %s %2d->%2d %s txn %3d htid %2d line %h fwd %2d/%3d st %0d q%0d/%0d b%0d p%0d c%0d e%0d d %h",
        cycle, where != 0 ? "rx" : "tx", f.src, f.dst, f.hdr.opcode.name(), f.hdr.txn, f.hdr.htid,
        addr_line(f.hdr.addr), f.hdr.fwd_id, f.hdr.fwd_txn, f.hdr.state, f.hdr.qos, f.hdr.cls,
        f.hdr.beat, f.hdr.poison, f.hdr.credit, f.hdr.err, f.data[63:0]);
  endfunction

  function automatic void report_flit(int where, tb_flit_t f);
    if (verbose >= 2) trace_flit(where, f);
    if (model_on) model_add(hkm_flit(cycle, where, f.src, f.dst, hdr_bits_t'(f.hdr), f.data));
  endfunction

  function automatic void model_start();
    hkm_init(NUM_AGENTS, seed, verbose);
    hkm_slice(slice);
  endfunction

  // A model statistic by name, -1 when the model has none of that name
  function automatic longint model_stat(string name);
    string found;
    for (int id = 0; id < 1024; id++) begin
      found = hkm_stat_name(id);
      if (found == "") break;
      if (found == name) return hkm_stat(id);
    end
    return -1;
  endfunction

  function automatic void tb_error(string msg);
    tb_errors++;
    $display("TB ERROR cycle=%0d %s", cycle, msg);
  endfunction

  function automatic string op_name(opcode_e op);
    return op.name();
  endfunction

  // ---- Fairness bookkeeping -------------------------------------------------------
  // A request's wait starts at its first Retry on the hot line and ends at the
  // commit that makes its agent the owner. The commits in between are counted.
  function automatic void hot_retry_seen(int agent);
    if (hot_wait_start[agent] < 0) hot_wait_start[agent] = hot_commits;
  endfunction

  function automatic void hot_commit_seen(int owner, int state);
    if (state == int'(DIR_E) && owner < NUM_AGENTS && hot_wait_start[owner] >= 0) begin
      if (hot_commits - hot_wait_start[owner] > hot_wait_max)
        hot_wait_max = hot_commits - hot_wait_start[owner];
      hot_wait_start[owner] = -1;
    end
    hot_commits++;
    hot_done++;
  endfunction

  // ---- Random numbers --------------------------------------------------------------
  // Own generator, so a seed gives the same run on every simulator.
  class hk_tb_rng;
    bit [63:0] state;

    function new(int seed_value, int stream);
      state = (64'(unsigned'(seed_value)) + 64'd1) * 64'h9E3779B97F4A7C15
            ^ (64'(unsigned'(stream)) + 64'd7) * 64'hBF58476D1CE4E5B9;
      if (state == 0) state = 64'd1;
      repeat (4) void'(next());
    endfunction

    function bit [31:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32];
    endfunction

    function bit [63:0] next64();
      bit [63:0] v;
      v[63:32] = next();
      v[31:0]  = next();
      return v;
    endfunction

    // inclusive range
    function int range(int lo, int hi);
      bit [31:0] span;
      if (hi <= lo) return lo;
      span = 32'(hi - lo) + 32'd1;
      return lo + int'(next() % span);
    endfunction

    function bit pct(int p);
      if (p <= 0) return 1'b0;
      if (p >= 100) return 1'b1;
      return (next() % 32'd100) < 32'(p);
    endfunction

    function bit pm(int p);
      if (p <= 0) return 1'b0;
      if (p >= 1000) return 1'b1;
      return (next() % 32'd1000) < 32'(p);
    endfunction
  endclass

  `include "hk_tb_net.svh"
  `include "hk_tb_agent.svh"

endpackage
