// ============================================================================
// hk_tb_agent.svh  Behavioral L2 agent and its core
// ============================================================================

typedef struct {
  cstate_e    st;
  line_data_t data;
  bit         poison;
  bit         dropping;
} tb_line_t;

typedef struct {
  opcode_e    op;
  longint     line;
  tb_flit_t   flit;
  bit         retried;
  bit [1:0]   beats;
  line_data_t buffer;
  bit         poison;
  cstate_e    state;
  tid_t       htid;
  int         start;
  int         cls;
  int         first_retry;
} tb_req_t;

// StashData beats gathered per home tracker
typedef struct {
  longint     line;
  bit [1:0]   beats;
  line_data_t buffer;
  bit         poison;
  cstate_e    state;
} tb_stash_rx_t;

// A command with has_qos set sends its request with qos instead of the
// agent's own value
typedef struct {
  bit         store;
  opcode_e    op;
  longint     line;
  bit [2:0]   word;
  atom_op_e   atom_op;
  bit [127:0] operand;
  bit         has_qos;
  qos_t       qos;
} tb_cmd_t;

// Credited requests against rule 7, for the error tests: the next grant
// spent with another class, or the next new request sent credited without one
localparam int CREDIT_FAULT_OFF = 0;
localparam int CREDIT_FAULT_CLASS = 1;
localparam int CREDIT_FAULT_NONE = 2;

