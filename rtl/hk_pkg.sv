// ============================================================================
// hk_pkg.sv  Shared parameters, message and entry formats
// ============================================================================

package hk_pkg;

  // ---- Variant ---------------------------------------------------------------
  // LP64 is selected by defining HK_LP64 for the whole build. HK_FORMAL_SMALL
  // selects the reduced FM32 sizes of the formal proofs.
`ifdef HK_LP64
  localparam bit LP64 = 1'b1;
`else
  localparam bit LP64 = 1'b0;
`endif

`ifdef HK_FORMAL_SMALL
  localparam bit FORMAL_SMALL = 1'b1;
`else
  localparam bit FORMAL_SMALL = 1'b0;
`endif

  localparam int NUM_AGENTS = FORMAL_SMALL ? 4 : LP64 ? 64 : 32;
  localparam int AGENT_W = FORMAL_SMALL ? 2 : LP64 ? 6 : 5;
  localparam int MAX_AGENT_REQ = FORMAL_SMALL ? 2 : 8;
  localparam int NUM_PTRS = 4;
  localparam int NUM_GROUPS = 8;

  // ---- Addresses ---------------------------------------------------------------
  localparam int ADDR_W = 48;
  localparam int LINE_OFS_W = 6;
  localparam int LINE_W = ADDR_W - LINE_OFS_W;
  localparam int SLICE_W = 4;
  localparam int SET_W = 11;
  localparam int TAG_W = LINE_W - SLICE_W - SET_W;
  localparam int NUM_SETS = 1 << SET_W;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [SLICE_W-1:0] slice_t;
  typedef logic [SET_W-1:0] set_t;
  typedef logic [TAG_W-1:0] tag_t;

  // ---- Filter geometry -----------------------------------------------------------
  localparam int WAYS = 12;
  localparam int WAY_W = 4;
  localparam int BANKS = 8;
  localparam int BANK_W = 3;
  localparam int WAY_GROUPS = 4;
  localparam int WAYS_PER_GROUP = 3;
  localparam int ROWS = NUM_SETS / BANKS;
  localparam int ROW_W = SET_W - BANK_W;
  localparam int RAM_W = 256;

  typedef logic [WAY_W-1:0] way_t;
  typedef logic [WAYS-1:0] way_mask_t;

  // ---- Trackers ----------------------------------------------------------------
  localparam int NUM_TRK = FORMAL_SMALL ? 4 : 64;
  localparam int TID_W = FORMAL_SMALL ? 2 : 6;
  localparam int NUM_RECALL_TRK = FORMAL_SMALL ? 1 : 8;
  localparam int NUM_GEN_TRK = NUM_TRK - NUM_RECALL_TRK;
  localparam int ACK_W = AGENT_W + 1;
  localparam int TXN_W = 8;

  typedef logic [TID_W-1:0] tid_t;
  typedef logic [TID_W:0] trk_cnt_t;
  typedef logic [NUM_TRK-1:0] tid_mask_t;
  typedef logic [AGENT_W-1:0] agent_t;
  typedef logic [NUM_AGENTS-1:0] agent_vec_t;
  typedef logic [TXN_W-1:0] txn_t;
  typedef logic [ACK_W-1:0] ack_cnt_t;

  // ---- Recall queue ------------------------------------------------------------
  // One ticket per general tracker for its miss, and one for the walk
  localparam int NUM_TICKET = NUM_GEN_TRK + 1;
  localparam int TKT_W = $clog2(NUM_TICKET);
  localparam int TKT_WALK = NUM_GEN_TRK;
  localparam int RSV_CNT_W = $clog2(NUM_RECALL_TRK + 1);

  typedef logic [TKT_W-1:0] tkt_t;
  typedef logic [NUM_TICKET-1:0] tkt_mask_t;

  // ---- QoS classes -------------------------------------------------------------
  // Every request and I/O operation carries a 4-bit QoS value, and the map
  // register gives each value one of four classes. The proofs run at two.
  localparam int QOS_W = 4;
  localparam int NUM_QOS = 1 << QOS_W;
  localparam int CLS_W = 2;
  localparam int NUM_CLS = FORMAL_SMALL ? 2 : 4;

  // Reserves leave this many general trackers outside every class's reserve
  localparam int RESERVE_SUM_MAX = FORMAL_SMALL ? NUM_GEN_TRK - 1 : NUM_GEN_TRK - 4;

  typedef logic [QOS_W-1:0] qos_t;
  typedef logic [CLS_W-1:0] cls_t;
  typedef cls_t [NUM_QOS-1:0] qos_map_t;

  // Unspent grants of one agent in one class
  localparam int GRANT_CNT_W = $clog2(MAX_AGENT_REQ + 1);

  typedef logic [GRANT_CNT_W-1:0] grant_cnt_t;

  // ---- Data --------------------------------------------------------------------
  localparam int DATA_W = 256;
  localparam int BEATS = 2;
  localparam int OPND_W = 128;
  localparam int WORD_W = 64;
  localparam int DBUF_RD_LAT = 2;

  typedef logic [DATA_W-1:0] beat_t;
  typedef logic [OPND_W-1:0] opnd_t;
  typedef logic [WORD_W-1:0] word_t;

  // ---- Link channels -------------------------------------------------------------
  localparam int NUM_CH = 4;

  typedef enum logic [1:0] {
    CH_REQ = 2'd0,
    CH_RSP = 2'd1,
    CH_DAT = 2'd2,
    CH_SNP = 2'd3
  } chan_e;

  localparam int IN_REQ_DEPTH = 8;
  localparam int IN_RSP_DEPTH = 8;
  localparam int IN_DAT_DEPTH = 8;
  localparam int CRD_W = 6;

  // ---- Opcodes -------------------------------------------------------------------
  typedef enum logic [4:0] {
    OP_NONE           = 5'h00,
    OP_READ_SHARED    = 5'h01,
    OP_READ_UNIQUE    = 5'h02,
    OP_CLEAN_UNIQUE   = 5'h03,
    OP_WRITE_BACK     = 5'h04,
    OP_EVICT          = 5'h05,
    OP_ATOMIC         = 5'h06,
    OP_SNP_RESP       = 5'h08,
    OP_FWD_ACK        = 5'h09,
    OP_COMP_ACK       = 5'h0a,
    OP_STASH_ACK      = 5'h0b,
    OP_SNP_RESP_DATA  = 5'h0c,
    OP_FWD_ACK_DATA   = 5'h0d,
    OP_WRITE_DATA     = 5'h0e,
    OP_COMP           = 5'h10,
    OP_COMP_DBID      = 5'h11,
    OP_RETRY          = 5'h12,
    OP_CREDIT_GRANT   = 5'h13,
    OP_SNP_INV        = 5'h14,
    OP_SNP_FWD_SHARED = 5'h15,
    OP_SNP_FWD_UNIQUE = 5'h16,
    OP_SNP_COPY       = 5'h17,
    OP_COMP_DATA      = 5'h18,
    OP_ATOMIC_RESULT  = 5'h19,
    OP_STASH_DATA     = 5'h1a,
    OP_FWD_DATA       = 5'h1c,
    // I/O operations in the trackers and the pipeline, never on the link
    OP_IO_READ        = 5'h1d,
    OP_IO_FULL        = 5'h1e,
    OP_IO_PART        = 5'h1f
  } opcode_e;

  // ---- Cache and directory states ----------------------------------------------
  typedef enum logic [1:0] {
    ST_I = 2'd0,
    ST_S = 2'd1,
    ST_E = 2'd2,
    ST_M = 2'd3
  } cstate_e;

  typedef enum logic [1:0] {
    DIR_I = 2'd0,
    DIR_S = 2'd1,
    DIR_E = 2'd2,
    DIR_X = 2'd3
  } dstate_e;

  typedef enum logic [2:0] {
    ATOM_ADD  = 3'd0,
    ATOM_SWAP = 3'd1,
    ATOM_CAS  = 3'd2,
    ATOM_SMIN = 3'd3,
    ATOM_SMAX = 3'd4,
    ATOM_UMIN = 3'd5,
    ATOM_UMAX = 3'd6
  } atom_op_e;

  // ---- Flit header -------------------------------------------------------------
  // Fields a message does not use are zero. src is the sender on inbound flits,
  // dst the receiver on outbound flits.
  typedef struct packed {
    opcode_e  opcode;
    agent_t   src;
    agent_t   dst;
    txn_t     txn;
    tid_t     htid;
    addr_t    addr;
    agent_t   fwd_id;
    txn_t     fwd_txn;
    cstate_e  state;
    atom_op_e atom_op;
    qos_t     qos;
    cls_t     cls;
    logic     beat;
    logic     poison;
    logic     credit;
    logic     err;
  } flit_hdr_t;

  localparam int HDR_W = $bits(flit_hdr_t);

  // ---- Directory entry ---------------------------------------------------------
  // FM32: a full-map sharer vector. LP64: mode bit, four 6-bit pointers with
  // valid bits, or eight coarse group bits in coarse mode.
  localparam int PTR_FIELD_W = 1 + NUM_PTRS * AGENT_W + NUM_PTRS;
  localparam int SHARER_W = LP64 ? PTR_FIELD_W : NUM_AGENTS;
  localparam int ENTRY_W = TAG_W + 2 + SHARER_W + AGENT_W;
  localparam int ECC_W = 8;
  localparam int ENTRY_RAW_W = ENTRY_W + ECC_W;

  typedef logic [SHARER_W-1:0] sharers_t;

  typedef struct packed {
    tag_t     tag;
    dstate_e  state;
    sharers_t sharers;
    agent_t   owner;
  } dir_entry_t;

  typedef logic [ENTRY_RAW_W-1:0] entry_raw_t;

  // ---- Pipeline operations ---------------------------------------------------------
  // Stash request of an I/O write (AWUSER): the target agent's cache takes
  // the written line in E
  typedef struct packed {
    logic   valid;
    agent_t target;
  } stash_req_t;

  typedef enum logic [2:0] {
    LK_REQ     = 3'd0,
    LK_INSTALL = 3'd1,
    LK_IO      = 3'd2,
    LK_MAINT   = 3'd3,
    LK_RELEASE = 3'd4
  } lk_kind_e;

  // Maintenance passes (LK_MAINT). A set pass names its set in line (tag zero),
  // MNT_RECALL is the pass of a queued walk recall on its own line.
  typedef enum logic [2:0] {
    MNT_SCRUB  = 3'd0,
    MNT_RANGE  = 3'd1,
    MNT_SWEEP  = 3'd2,
    MNT_CLEAR  = 3'd3,
    MNT_RECALL = 3'd4
  } mnt_op_e;

  // LK_INSTALL: tid is the recall tracker (line is the victim), aux_tid the
  // waiting request whose line takes the claimed way. LK_MAINT: mop and the
  // ways a set pass skips. LK_IO: stash is the write's stash request.
  // LK_RELEASE: the release pass of a stash, which empties way claim_way.
  typedef struct packed {
    lk_kind_e   kind;
    tid_t       tid;
    line_t      line;
    opcode_e    opcode;
    agent_t     src;
    tid_t       aux_tid;
    line_t      aux_line;
    way_t       claim_way;
    mnt_op_e    mop;
    way_mask_t  skip;
    stash_req_t stash;
  } lk_op_t;

  typedef enum logic [1:0] {
    ALLOC_NONE   = 2'd0,
    ALLOC_EMPTY  = 2'd1,
    ALLOC_VICTIM = 2'd2,
    ALLOC_CLAIM  = 2'd3
  } alloc_kind_e;

  // Way a stashing write takes, found in P4. STASH_VICTIM needs a recall
  // tracker at once in P5. The last three drop the stash at the lookup.
  typedef enum logic [2:0] {
    STASH_NONE   = 3'd0,
    STASH_HIT    = 3'd1,
    STASH_EMPTY  = 3'd2,
    STASH_VICTIM = 3'd3,
    STASH_NO_WAY = 3'd4,
    STASH_BUSY   = 3'd5,
    STASH_FENCED = 3'd6
  } stash_way_e;

  // Snoop jobs
  typedef enum logic [1:0] {
    SNP_INV   = 2'd0,
    SNP_FWD_S = 2'd1,
    SNP_FWD_U = 2'd2,
    SNP_COPY  = 2'd3
  } snp_kind_e;

  // dbuf writer kinds: memory data never overwrites a beat written by agent data
  typedef enum logic [1:0] {
    DW_AGENT  = 2'd0,
    DW_MEM    = 2'd1,
    DW_IO     = 2'd2,
    DW_ATOMIC = 2'd3
  } dw_kind_e;

  // ---- I/O port -------------------------------------------------------------------
  // General trackers that I/O operations may hold at once, one per operation slot
  localparam int IO_TRK_MAX = 16;
  localparam int IO_SLOTS = IO_TRK_MAX;
  localparam int IO_SLOT_W = 4;
  localparam int LINE_BYTES = 64;
  localparam int BEAT_BYTES = DATA_W / 8;

  typedef logic [IO_SLOT_W-1:0] io_slot_t;
  typedef logic [IO_SLOTS-1:0] io_mask_t;
  typedef logic [LINE_OFS_W-1:0] line_ofs_t;
  typedef logic [BEAT_BYTES-1:0] strb_t;
  typedef logic [LINE_BYTES-1:0] line_strb_t;

  localparam int STASH_CNT_W = 16;

  typedef enum logic [1:0] {
    AXI_FIXED = 2'd0,
    AXI_INCR  = 2'd1,
    AXI_WRAP  = 2'd2
  } axi_burst_e;

  localparam logic [1:0] AXI_OKAY = 2'b00;
  localparam logic [1:0] AXI_SLVERR = 2'b10;

  // Burst of one I/O operation: the start offset in its line and the AXI
  // attributes that step it. bad marks a burst answered with SLVERR alone.
  typedef struct packed {
    line_ofs_t  ofs;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic       bad;
  } io_burst_t;

  // ---- Error reports -----------------------------------------------------------------
  typedef enum logic [2:0] {
    ERR_CORR     = 3'd0,
    ERR_UNCORR   = 3'd1,
    ERR_MEM_RD   = 3'd2,
    ERR_MEM_WR   = 3'd3,
    ERR_POISON   = 3'd4,
    ERR_PROTO    = 3'd5,
    ERR_FENCE    = 3'd6
  } err_class_e;

  /* verilator lint_off UNUSEDPARAM */
  localparam int NUM_ERR_CLASSES = 7;
  /* verilator lint_on UNUSEDPARAM */

  // Protocol error kinds, in the detail field of ERR_PROTO
  typedef enum logic [2:0] {
    PE_OPCODE  = 3'd0,
    PE_SLICE   = 3'd1,
    PE_OWNER   = 3'd2,
    PE_STRAY   = 3'd3,
    PE_SENDER  = 3'd4,
    PE_CREDIT  = 3'd5
  } proto_err_e;

  localparam int ERR_SRC_W = 8;

  // ---- Maintenance ---------------------------------------------------------------
  // Fence entries carry a stamp in the low tag bits.
  localparam int FENCE_SEQ_W = 16;
  localparam int ERR_LOG_DEPTH = 8;
  localparam int ERR_CNT_W = 16;
  localparam int MAINT_SLOT_WAIT = 15;

  typedef logic [FENCE_SEQ_W-1:0] fence_seq_t;

  // Outcome of a walk set pass
  typedef enum logic [1:0] {
    WR_NONE     = 2'd0,
    WR_RECALLED = 2'd1,
    WR_QUEUED   = 2'd2,
    WR_REFUSED  = 2'd3
  } walk_res_e;

  // src holds an agent or an AXI ID; src_valid says it is meaningful.
  typedef struct packed {
    err_class_e           cls;
    proto_err_e           detail;
    line_t                line;
    set_t                 set;
    way_t                 way;
    logic                 loc_valid;
    logic [ECC_W-1:0]     syndrome;
    logic                 src_valid;
    logic [ERR_SRC_W-1:0] src;
  } err_rec_t;

  // ---- Address helpers -------------------------------------------------------------
  // Helpers take whole words and return one field of them.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic line_t addr_line(addr_t a);
    return a[ADDR_W-1:LINE_OFS_W];
  endfunction

  function automatic slice_t line_slice(line_t l);
    return l[SLICE_W-1:0];
  endfunction

  function automatic set_t line_set(line_t l);
    return l[SLICE_W+:SET_W];
  endfunction

  function automatic tag_t line_tag(line_t l);
    return l[SLICE_W+SET_W+:TAG_W];
  endfunction

  function automatic line_t make_line(tag_t t, set_t s, slice_t sl);
    return {t, s, sl};
  endfunction

  function automatic addr_t line_addr(line_t l);
    return {l, {LINE_OFS_W{1'b0}}};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---- Tracker and way masks -------------------------------------------------------
  localparam tid_mask_t GEN_TRK_MASK = {{NUM_RECALL_TRK{1'b0}}, {NUM_GEN_TRK{1'b1}}};

  function automatic tid_mask_t tid_bit(logic valid, tid_t tid);
    return valid ? tid_mask_t'(1) << tid : '0;
  endfunction

  function automatic tkt_mask_t tkt_bit(logic valid, tkt_t tkt);
    return valid ? tkt_mask_t'(1) << tkt : '0;
  endfunction

  // Log-depth prefix OR: every bit at or above the lowest set bit
  function automatic tid_mask_t tid_spread_up(tid_mask_t x);
    tid_mask_t r;
    r = x;
    for (int k = 1; k < NUM_TRK; k = k * 2) r = r | (r << k);
    return r;
  endfunction

  // Every bit at or below the highest set bit
  function automatic tid_mask_t tid_spread_down(tid_mask_t x);
    tid_mask_t r;
    r = x;
    for (int k = 1; k < NUM_TRK; k = k * 2) r = r | (r >> k);
    return r;
  endfunction

  function automatic way_mask_t lowest_way(way_mask_t mask);
    return mask & (~mask + way_mask_t'(1));
  endfunction

  function automatic way_t encode_way(way_mask_t select);
    way_t index;
    index = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (select[w]) index = index | way_t'(w);
    end
    return index;
  endfunction

  // ---- I/O burst helpers -------------------------------------------------------------
  // A burst is served when it stays in one line of this slice (see the I/O port
  // rules); anything else is answered with SLVERR alone.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic io_burst_ok(addr_t a, logic [7:0] len, logic [2:0] size,
                                       logic [1:0] burst, slice_t slice);
    logic [ 6:0] bytes;
    logic [14:0] total;
    logic [ 6:0] first;
    logic        ok;
    bytes = 7'd1 << size[2:0];
    total = 15'({7'd0, len} + 15'd1) << size[2:0];
    first = {1'b0, a[5:0]} & ~(bytes - 7'd1);
    ok    = size <= 3'd5 && line_slice(addr_line(a)) == slice;
    case (burst)
      AXI_FIXED: ok = ok && len <= 8'd15;
      AXI_INCR: ok = ok && (15'(first) + total) <= 15'(LINE_BYTES);
      AXI_WRAP:
      ok = ok && len inside {8'd1, 8'd3, 8'd7, 8'd15} && (a[5:0] & 6'(bytes - 7'd1)) == '0
          && total <= 15'(LINE_BYTES);
      default: ok = 1'b0;
    endcase
    return ok;
  endfunction

  // Line offset of the transfer after the one at ofs
  function automatic line_ofs_t io_next_ofs(io_burst_t b, line_ofs_t ofs);
    logic [6:0] bytes;
    logic [6:0] wrap_mask;
    logic [6:0] step;
    bytes     = 7'd1 << b.size;
    wrap_mask = 7'((({7'd0, b.len} + 15'd1) << b.size) - 15'd1);
    step      = ({1'b0, ofs} & ~(bytes - 7'd1)) + bytes;
    case (b.burst)
      AXI_FIXED: return ofs;
      AXI_WRAP:  return line_ofs_t'(({1'b0, ofs} & ~wrap_mask) | (step & wrap_mask));
      default:   return line_ofs_t'(step);
    endcase
  endfunction

  // Byte lanes of the half-line beat that the transfer at ofs covers
  function automatic strb_t io_lanes(line_ofs_t ofs, logic [2:0] size);
    logic  [4:0] low;
    logic  [4:0] high;
    strb_t       from_low;
    strb_t       to_high;
    low      = ofs[4:0];
    high     = ofs[4:0] | 5'((6'd1 << size) - 6'd1);
    from_low = '1 << low;
    to_high  = '1 >> (5'd31 - high);
    return from_low & to_high;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---- Sharer field helpers ----------------------------------------------------------
  // Units see the sharer field only through these helpers. In FM32 the field
  // is the agent vector. In LP64 bit MODE_BIT selects coarse mode. Pointer
  // mode keeps slot k as {valid, agent} from bit PTR_SLOT_W*k up, and coarse
  // mode keeps group g in bit g. Every unused bit is zero.
  localparam int PTR_SLOT_W = AGENT_W + 1;
  localparam int MODE_BIT = NUM_PTRS * PTR_SLOT_W;
  localparam int GROUP_SIZE = NUM_AGENTS / NUM_GROUPS;
  localparam int GROUP_SHIFT = $clog2(GROUP_SIZE);
  localparam int GROUP_IDX_W = $clog2(NUM_GROUPS);

  typedef logic [NUM_GROUPS-1:0] group_vec_t;
  typedef logic [GROUP_IDX_W-1:0] group_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic group_t agent_group(agent_t a);
    return group_t'(a >> GROUP_SHIFT);
  endfunction

  function automatic logic sh_coarse(sharers_t s);
    return LP64 && s[MODE_BIT];
  endfunction

  function automatic logic slot_valid(sharers_t s, int k);
    return s[k*PTR_SLOT_W+AGENT_W];
  endfunction

  function automatic agent_t slot_agent(sharers_t s, int k);
    return s[k*PTR_SLOT_W+:AGENT_W];
  endfunction

  function automatic group_vec_t sh_groups(sharers_t s);
    return s[NUM_GROUPS-1:0];
  endfunction

  // Every agent the field may record
  function automatic agent_vec_t sh_expand(sharers_t s);
    agent_vec_t v;
    group_vec_t g;
    if (!LP64) return agent_vec_t'(s);
    v = '0;
    g = sh_groups(s);
    if (s[MODE_BIT]) begin
      for (int i = 0; i < NUM_AGENTS; i++) v[i] = g[i>>GROUP_SHIFT];
    end else begin
      for (int k = 0; k < NUM_PTRS; k++) begin
        if (slot_valid(s, k)) v = v | (agent_vec_t'(1) << slot_agent(s, k));
      end
    end
    return v;
  endfunction

  // The agent is recorded by its own bit or pointer
  function automatic logic sh_exact(sharers_t s, agent_t a);
    agent_vec_t v;
    logic       hit;
    if (!LP64) begin
      v = agent_vec_t'(s);
      return v[a];
    end
    hit = 1'b0;
    for (int k = 0; k < NUM_PTRS; k++) hit = hit | (slot_valid(s, k) && slot_agent(s, k) == a);
    return !s[MODE_BIT] && hit;
  endfunction

  // The agent may hold the line
  function automatic logic sh_has(sharers_t s, agent_t a);
    group_vec_t g;
    g = sh_groups(s);
    if (sh_coarse(s)) return g[agent_group(a)];
    return sh_exact(s, a);
  endfunction

  function automatic logic sh_empty(sharers_t s);
    logic any;
    if (!LP64) return s == '0;
    any = 1'b0;
    for (int k = 0; k < NUM_PTRS; k++) any = any | slot_valid(s, k);
    return !s[MODE_BIT] && !any;
  endfunction

  function automatic sharers_t sh_one(agent_t a);
    sharers_t r;
    if (!LP64) return sharers_t'(agent_vec_t'(1) << a);
    r = '0;
    r[AGENT_W:0] = {1'b1, a};
    return r;
  endfunction

  // A fifth sharer turns a pointer field coarse, with the group of each
  // recorded agent and of the new one set.
  function automatic sharers_t sh_add(sharers_t s, agent_t a);
    sharers_t   r;
    agent_vec_t v;
    group_vec_t g;
    logic       placed;
    if (!LP64) begin
      v    = agent_vec_t'(s);
      v[a] = 1'b1;
      return sharers_t'(v);
    end
    r = s;
    g = sh_groups(s);
    if (s[MODE_BIT]) begin
      g[agent_group(a)] = 1'b1;
      r[NUM_GROUPS-1:0] = g;
    end else if (!sh_exact(s, a)) begin
      placed = 1'b0;
      for (int k = 0; k < NUM_PTRS; k++) begin
        if (!placed && !slot_valid(s, k)) begin
          r[k*PTR_SLOT_W+:PTR_SLOT_W] = {1'b1, a};
          placed = 1'b1;
        end
      end
      if (!placed) begin
        g = '0;
        g[agent_group(a)] = 1'b1;
        for (int k = 0; k < NUM_PTRS; k++) g[agent_group(slot_agent(s, k))] = 1'b1;
        r = '0;
        r[MODE_BIT] = 1'b1;
        r[NUM_GROUPS-1:0] = g;
      end
    end
    return r;
  endfunction

  // A coarse field cannot drop one agent and is returned unchanged.
  function automatic sharers_t sh_remove(sharers_t s, agent_t a);
    sharers_t   r;
    agent_vec_t v;
    if (!LP64) begin
      v    = agent_vec_t'(s);
      v[a] = 1'b0;
      return sharers_t'(v);
    end
    r = s;
    if (!s[MODE_BIT]) begin
      for (int k = 0; k < NUM_PTRS; k++) begin
        if (slot_valid(s, k) && slot_agent(s, k) == a) r[k*PTR_SLOT_W+:PTR_SLOT_W] = '0;
      end
    end
    return r;
  endfunction

  function automatic logic sh_only(sharers_t s, agent_t a);
    return sh_exact(s, a) && sh_empty(sh_remove(s, a));
  endfunction

  // Number of agents sh_expand gives
  function automatic ack_cnt_t sh_count(sharers_t s);
    ack_cnt_t n;
    if (!LP64) return ack_cnt_t'($countones(s));
    n = '0;
    if (s[MODE_BIT]) begin
      for (int g = 0; g < NUM_GROUPS; g++) if (s[g]) n = n + ack_cnt_t'(GROUP_SIZE);
    end else begin
      for (int k = 0; k < NUM_PTRS; k++) if (slot_valid(s, k)) n = n + 1'b1;
    end
    return n;
  endfunction

  // Snoop targets: the agents of the field, leaving out agent a when skip is
  // set. skip is only needed where sh_remove could not drop a.
  function automatic agent_vec_t sh_targets(sharers_t s, logic skip, agent_t a);
    return sh_expand(s) & ~(agent_vec_t'(skip) << a);
  endfunction

  function automatic ack_cnt_t sh_target_count(sharers_t s, logic skip, agent_t a);
    return sh_count(s) - ack_cnt_t'(skip && sh_has(s, a));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