class hk_tb_agent;
  int       id;
  hk_tb_rng rng;
  hk_tb_net net;

  // ---- Cache and requests --------------------------------------------------------
  tb_line_t cache[longint];
  tb_req_t  reqs[int];
  int       line_txn[longint];
  int       retry_q           [$];
  int       grants            [NUM_CLS];
  int       next_txn;

  // ---- QoS -----------------------------------------------------------------------
  // qos goes on every new request; next_qos, when not -1, on the next one
  // only; with qos_random set each new request draws its own value.
  qos_t     qos;
  int       next_qos;
  bit       qos_random;
  int       credit_fault;
  int       credit_fault_cls;
  tb_cmd_t  cmd_q             [$];
  longint   evict_q           [$];
  int       snoop_cycle       [longint];
  tb_stash_rx_t stash_rx      [int];

  // ---- Statistics ----------------------------------------------------------------
  int       done;
  int       retries;
  int       stores;
  int       max_wait;
  int       retries_cls       [NUM_CLS];
  int       grants_seen       [NUM_CLS];
  int       credited_sent     [NUM_CLS];
  int       max_retry_wait    [NUM_CLS];

  function new(int agent_id, int seed_value, hk_tb_net network);
    id  = agent_id;
    rng = new(seed_value, agent_id + 1);
    net = network;
    reset();
  endfunction

  function void reset();
    cache.delete();
    snoop_cycle.delete();
    stash_rx.delete();
    reqs.delete();
    line_txn.delete();
    retry_q.delete();
    cmd_q.delete();
    evict_q.delete();
    next_txn = 0;
    done     = 0;
    retries  = 0;
    stores   = 0;
    max_wait = 0;
    foreach (grants[c]) begin
      grants[c]         = 0;
      retries_cls[c]    = 0;
      grants_seen[c]    = 0;
      credited_sent[c]  = 0;
      max_retry_wait[c] = 0;
    end
    qos              = '0;
    next_qos         = -1;
    qos_random       = 1'b0;
    credit_fault     = CREDIT_FAULT_OFF;
    credit_fault_cls = 0;
  endfunction

  function int unspent_grants();
    int n;
    n = 0;
    foreach (grants[c]) n += grants[c];
    return n;
  endfunction

  function bit idle();
    return reqs.size() == 0 && cmd_q.size() == 0;
  endfunction

  function cstate_e state_of(longint line);
    if (!cache.exists(line)) return ST_I;
    return cache[line].st;
  endfunction

  // ---- Sending -------------------------------------------------------------------
  function tb_flit_t make(opcode_e op, chan_e ch, int dst, longint line);
    tb_flit_t f;
    f.src        = id;
    f.dst        = dst;
    f.ch         = ch;
    f.hdr        = '0;
    f.hdr.opcode = op;
    f.hdr.src    = agent_t'(id);
    f.hdr.addr   = line_addr(line_t'(line));
    f.data       = '0;
    return f;
  endfunction

  function void send(tb_flit_t f);
    report_flit(0, f);
    net.send(f);
  endfunction

  // Both beats of a data message, with the line's poison on each
  function void send_line(tb_flit_t f, line_data_t value, bit poison);
    for (int b = 0; b < BEATS; b++) begin
      f.hdr.beat   = 1'(b);
      f.hdr.poison = poison;
      f.data       = value[b*DATA_W+:DATA_W];
      send(f);
    end
  endfunction

  function void send_ack(int txn);
    tb_flit_t f;
    f          = make(OP_COMP_ACK, CH_RSP, HOME, reqs[txn].line);
    f.hdr.txn  = txn_t'(txn);
    f.hdr.htid = reqs[txn].htid;
    send(f);
  endfunction

  // ---- Issuing -------------------------------------------------------------------
  function bit can_issue(longint line);
    if (reqs.size() >= agent_max_out) return 1'b0;
    if (outstanding >= global_max_out) return 1'b0;
    if (line_txn.exists(line)) return 1'b0;
    if (cache.exists(line) && cache[line].dropping) return 1'b0;
    return 1'b1;
  endfunction

  function int alloc_txn();
    do next_txn = (next_txn + 1) % 256; while (reqs.exists(next_txn));
    return next_txn;
  endfunction

  function void issue(opcode_e op, longint line, bit [2:0] word, atom_op_e atom_op,
                      bit [127:0] operand);
    tb_flit_t f;
    tb_req_t  r;
    int       txn;
    txn       = alloc_txn();
    f         = make(op, CH_REQ, HOME, line);
    f.hdr.txn = txn_t'(txn);
    f.hdr.qos = next_qos >= 0 ? qos_t'(next_qos) : qos_random ? qos_t'(rng.range(0, NUM_QOS - 1)) : qos;
    next_qos  = -1;
    if (op == OP_ATOMIC) begin
      f.hdr.addr[5:3] = word;
      f.hdr.atom_op   = atom_op;
      f.data[127:0]   = operand;
    end
    r.op           = op;
    r.line         = line;
    r.flit         = f;
    r.retried      = 1'b0;
    r.beats        = '0;
    r.buffer       = '0;
    r.poison       = 1'b0;
    r.state        = ST_I;
    r.htid         = '0;
    r.start        = cycle;
    r.cls          = -1;
    r.first_retry  = -1;
    if (credit_fault == CREDIT_FAULT_NONE) begin
      f.hdr.credit = 1'b1;
      f.hdr.cls    = cls_t'(credit_fault_cls);
      credit_fault = CREDIT_FAULT_OFF;
      if (model_on) model_add(hkm_expect_agent_fault(cycle, id));
    end
    r.flit         = f;
    reqs[txn]      = r;
    line_txn[line] = txn;
    if ((op == OP_WRITE_BACK || op == OP_EVICT) && cache.exists(line)) cache[line].dropping = 1'b1;
    outstanding++;
    send(f);
  endfunction

  function void issue_atomic(longint line);
    atom_op_e atom_op;
    bit [2:0] word;
    bit [127:0] operand;
    atom_op = atom_op_e'(rng.range(0, 6));
    word    = 3'(rng.range(0, 7));
    operand = {rng.next64(), rng.next64()};
    // A compare value that often matches, so both CAS outcomes occur
    if (atom_op == ATOM_CAS && rng.pct(60)) begin
      if (cache.exists(line)) operand[63:0] = cache[line].data[word*64+:64];
      else operand[63:0] = 64'(mem_init_value(line) >> (word * 64));
    end
    issue(OP_ATOMIC, line, word, atom_op, operand);
  endfunction

  // Every caller checks snooped_now() first, and a path that does not is a
  // testbench fault that would otherwise show as a data mismatch in the model
  function void store(longint line);
    int word;
    if (snooped_now(line)) begin
      tb_error($sformatf("agent %0d: store to line %0h in the cycle of a snoop answer", id, line));
      return;
    end
    word = rng.range(0, 7);
    cache[line].data[word*64+:64] = rng.next64();
    cache[line].st = ST_M;
    stores++;
    if (model_on) model_add(hkm_store(cycle, id, line, cache[line].data));
  endfunction

  // The model applies the stores of a cycle before its deliveries, so a core
  // does not store to a line in the cycle in which its agent answered a snoop
  // for that line (a SnpCopy keeps E or M).
  function bit snooped_now(longint line);
    return snoop_cycle.exists(line) && snoop_cycle[line] == cycle;
  endfunction

  function bit can_store(longint line);
    return cache.exists(line) && !cache[line].dropping && !line_txn.exists(line) &&
        (cache[line].st == ST_E || cache[line].st == ST_M) && !snooped_now(line);
  endfunction

  function void finish(int txn);
    int wait_cycles;
    wait_cycles = cycle - reqs[txn].start;
    if (wait_cycles > max_wait) max_wait = wait_cycles;
    if (stream_mode_of() >= 2 && (reqs[txn].op == OP_READ_SHARED || reqs[txn].op == OP_READ_UNIQUE)
        && cache.exists(
            reqs[txn].line
        ))
      evict_q.push_back(reqs[txn].line);
    line_txn.delete(reqs[txn].line);
    reqs.delete(txn);
    done++;
    outstanding--;
  endfunction

  // ---- Retry and grants ----------------------------------------------------------
  // Each unspent grant of a class goes to the oldest request of that class
  // retried so far, in the order the Retries arrived, resent with the class
  // and its own QoS value. A grant may come before its Retry.
  function void spend_grants();
    int       txn;
    int       index;
    tb_flit_t f;
    for (int c = 0; c < NUM_CLS; c++) begin
      while (grants[c] > 0) begin
        index = -1;
        foreach (retry_q[i]) begin
          txn = retry_q[i];
          if (reqs.exists(txn) && reqs[txn].retried && reqs[txn].cls == c) begin
            index = i;
            break;
          end
        end
        if (index < 0) break;
        retry_q.delete(index);
        reqs[txn].retried = 1'b0;
        f = reqs[txn].flit;
        f.hdr.credit = 1'b1;
        f.hdr.cls = cls_t'(c);
        if (credit_fault == CREDIT_FAULT_CLASS && credit_fault_cls != c) begin
          f.hdr.cls = cls_t'(credit_fault_cls);
          credit_fault = CREDIT_FAULT_OFF;
          if (model_on) model_add(hkm_expect_agent_fault(cycle, id));
        end
        if (cycle - reqs[txn].first_retry > max_retry_wait[c])
          max_retry_wait[c] = cycle - reqs[txn].first_retry;
        credited_sent[c]++;
        send(f);
        grants[c]--;
      end
    end
    // Retried requests that left the queue on a Comp are dropped from it
    while (retry_q.size() > 0 && !reqs.exists(retry_q[0])) void'(retry_q.pop_front());
  endfunction

  function void on_retry(int txn, int c);
    if (!reqs.exists(txn)) begin
      tb_error($sformatf("agent %0d: Retry for txn %0d with no request", id, txn));
      return;
    end
    if (reqs[txn].retried) tb_error($sformatf("agent %0d: second Retry for txn %0d", id, txn));
    reqs[txn].retried = 1'b1;
    reqs[txn].cls = c;
    if (reqs[txn].first_retry < 0) reqs[txn].first_retry = cycle;
    retries++;
    retries_cls[c]++;
    retry_q.push_back(txn);
  endfunction

  function void on_grant(int c);
    grants[c]++;
    grants_seen[c]++;
  endfunction

  // ---- Responses from the home ------------------------------------------------------
  function void on_comp(tb_flit_t f, int txn);
    opcode_e op;
    longint  line;
    if (!reqs.exists(txn)) begin
      tb_error($sformatf("agent %0d: %s for txn %0d with no request", id, f.hdr.opcode.name(), txn
               ));
      return;
    end
    op = reqs[txn].op;
    line = reqs[txn].line;
    reqs[txn].htid = f.hdr.htid;
    if (f.hdr.err) begin
      if ((op == OP_WRITE_BACK || op == OP_EVICT) && cache.exists(line) && cache[line].dropping)
        cache.delete(line);
      finish(txn);
      return;
    end
    case (op)
      OP_EVICT: begin
        if (f.hdr.opcode != OP_COMP)
          tb_error($sformatf("agent %0d: Evict answered with %s", id, f.hdr.opcode.name()));
        if (cache.exists(line)) cache.delete(line);
        finish(txn);
      end
      OP_WRITE_BACK: begin
        tb_flit_t w;
        if (f.hdr.opcode != OP_COMP_DBID)
          tb_error($sformatf("agent %0d: WriteBack answered with %s", id, f.hdr.opcode.name()));
        w          = make(OP_WRITE_DATA, CH_DAT, HOME, line);
        w.hdr.txn  = txn_t'(txn);
        w.hdr.htid = f.hdr.htid;
        if (cache.exists(line)) begin
          w.hdr.state = cache[line].st;
          send_line(w, cache[line].data, cache[line].poison);
          cache.delete(line);
        end else begin
          w.hdr.state = ST_I;
          send_line(w, '0, 1'b0);
        end
        finish(txn);
      end
      OP_CLEAN_UNIQUE: begin
        if (f.hdr.opcode != OP_COMP)
          tb_error($sformatf("agent %0d: CleanUnique answered with %s", id, f.hdr.opcode.name()));
        if (!cache.exists(line) || cache[line].st != ST_S) begin
          tb_error($sformatf(
                   "agent %0d: Comp without data for CleanUnique on line %0h held %s",
                   id,
                   line,
                   state_of(
                       line
                   ).name()
                   ));
          if (!cache.exists(line))
            cache[line] = '{st: ST_I, data: '0, poison: 1'b0, dropping: 1'b0};
        end
        cache[line].st = ST_E;
        send_ack(txn);
        finish(txn);
      end
      default: begin
        tb_error($sformatf("agent %0d: %s answers %s", id, f.hdr.opcode.name(), op.name()));
        finish(txn);
      end
    endcase
  endfunction

  // CompData from the home or FwdData from the owner, beats in either order
  function void on_data(tb_flit_t f, int txn);
    int     beat;
    longint line;
    if (!reqs.exists(txn)) begin
      tb_error($sformatf("agent %0d: %s for txn %0d with no request", id, f.hdr.opcode.name(), txn
               ));
      return;
    end
    beat = int'(f.hdr.beat);
    if (reqs[txn].beats[beat])
      tb_error($sformatf("agent %0d: beat %0d twice for txn %0d", id, beat, txn));
    reqs[txn].beats[beat] = 1'b1;
    reqs[txn].buffer[beat*DATA_W+:DATA_W] = f.data;
    reqs[txn].poison |= f.hdr.poison;
    reqs[txn].state = f.hdr.state;
    reqs[txn].htid  = f.hdr.htid;
    if (reqs[txn].beats != 2'b11) return;

    line = reqs[txn].line;
    case (reqs[txn].op)
      OP_READ_SHARED, OP_READ_UNIQUE, OP_CLEAN_UNIQUE: begin
        // State I is poisoned and uncacheable: used once, never kept
        if (reqs[txn].state != ST_I)
          cache[line] = '{
              st: reqs[txn].state,
              data: reqs[txn].buffer,
              poison: reqs[txn].poison,
              dropping: 1'b0
          };
        else if (cache.exists(line)) cache.delete(line);
        send_ack(txn);
        finish(txn);
      end
      default: begin
        tb_error($sformatf("agent %0d: %s answers %s", id, f.hdr.opcode.name(), reqs[txn].op.name()
                 ));
        finish(txn);
      end
    endcase
  endfunction

  function void on_atomic(tb_flit_t f, int txn);
    if (!reqs.exists(txn)) begin
      tb_error($sformatf("agent %0d: AtomicResult for txn %0d with no request", id, txn));
      return;
    end
    if (reqs[txn].op != OP_ATOMIC)
      tb_error($sformatf("agent %0d: AtomicResult answers %s", id, reqs[txn].op.name()));
    finish(txn);
  endfunction

  // ---- Snoops ------------------------------------------------------------------------
  // Answered at once from the copy, including a copy kept for a pending drop.
  function void invalidate(longint line);
    if (!cache.exists(line)) return;
    if (cache[line].dropping) cache[line].st = ST_I;
    else cache.delete(line);
  endfunction

  function void snoop(tb_flit_t f, longint line);
    cstate_e    st;
    line_data_t value;
    bit         poison;
    tb_flit_t   r;
    tb_flit_t   fwd;
    snoop_cycle[line] = cycle;
    st           = state_of(line);
    value        = cache.exists(line) ? cache[line].data : '0;
    poison       = cache.exists(line) ? cache[line].poison : 1'b0;

    r            = make(OP_SNP_RESP, CH_RSP, HOME, line);
    r.hdr.htid   = f.hdr.htid;

    fwd          = make(OP_FWD_DATA, CH_DAT, int'(f.hdr.fwd_id), line);
    fwd.hdr.dst  = f.hdr.fwd_id;
    fwd.hdr.txn  = f.hdr.fwd_txn;
    fwd.hdr.htid = f.hdr.htid;

    case (f.hdr.opcode)
      OP_SNP_INV: begin
        r.hdr.state = ST_I;
        if (st == ST_M) begin
          r.hdr.opcode = OP_SNP_RESP_DATA;
          r.ch         = CH_DAT;
          send_line(r, value, poison);
        end else begin
          send(r);
        end
        invalidate(line);
      end

      OP_SNP_FWD_SHARED: begin
        if (st != ST_E && st != ST_M)
          tb_error($sformatf("agent %0d: SnpFwdShared on line %0h held %s", id, line, st.name()));
        fwd.hdr.state = ST_S;
        send_line(fwd, value, poison);
        if (st == ST_M) begin
          r.hdr.opcode = OP_FWD_ACK_DATA;
          r.ch         = CH_DAT;
          send_line(r, value, poison);
        end else begin
          r.hdr.opcode = OP_FWD_ACK;
          send(r);
        end
        if (cache.exists(line)) cache[line].st = ST_S;
      end

      OP_SNP_FWD_UNIQUE: begin
        if (st != ST_E && st != ST_M)
          tb_error($sformatf("agent %0d: SnpFwdUnique on line %0h held %s", id, line, st.name()));
        fwd.hdr.state = st == ST_M ? ST_M : ST_E;
        send_line(fwd, value, poison);
        r.hdr.opcode = OP_FWD_ACK;
        send(r);
        invalidate(line);
      end

      OP_SNP_COPY: begin
        if (st == ST_E || st == ST_M) begin
          r.hdr.opcode = OP_SNP_RESP_DATA;
          r.ch         = CH_DAT;
          r.hdr.state  = st;
          send_line(r, value, poison);
        end else begin
          r.hdr.state = ST_I;
          send(r);
        end
      end

      default: tb_error($sformatf("agent %0d: unknown snoop %s", id, f.hdr.opcode.name()));
    endcase
  endfunction

  // ---- Stashes ------------------------------------------------------------------------
  // A line is taken only in I with no request outstanding and no drop pending
  // for it. Every StashData gets exactly one StashAck after its second beat.
  function bit stash_acceptable(longint line);
    if (state_of(line) != ST_I || line_txn.exists(line)) return 1'b0;
    if (cache.exists(line) && cache[line].dropping) return 1'b0;
    if (stash_decline_force[id]) return 1'b0;
    return !rng.pct(stash_decline_pct);
  endfunction

  function void on_stash(tb_flit_t f);
    int           htid;
    int           beat;
    tb_stash_rx_t rx;
    tb_flit_t     ack;
    htid = int'(f.hdr.htid);
    beat = int'(f.hdr.beat);
    if (!stash_rx.exists(htid)) begin
      rx.line   = longint'(addr_line(f.hdr.addr));
      rx.beats  = '0;
      rx.buffer = '0;
      rx.poison = 1'b0;
      rx.state  = f.hdr.state;
      stash_rx[htid] = rx;
    end
    rx = stash_rx[htid];
    if (rx.line != longint'(addr_line(f.hdr.addr)))
      tb_error($sformatf("agent %0d: StashData beats of htid %0d for lines %0h and %0h", id, htid,
                         rx.line, addr_line(f.hdr.addr)));
    if (rx.beats[beat])
      tb_error($sformatf("agent %0d: StashData beat %0d twice for htid %0d", id, beat, htid));
    rx.beats[beat] = 1'b1;
    rx.buffer[beat*DATA_W+:DATA_W] = f.data;
    rx.poison |= f.hdr.poison;
    stash_rx[htid] = rx;
    if (rx.beats != 2'b11) return;

    stash_rx.delete(htid);
    stash_data_seen++;
    ack          = make(OP_STASH_ACK, CH_RSP, HOME, rx.line);
    ack.hdr.htid = tid_t'(htid);
    if (stash_acceptable(rx.line)) begin
      cache[rx.line] = '{st: ST_E, data: rx.buffer, poison: rx.poison, dropping: 1'b0};
      ack.hdr.state = ST_E;
      stash_acc_sent++;
    end else begin
      ack.hdr.state = ST_I;
      stash_dec_sent++;
    end
    send(ack);
  endfunction

  function void receive(tb_flit_t f);
    int txn;
    report_flit(1, f);
    txn = int'(f.hdr.txn);
    case (f.hdr.opcode)
      OP_SNP_INV, OP_SNP_FWD_SHARED, OP_SNP_FWD_UNIQUE, OP_SNP_COPY:
      snoop(f, longint'(addr_line(f.hdr.addr)));
      OP_RETRY: on_retry(txn, int'(f.hdr.cls));
      OP_CREDIT_GRANT: on_grant(int'(f.hdr.cls));
      OP_COMP, OP_COMP_DBID: on_comp(f, txn);
      OP_COMP_DATA, OP_FWD_DATA: on_data(f, txn);
      OP_ATOMIC_RESULT: on_atomic(f, txn);
      OP_STASH_DATA: on_stash(f);
      default: tb_error($sformatf("agent %0d: unexpected %s", id, f.hdr.opcode.name()));
    endcase
    spend_grants();
  endfunction

  // ---- Core ----------------------------------------------------------------------------
  function int pick_op(cstate_e st);
    bit allowed[CORE_NUM];
    int total;
    int draw;
    foreach (allowed[i]) allowed[i] = 1'b0;
    case (st)
      ST_I: begin
        allowed[CORE_RS] = 1'b1;
        allowed[CORE_RU] = 1'b1;
        allowed[CORE_AT] = 1'b1;
        allowed[CORE_CU] = cu_from_i != 0;
      end
      ST_S: begin
        allowed[CORE_CU] = 1'b1;
        allowed[CORE_RU] = 1'b1;
        allowed[CORE_EV] = 1'b1;
        allowed[CORE_AT] = 1'b1;
      end
      ST_E: begin
        allowed[CORE_WB] = 1'b1;
        allowed[CORE_EV] = 1'b1;
        allowed[CORE_AT] = 1'b1;
        allowed[CORE_ST] = 1'b1;
      end
      default: begin
        allowed[CORE_WB] = 1'b1;
        allowed[CORE_AT] = 1'b1;
        allowed[CORE_ST] = 1'b1;
      end
    endcase
    total = 0;
    for (int i = 0; i < CORE_NUM; i++) if (allowed[i]) total += weight[i];
    if (total <= 0) return -1;
    draw = rng.range(0, total - 1);
    for (int i = 0; i < CORE_NUM; i++) begin
      if (allowed[i]) begin
        if (draw < weight[i]) return i;
        draw -= weight[i];
      end
    end
    return -1;
  endfunction

  function void do_core_op(int op, longint line);
    case (op)
      CORE_RS: issue(OP_READ_SHARED, line, '0, ATOM_ADD, '0);
      CORE_RU: issue(OP_READ_UNIQUE, line, '0, ATOM_ADD, '0);
      CORE_CU: issue(OP_CLEAN_UNIQUE, line, '0, ATOM_ADD, '0);
      CORE_WB: issue(OP_WRITE_BACK, line, '0, ATOM_ADD, '0);
      CORE_EV: issue(OP_EVICT, line, '0, ATOM_ADD, '0);
      CORE_AT: issue_atomic(line);
      CORE_ST: if (!snooped_now(line)) store(line);
      default: ;
    endcase
  endfunction

  function int stream_mode_of();
    return id >= stream_from ? stream_mode : 0;
  endfunction

  // Fresh lines spread over every set, all in one set, or in one set of a
  // list chosen by the agent
  function longint cold_line();
    longint index;
    index = cold_next;
    cold_next++;
    if (cold_sets.size() > 0)
      return longint'(make_line(
          tag_t'(index + 4096), set_t'(cold_sets[id%cold_sets.size()]), slice_t'(slice)
      ));
    if (cold_set >= 0)
      return longint'(make_line(tag_t'(index + 4096), set_t'(cold_set), slice_t'(slice)));
    return longint'(make_line(
        tag_t'(index / longint'(NUM_SETS) + 4096),
        set_t'(index % longint'(NUM_SETS)),
        slice_t'(slice)
    ));
  endfunction

  function void random_step();
    longint  line;
    cstate_e st;
    int      op;
    int      mode;

    // Hot line first, so its request is never starved by other traffic
    if (hot_on) begin
      if (!cache.exists(hot_line) && can_issue(hot_line)) begin
        issue(OP_READ_UNIQUE, hot_line, '0, ATOM_ADD, '0);
        return;
      end
      if (can_store(hot_line) && rng.pct(50)) store(hot_line);
    end

    if (!rng.pm(issue_pm)) return;

    mode = stream_mode_of();
    if (mode != 0) begin
      if (mode >= 2 && evict_q.size() > 0) begin
        if (!can_issue(evict_q[0])) return;
        line = evict_q.pop_front();
        if (mode == 3 && can_store(line)) store(line);
        if (cache.exists(line) && cache[line].st == ST_M)
          issue(OP_WRITE_BACK, line, '0, ATOM_ADD, '0);
        else if (cache.exists(line)) issue(OP_EVICT, line, '0, ATOM_ADD, '0);
        return;
      end
      if (reqs.size() >= agent_max_out || outstanding >= global_max_out) return;
      issue(mode == 3 ? OP_READ_UNIQUE : OP_READ_SHARED, cold_line(), '0, ATOM_ADD, '0);
      return;
    end

    if (pool.size() == 0) return;
    line = pool[rng.range(0, pool.size()-1)];
    if (!can_issue(line)) return;
    st = state_of(line);
    op = pick_op(st);
    if (op >= 0) do_core_op(op, line);
  endfunction

  // Directed commands wait at the head until their line is free
  function void command_step();
    tb_cmd_t c;
    c = cmd_q[0];
    if (c.store) begin
      if (!can_store(c.line)) begin
        if (line_txn.exists(c.line) || snooped_now(c.line)) return;
        tb_error($sformatf(
                 "agent %0d: store to line %0h held %s", id, c.line, state_of(c.line).name()));
        void'(cmd_q.pop_front());
        return;
      end
      void'(cmd_q.pop_front());
      store(c.line);
      return;
    end
    if (reqs.size() >= agent_max_out || line_txn.exists(c.line)) return;
    if (cache.exists(c.line) && cache[c.line].dropping) return;
    void'(cmd_q.pop_front());
    if (c.has_qos) next_qos = int'(c.qos);
    issue(c.op, c.line, c.word, c.atom_op, c.operand);
  endfunction

  function void step();
    if (cmd_q.size() > 0) command_step();
    else if (random_on && id < active_agents) random_step();
    spend_grants();
  endfunction
endclass
