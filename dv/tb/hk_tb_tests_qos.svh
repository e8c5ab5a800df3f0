// ============================================================================
// hk_tb_tests_qos.svh  Tracker partition tests of tb_top
// ============================================================================

// ---- Registers -------------------------------------------------------------------
localparam int PART_LIMIT_MAX = NUM_GEN_TRK;
localparam int PART_VERSION = 'h03;

// Held counts read back: a class may hold more than its limit only after
// the limit was lowered, and then its count never grows until it is back
// under the limit. The bound is the highest limit not yet drained to.
int part_held_prev   [NUM_CLS];
int part_held_prev_at;
int part_held_peak   [NUM_CLS];
int part_held_bound  [NUM_CLS];
int part_limit_at    [NUM_CLS];

// Register contents as the tests wrote them
bit [31:0] part_map;
int        part_reserve[NUM_CLS];
int        part_limit   [NUM_CLS];
int        part_mem_qos;

// Last cycle of the access of each accepted map write, with the map it
// wrote, so a request's class can be checked against the map of its cycle
int        part_map_end  [$];
bit [31:0] part_map_after[$];

// Directed misses: the next fresh line, and the range of agents kept at a
// depth of misses
int part_fresh_next;
bit part_feed_on;
int part_feed_first;
int part_feed_count;
int part_feed_depth;

// ---- Link watch ----------------------------------------------------------------------
// Per request (agent * 256 + txn): the cycle and qos of its first acceptance,
// the cycle and class of its Retry. Per class: Retries, CreditGrants, credited
// requests and the longest wait from a Retry to the credited resend.
int        part_accept_at        [int];
int        part_req_qos          [int];
int        part_retry_at         [int];
int        part_retry_class      [int];
int        part_retries          [NUM_CLS];
int        part_grants           [NUM_CLS];
int        part_credited         [NUM_CLS];
int        part_wait             [NUM_CLS];
int        part_unspent          [NUM_AGENTS][NUM_CLS];
int        part_grant_cycle      [$];
int        part_grant_class      [$];
int        part_faults;
int        part_queued           [NUM_CLS];
int        part_queued_peak      [NUM_CLS];
int        part_queued_total_peak;
bit        part_bad_credit       [NUM_AGENTS];

// Memory QoS: the qos that the memory reads and writes of a watched line
// must carry
int        part_line_qos         [longint];
int        part_mem_checked;

// Credited requests without a grant of their class, the error Comps that
// answered them and the grants of each class that such errors spent
bit        part_bad_keys         [int];
int        part_err_comps;
int        part_error_spends     [NUM_CLS];

// Takes of a general tracker seen at the ports, each with the earliest and
// the latest cycle in which it can have been decided. An uncredited request
// that is answered by anything but Retry was allocated after its acceptance
// and before that answer. Retry and CreditGrant leave through one queue in
// the order of their decisions, so a CreditGrant was decided after every
// request retried ahead of it was accepted, and before it is sent.
int        part_pending_at       [int];
int        part_pending_qos      [int];
int        part_fifo_floor;
int        part_take_at          [$];
int        part_take_by          [$];
int        part_take_class       [$];

// Retries before a map change whose credited resend came after it
int        part_map_change_at;
int        part_crossings;

// Victim recalls: SnpInv from a general tracker and from a reserved one
int        part_gen_snoops;
int        part_res_snoops;

// Waits of the specification's bounds, per Retry, measured at the port from
// the Retry to the CreditGrant that answers it (the k-th grant of an agent
// and class answers its k-th Retry). At the Retry: its position n in its
// class's queue, the entries m of the other classes, and running counts of
// the cycles with a response on the link and of I/O address handshakes,
// from which S and J are bounded.
localparam int PART_PAIRS = NUM_AGENTS * NUM_CLS;
int        part_rsp_busy;
int        part_io_moves;
int        part_pend_at          [PART_PAIRS][$];
int        part_pend_n           [PART_PAIRS][$];
int        part_pend_m           [PART_PAIRS][$];
int        part_pend_rsp         [PART_PAIRS][$];
int        part_pend_io          [PART_PAIRS][$];
int        part_pend_open        [PART_PAIRS][$];
int        part_w_class          [$];
int        part_w_cycles         [$];
int        part_w_n              [$];
int        part_w_m              [$];
int        part_w_s              [$];
int        part_w_j              [$];

// ---- Register access -----------------------------------------------------------
function automatic int part_class_of(bit [31:0] map, int qos);
  return int'(map[2*qos+:2]);
endfunction

function automatic bit [31:0] part_word(int reserve, int limit);
  return (32'(limit) << 16) | 32'(reserve);
endfunction

// The refusal rule of QOS_PARTc
function automatic bit part_refused(int cls, int reserve, int limit);
  int sum;
  sum = reserve;
  for (int c = 0; c < NUM_CLS; c++) if (c != cls) sum += part_reserve[c];
  return limit == 0 || reserve > limit || limit > PART_LIMIT_MAX || sum > RESERVE_SUM_MAX;
endfunction

function automatic void part_shadow_reset();
  part_map = '0;
  foreach (part_reserve[c]) part_reserve[c] = 0;
  foreach (part_limit[c]) part_limit[c] = PART_LIMIT_MAX;
  part_mem_qos = 0;
  part_map_end.delete();
  part_map_after.delete();
endfunction

// Cycle from which an access that has just returned is in force: the task
// returns at the falling edge of the cycle after the access, and the
// partition uses a write from the second cycle after its edge
function automatic int part_in_force();
  return cycle + 1;
endfunction

task automatic part_map_write(bit [31:0] map);
  qos_map_write(map);
  part_map = map;
  part_map_end.push_back(cycle - 1);
  part_map_after.push_back(map);
endtask

// Writes QOS_PARTc and checks the response against the refusal rule
task automatic part_write(int cls, int reserve, int limit, output bit refused);
  bit err;
  bit want;
  want = part_refused(cls, reserve, limit);
  qos_part_write(cls, reserve & 'h3f, limit & 'h3f, err);
  if (err != want)
    fail($sformatf(
         "QOS_PART%0d write of reserve %0d limit %0d: PSLVERR %0d, expected %0d",
         cls,
         reserve,
         limit,
         err,
         want
         ));
  refused = err;
  if (!err) begin
    part_reserve[cls] = reserve;
    part_limit[cls]   = limit;
    if (limit > part_held_bound[cls]) part_held_bound[cls] = limit;
    part_limit_at[cls] = part_in_force();
  end
endtask

task automatic part_set(int cls, int reserve, int limit);
  bit refused;
  part_write(cls, reserve, limit, refused);
  if (refused) fail($sformatf("QOS_PART%0d reserve %0d limit %0d refused", cls, reserve, limit));
endtask

task automatic part_held_read(output int held[NUM_CLS], output int sampled);
  qos_held_read(held);
  // The value of the first cycle of the access phase
  sampled = cycle - 2;
endtask

task automatic part_retry_read(int cls, output int count);
  qos_retry_read(cls, count);
endtask

task automatic part_mem_qos_write(int qos);
  qos_ctrl_write(qos, 1'b0);
  part_mem_qos = qos;
endtask

// Every QoS register against what was written, QOS_RETRYc against the
// Retries of each class seen at the port when exact is set
task automatic part_regs_check(string what, bit exact);
  bit [31:0] value;
  int        count;
  apb_read(QOS_MAP, value);
  if (value != part_map)
    fail($sformatf("%s: QOS_MAP reads %08h, expected %08h", what, value, part_map));
  for (int c = 0; c < NUM_CLS; c++) begin
    apb_read(QOS_PART(c), value);
    if (value != part_word(part_reserve[c], part_limit[c]))
      fail($sformatf(
           "%s: QOS_PART%0d reads %08h, expected %08h",
           what,
           c,
           value,
           part_word(
               part_reserve[c], part_limit[c]
           )
           ));
  end
  apb_read(QOS_CTRL, value);
  if (value != 32'(part_mem_qos))
    fail($sformatf("%s: QOS_CTRL reads %08h, expected %08h", what, value, part_mem_qos));
  if (exact) begin
    for (int c = 0; c < NUM_CLS; c++) begin
      part_retry_read(c, count);
      if (count != (part_retries[c] > 'hFFFF ? 'hFFFF : part_retries[c]))
        fail($sformatf(
             "%s: QOS_RETRY%0d reads %0d, expected the %0d Retries of class %0d seen",
             what,
             c,
             count,
             part_retries[c],
             c
             ));
    end
  end
endtask

// ---- Agents --------------------------------------------------------------------------
int part_agent_qos[NUM_AGENTS];

task automatic part_agents_qos(int first, int count, int qos);
  for (int a = first; a < first + count && a < NUM_AGENTS; a++) begin
    part_agent_qos[a] = qos;
    agents[a].qos = qos_t'(qos);
  end
endtask

// ---- Link watch checks ----------------------------------------------------------
function automatic void part_watch_clear();
  part_accept_at.delete();
  part_req_qos.delete();
  part_retry_at.delete();
  part_retry_class.delete();
  foreach (part_retries[c]) begin
    part_retries[c]      = 0;
    part_grants[c]       = 0;
    part_credited[c]     = 0;
    part_wait[c]         = 0;
    part_queued[c]       = 0;
    part_queued_peak[c]  = 0;
    part_error_spends[c] = 0;
  end
  part_bad_keys.delete();
  foreach (part_unspent[a, c]) part_unspent[a][c] = 0;
  foreach (part_bad_credit[a]) part_bad_credit[a] = 1'b0;
  part_grant_cycle.delete();
  part_grant_class.delete();
  part_queued_total_peak = 0;
  part_faults            = 0;
  part_err_comps         = 0;
  part_line_qos.delete();
  part_mem_checked = 0;
  part_pending_at.delete();
  part_pending_qos.delete();
  part_fifo_floor = 0;
  part_take_at.delete();
  part_take_by.delete();
  part_take_class.delete();
  part_rsp_busy = 0;
  part_io_moves = 0;
  foreach (part_pend_at[k]) begin
    part_pend_at[k].delete();
    part_pend_n[k].delete();
    part_pend_m[k].delete();
    part_pend_rsp[k].delete();
    part_pend_io[k].delete();
    part_pend_open[k].delete();
  end
  part_w_class.delete();
  part_w_cycles.delete();
  part_w_n.delete();
  part_w_m.delete();
  part_w_s.delete();
  part_w_j.delete();
  part_map_change_at = 1 << 30;
  part_crossings     = 0;
  part_gen_snoops    = 0;
  part_res_snoops    = 0;
endfunction

function automatic void part_fault(string msg);
  part_faults++;
  $display("TB ERROR cycle=%0d %s", cycle, msg);
  tb_errors++;
endfunction

// Classes a request accepted at cycle accepted and decided by cycle decided
// may take: the map in force at acceptance, and every map written after it
function automatic bit part_class_allowed(int qos, int accepted, int decided, int cls);
  bit [31:0] map;
  map = '0;
  foreach (part_map_end[i]) if (part_map_end[i] < accepted) map = part_map_after[i];
  if (part_class_of(map, qos) == cls) return 1'b1;
  foreach (part_map_end[i])
  if (part_map_end[i] >= accepted && part_map_end[i] < decided && part_class_of(part_map_after[i], qos) == cls)
    return 1'b1;
  return 1'b0;
endfunction

function automatic void part_watch_out(flit_hdr_t h);
  int key;
  int a;
  int c;
  a = int'(h.dst);
  c = int'(h.cls);
  if (a >= NUM_AGENTS) return;
  key = a * 256 + int'(h.txn);
  if (part_pending_at.exists(key) && h.opcode != OP_CREDIT_GRANT) begin
    if (h.opcode != OP_RETRY) part_take(part_pending_at[key] + 1, part_pending_qos[key]);
    part_pending_at.delete(key);
    part_pending_qos.delete(key);
  end
  case (h.opcode)
    OP_RETRY: begin
      if (!part_accept_at.exists(key))
        part_fault($sformatf("Retry to agent %0d txn %0d with no request seen", a, h.txn));
      else if (!part_class_allowed(part_req_qos[key], part_accept_at[key], cycle, c))
        part_fault($sformatf(
                    "Retry to agent %0d txn %0d: class %0d, qos %0d maps to class %0d",
                    a,
                    h.txn,
                    c,
                    part_req_qos[key],
                    part_class_of(
                        part_map, part_req_qos[key]
                    )
                    ));
      if (part_accept_at.exists(key) && part_accept_at[key] + 1 > part_fifo_floor)
        part_fifo_floor = part_accept_at[key] + 1;
      if (!part_retry_at.exists(key)) part_retry_at[key] = cycle;
      part_retry_class[key] = c;
      part_retries[c]++;
      part_queued[c]++;
      if (part_queued[c] > part_queued_peak[c]) part_queued_peak[c] = part_queued[c];
      begin
        int total;
        total = 0;
        foreach (part_queued[k]) total += part_queued[k];
        if (total > part_queued_total_peak) part_queued_total_peak = total;
        part_pend_at[a*NUM_CLS+c].push_back(cycle);
        part_pend_n[a*NUM_CLS+c].push_back(part_queued[c]);
        part_pend_m[a*NUM_CLS+c].push_back(total - part_queued[c]);
        part_pend_rsp[a*NUM_CLS+c].push_back(part_rsp_busy);
        part_pend_io[a*NUM_CLS+c].push_back(part_io_moves);
        part_pend_open[a*NUM_CLS+c].push_back(u_io.busy());
      end
    end
    OP_CREDIT_GRANT: begin
      part_unspent[a][c]++;
      part_grants[c]++;
      part_queued[c]--;
      if (part_pend_at[a*NUM_CLS+c].size() == 0) begin
        part_fault($sformatf("CreditGrant of class %0d to agent %0d with no Retry of that class",
                             c, a));
      end else begin
        int at;
        at = part_pend_at[a*NUM_CLS+c].pop_front();
        part_w_class.push_back(c);
        part_w_cycles.push_back(cycle - at);
        part_w_n.push_back(part_pend_n[a*NUM_CLS+c].pop_front());
        part_w_m.push_back(part_pend_m[a*NUM_CLS+c].pop_front());
        part_w_s.push_back(part_rsp_busy - part_pend_rsp[a*NUM_CLS+c].pop_front());
        part_w_j.push_back((part_io_moves - part_pend_io[a*NUM_CLS+c].pop_front() +
                            (part_pend_open[a*NUM_CLS+c].pop_front() != 0 ? IO_TRK_MAX : 0)) *
                           (IO_TRK_MAX + 1));
      end
      part_grant_cycle.push_back(cycle);
      part_grant_class.push_back(c);
      part_take_at.push_back(part_fifo_floor);
      part_take_by.push_back(cycle);
      part_take_class.push_back(c);
      if (h.txn != 0 || h.addr != 0)
        part_fault($sformatf("CreditGrant to agent %0d with txn %0d addr %h", a, h.txn, h.addr));
    end
    OP_COMP, OP_COMP_DBID, OP_COMP_DATA, OP_ATOMIC_RESULT: begin
      if (part_bad_keys.exists(key)) begin
        part_bad_keys.delete(key);
        part_err_comps++;
        if (h.opcode != OP_COMP || !h.err || h.cls != 0 || h.htid != 0)
          part_fault($sformatf(
                     "agent %0d txn %0d credited without a grant of its class: %s err %0d cls %0d htid %0d, expected an error Comp",
                     a,
                     h.txn,
                     h.opcode.name(),
                     h.err,
                     h.cls,
                     h.htid
                     ));
      end
    end
    default: ;
  endcase
endfunction

// An allocation decided after cycle at and before the current one
function automatic void part_take(int at, int qos);
  part_take_at.push_back(at);
  part_take_by.push_back(cycle);
  part_take_class.push_back(part_class_of(part_map, qos));
endfunction

function automatic void part_watch_in(flit_hdr_t h);
  int key;
  int a;
  int c;
  if (h.opcode == OP_COMP_ACK) begin
    key = int'(h.src) * 256 + int'(h.txn);
    if (part_pending_at.exists(key)) begin
      part_take(part_pending_at[key] + 1, part_pending_qos[key]);
      part_pending_at.delete(key);
      part_pending_qos.delete(key);
    end
    return;
  end
  if (h.opcode != OP_READ_SHARED && h.opcode != OP_READ_UNIQUE && h.opcode != OP_CLEAN_UNIQUE &&
      h.opcode != OP_WRITE_BACK && h.opcode != OP_EVICT && h.opcode != OP_ATOMIC)
    return;
  a   = int'(h.src);
  c   = int'(h.cls);
  key = a * 256 + int'(h.txn);
  if (!h.credit) begin
    part_accept_at[key] = cycle;
    part_req_qos[key]   = int'(h.qos);
    part_retry_at.delete(key);
    part_retry_class.delete(key);
    part_pending_at[key]  = cycle;
    part_pending_qos[key] = int'(h.qos);
    if (h.cls != 0) part_fault($sformatf("agent %0d sent class %0d without a credit", a, h.cls));
    return;
  end

  // Credited: the class of the Retry, and a grant of that class unspent.
  // Without one the request is refused with an error Comp, and the lowest
  // class with a grant unspent loses one.
  if (part_unspent[a][c] == 0) begin
    part_bad_keys[key] = 1'b1;
    if (!part_bad_credit[a])
      part_fault($sformatf(
                 "agent %0d txn %0d credited in class %0d with no grant of that class", a, h.txn, c
                 ));
    for (int d = 0; d < NUM_CLS; d++) begin
      if (part_unspent[a][d] > 0) begin
        part_unspent[a][d]--;
        part_error_spends[d]++;
        break;
      end
    end
    return;
  end
  part_unspent[a][c]--;
  part_credited[c]++;
  if (!part_retry_at.exists(key)) begin
    if (!part_bad_credit[a])
      part_fault($sformatf("agent %0d txn %0d credited without a Retry", a, h.txn));
    return;
  end
  if (part_retry_class[key] != c && !part_bad_credit[a])
    part_fault($sformatf(
                "agent %0d txn %0d resent in class %0d, retried in class %0d",
                a,
                h.txn,
                c,
                part_retry_class[key]
                ));
  if (h.qos != qos_t'(part_req_qos[key]))
    part_fault($sformatf(
                "agent %0d txn %0d resent with qos %0d, first sent with %0d", a, h.txn, h.qos,
                part_req_qos[key]));
  if (part_retry_at[key] < part_map_change_at && cycle > part_map_change_at) part_crossings++;
  if (cycle - part_retry_at[key] > part_wait[c]) part_wait[c] = cycle - part_retry_at[key];
endfunction

always @(posedge clk) begin
  if (rst_n && model_on) begin
    if (lnk_out_valid && lnk_out_ch == CH_RSP) part_rsp_busy++;
    if (io_arvalid && io_arready) part_io_moves++;
    if (io_awvalid && io_awready) part_io_moves++;
    if (lnk_out_valid && lnk_out_ch == CH_SNP) begin
      flit_hdr_t h;
      h = flit_hdr_t'(lnk_out_hdr);
      if (h.opcode == OP_SNP_INV && int'(h.htid) < NUM_GEN_TRK) part_gen_snoops++;
      if (h.opcode == OP_SNP_INV && int'(h.htid) >= NUM_GEN_TRK) part_res_snoops++;
    end
    if (lnk_out_valid) part_watch_out(flit_hdr_t'(lnk_out_hdr));
    if (lnk_in_valid && lnk_in_ch == CH_REQ) part_watch_in(flit_hdr_t'(lnk_in_hdr));
    if (mem_arvalid && mem_arready && part_line_qos.exists(longint'(mem_araddr >> 6))) begin
      part_mem_checked++;
      if (int'(mem_arqos) != part_line_qos[longint'(mem_araddr>>6)])
        part_fault($sformatf(
                    "memory read of line %0h with ARQOS %0d, expected %0d",
                    mem_araddr >> 6,
                    mem_arqos,
                    part_line_qos[longint'(mem_araddr>>6)]
                    ));
    end
    if (mem_awvalid && mem_awready && part_line_qos.exists(longint'(mem_awaddr >> 6))) begin
      part_mem_checked++;
      if (int'(mem_awqos) != part_line_qos[longint'(mem_awaddr>>6)])
        part_fault($sformatf(
                    "memory write of line %0h with AWQOS %0d, expected %0d",
                    mem_awaddr >> 6,
                    mem_awqos,
                    part_line_qos[longint'(mem_awaddr>>6)]
                    ));
    end
  end
end

// ---- Start and end -----------------------------------------------------------------------
task automatic part_start();
  foreach (part_agent_qos[a]) part_agent_qos[a] = 0;
  part_shadow_reset();
  part_held_clear();
  part_feed_on    = 1'b0;
  part_fresh_next = 0;
  start();
  part_watch_clear();
endtask

// Per-class figures as INFO lines
task automatic part_report(string test);
  for (int c = 0; c < NUM_CLS; c++) begin
    target($sformatf("%s_retries_class%0d %0d none", test, c, part_retries[c]), "INFO");
    target($sformatf("%s_grants_class%0d %0d none", test, c, part_grants[c]), "INFO");
    target($sformatf("%s_retry_wait_class%0d %0d none", test, c, part_wait[c]), "INFO");
  end
endtask

task automatic part_finish(string test);
  int held    [NUM_CLS];
  int sampled;
  random_on    = 1'b0;
  part_feed_on = 1'b0;
  wait_idle();
  repeat (300) @(negedge clk);
  wait_idle();
  part_held_read(held, sampled);
  foreach (held[c])
    if (held[c] != 0) fail($sformatf("QOS_HELD class %0d reads %0d with the block idle", c, held[c]));
  foreach (part_unspent[a, c])
    if (part_unspent[a][c] != 0)
      fail($sformatf("agent %0d holds %0d unspent grants of class %0d at the end", a,
                     part_unspent[a][c], c));
  if (part_faults != 0) fail($sformatf("%0d partition faults seen at the ports", part_faults));
  part_report(test);
  finish_test();
endtask

// ---- Directed misses ----------------------------------------------------------------------
// Fresh lines for directed misses, each used once, their memory QoS watched
function automatic longint part_fresh_line(int qos);
  longint line;
  line = mk_line(8192 + part_fresh_next / NUM_SETS, (part_fresh_next * 7 + 3) % NUM_SETS);
  part_fresh_next++;
  part_line_qos[line] = qos;
  return line;
endfunction

// Keeps each agent of a range at depth outstanding misses of its own qos
task automatic part_keep_misses(int first, int count, int depth);
  for (int a = first; a < first + count && a < NUM_AGENTS; a++)
  if (agents[a].reqs.size() + agents[a].cmd_q.size() < depth)
    send_cmd(a, OP_READ_SHARED, part_fresh_line(part_agent_qos[a]));
endtask


// Keeps the agents of one range at a depth of directed misses, every cycle
// while part_feed_on is set

always @(negedge clk) begin
  if (part_feed_on && rst_n) part_keep_misses(part_feed_first, part_feed_count, part_feed_depth);
end

task automatic part_feed(int first, int count, int depth);
  part_feed_first = first;
  part_feed_count = count;
  part_feed_depth = depth;
  part_feed_on    = 1'b1;
endtask

// ---- Held counts -----------------------------------------------------------------------
localparam int PART_HELD_GAP = 50;


function automatic void part_held_clear();
  foreach (part_held_prev[c]) begin
    part_held_prev[c]  = 0;
    part_held_peak[c]  = 0;
    part_held_bound[c] = part_limit[c];
    part_limit_at[c]   = 0;
  end
  part_held_prev_at = -1;
endfunction

task automatic part_held_sample(output int held[NUM_CLS]);
  int sampled;
  int total;
  part_held_read(held, sampled);
  total = 0;
  foreach (held[c]) begin
    total += held[c];
    if (held[c] > part_held_peak[c]) part_held_peak[c] = held[c];
    if (held[c] > part_held_bound[c])
      fail($sformatf(
           "QOS_HELD class %0d reads %0d (cycle %0d), above the limit %0d",
           c,
           held[c],
           sampled,
           part_held_bound[c]
           ));
    if (part_held_prev_at > part_limit_at[c] && part_held_prev[c] > part_limit[c] &&
        held[c] > part_held_prev[c])
      fail($sformatf(
           "QOS_HELD class %0d grew from %0d (cycle %0d) to %0d (cycle %0d) above its limit %0d",
           c,
           part_held_prev[c],
           part_held_prev_at,
           held[c],
           sampled,
           part_limit[c]
           ));
    if (held[c] <= part_limit[c] && sampled > part_limit_at[c]) part_held_bound[c] = part_limit[c];
    part_held_prev[c] = held[c];
  end
  part_held_prev_at = sampled;
  if (total > NUM_GEN_TRK)
    fail($sformatf("QOS_HELD sums to %0d (cycle %0d), above the %0d general trackers", total,
                   sampled, NUM_GEN_TRK));
endtask

task automatic part_held_watch(int cycles);
  int stop;
  int held[NUM_CLS];
  stop = cycle + cycles;
  while (cycle < stop) begin
    part_held_sample(held);
    repeat (PART_HELD_GAP) @(negedge clk);
  end
endtask


// ---- Model figures -------------------------------------------------------------------------
function automatic longint part_stat(string name, int cls);
  longint value;
  value = model_stat(cls < 0 ? name : $sformatf("%s_class%0d", name, cls));
  if (value < 0) begin
    tb_error($sformatf("the model has no statistic %s of class %0d", name, cls));
    return 0;
  end
  return value;
endfunction


// ---- Wait bounds ----------------------------------------------------------------------------
// The bounds of the specification's wait bounds, evaluated per Retry with
// the figures measured in the run. T(c) and Tmax add to the model's longest
// tracker life, from the acceptance of a request to its release, the
// model's longest time from CreditGrant to resend and PART_PORT_SLACK, which
// covers the time of a CreditGrant in the outbound queue and the release
// cycle. S is bounded by the cycles in which the link carried a response,
// because the queue of Retry and CreditGrant messages is full only while it
// sends. J is bounded by 17 cycles for each I/O allocation that the wait may
// hold, so it is 0 without I/O traffic.
localparam int PART_PORT_SLACK = 32;

function automatic longint part_life(int cls);
  longint life;
  longint resend;
  life   = part_stat("max_tracker_life", cls < 0 ? -1 : cls);
  resend = part_stat("max_grant_to_resend", cls < 0 ? -1 : cls);
  return life + resend + PART_PORT_SLACK;
endfunction

// Index of the worst wait of a class against its bound, -1 when the class
// had none; margin is the least bound minus wait
function automatic int part_worst(int cls, bit reserved, output longint worst_bound,
                                  output longint margin);
  longint t;
  longint spare;
  int     worst;
  int     outside;
  outside = NUM_GEN_TRK;
  foreach (part_reserve[c]) outside -= part_reserve[c];
  t      = part_life(reserved ? cls : -1);
  worst  = -1;
  margin = 1 << 40;
  worst_bound = 0;
  foreach (part_w_class[i]) begin
    longint bound;
    if (part_w_class[i] != cls) continue;
    if (reserved)
      bound = longint'((part_w_n[i] + part_reserve[cls] - 1) / part_reserve[cls]) * t +
          part_w_m[i] + part_w_j[i] + part_w_s[i];
    else
      bound = longint'((part_w_n[i] + part_w_m[i] + part_w_j[i] + part_w_s[i] + outside - 1) /
                       outside) * (t + outside);
    spare = bound - part_w_cycles[i];
    if (worst < 0 || part_w_cycles[i] > part_w_cycles[worst]) begin
      worst       = i;
      worst_bound = bound;
    end
    if (spare < margin) margin = spare;
  end
  return worst;
endfunction

// Every wait of a class against the bound for a class with a reserve, or for
// a class without one, with the worst wait printed
task automatic part_bound_check(string test, int cls, bit reserved, bit needed);
  int     worst;
  longint bound;
  longint margin;
  if (reserved && part_reserve[cls] == 0) fail($sformatf("class %0d has no reserve", cls));
  worst = part_worst(cls, reserved, bound, margin);
  if (worst < 0 && needed) fail($sformatf("%s: no Retry of class %0d was answered", test, cls));
  if (worst < 0) begin
    target($sformatf("%s_class%0d_grant_wait none none", test, cls), "INFO");
    return;
  end
  target($sformatf("%s_class%0d_grant_wait %0d %0d", test, cls, part_w_cycles[worst], bound), "INFO");
  target($sformatf("%s_class%0d_grant_wait_n_m_s %0d/%0d/%0d none", test, cls, part_w_n[worst],
                   part_w_m[worst], part_w_s[worst]), "INFO");
  target($sformatf("%s_class%0d_least_margin %0d none", test, cls, margin), "INFO");
  if (margin < 0) begin
    foreach (part_w_class[i]) begin
      if (part_w_class[i] != cls) continue;
      $display("tb_top: class %0d wait %0d n %0d m %0d s %0d j %0d", cls, part_w_cycles[i],
               part_w_n[i], part_w_m[i], part_w_s[i], part_w_j[i]);
    end
    fail($sformatf(
         "%s: a Retry of class %0d waited past its %s bound by %0d cycles (T %0d)",
         test,
         cls,
         reserved ? "reserved" : "shared",
         -margin,
         part_life(
             reserved ? cls : -1
         )
         ));
  end
endtask

// The model's worst wait of a class from its first Retry to the resend, and
// the port's, as INFO lines
task automatic part_wait_print(string test, int cls);
  target($sformatf("%s_class%0d_retry_wait %0d none", test, cls,
                   part_stat("max_retry_wait_cycles", cls)), "INFO");
  target($sformatf("%s_class%0d_tracker_life %0d none", test, cls,
                   part_stat("max_tracker_life", cls)), "INFO");
endtask

// ---- Flood against a reserve ------------------------------------------------------------------
// Three quarters of the agents stream misses in class 1 up to its limit, and
// the rest keep misses outstanding in class 2, which has a reserve.
localparam int FLOOD_QOS = 1;
localparam int FLOOD_LIMIT = 40;
localparam int KEEP_QOS = 2;
localparam int KEEP_RESERVE = 8;
localparam int KEEP_DEPTH = 4;

task automatic t_qos_flood();
  int flood;
  flood          = NUM_AGENTS * 3 / 4;
  stream_mode    = 1;
  stream_from    = 0;
  active_agents  = flood;
  issue_pm       = 1000;
  mem_lat        = 150;
  net_delay_max  = 10;
  part_start();
  part_agents_qos(0, flood, FLOOD_QOS);
  part_agents_qos(flood, NUM_AGENTS - flood, KEEP_QOS);
  part_map_write(32'(1) << (2 * FLOOD_QOS) | 32'(2) << (2 * KEEP_QOS));
  part_set(1, 0, FLOOD_LIMIT);
  part_set(2, KEEP_RESERVE, PART_LIMIT_MAX);
  random_on = 1'b1;
  part_feed(flood, NUM_AGENTS - flood, KEEP_DEPTH);
  part_held_watch(LP64 ? 10000 : 15000);
  random_on    = 1'b0;
  part_feed_on = 1'b0;
  if (part_held_peak[1] != FLOOD_LIMIT)
    fail($sformatf("class 1 held at most %0d, so it never flooded to its limit %0d",
                   part_held_peak[1], FLOOD_LIMIT));
  if (part_retries[1] == 0 || part_retries[2] == 0)
    fail($sformatf("Retries of class 1 %0d and class 2 %0d: a class was never retried",
                   part_retries[1], part_retries[2]));
  wait_idle();
  part_wait_print("qos_flood", 1);
  part_wait_print("qos_flood", 2);
  part_bound_check("qos_flood", 2, 1'b1, 1'b1);
  part_finish("qos_flood");
endtask

// ---- Limits -----------------------------------------------------------------------------------
localparam int LIMIT_HIGH = 20;
localparam int LIMIT_LOW = 6;

// The earliest take of a class decided at or after a cycle, -1 when none
function automatic int part_first_take(int cls, int from);
  int first;
  first = -1;
  foreach (part_take_at[i])
  if (part_take_class[i] == cls && part_take_at[i] >= from && (first < 0 || part_take_at[i] < first))
    first = part_take_at[i];
  return first;
endfunction

// Class 1 floods with misses under a limit of 20 while class 0 keeps a few
// misses, and the limit then drops to 6 in mid-traffic: the held count only
// falls until it is at the new limit, and class 1 takes no tracker meanwhile.
task automatic t_qos_limit();
  int flood;
  int lowered;
  int held    [NUM_CLS];
  int sampled;
  int drained;
  int first;
  int reads   [$];
  int read_at [$];
  flood         = NUM_AGENTS / 2;
  stream_mode   = 1;
  stream_from   = 0;
  active_agents = flood;
  issue_pm      = 1000;
  mem_lat       = 200;
  net_delay_max = 10;
  part_start();
  part_agents_qos(0, flood, FLOOD_QOS);
  part_map_write(32'(1) << (2 * FLOOD_QOS));
  part_set(1, 0, LIMIT_HIGH);
  random_on = 1'b1;
  part_feed(flood, 4, 2);
  part_held_watch(5000);
  if (part_held_peak[1] != LIMIT_HIGH)
    fail($sformatf("class 1 held at most %0d before the change, expected its limit %0d",
                   part_held_peak[1], LIMIT_HIGH));

  // Lowered limit: read QOS_HELD back to back until class 1 is at it
  part_set(1, 0, LIMIT_LOW);
  lowered = part_limit_at[1];
  drained = -1;
  while (drained < 0) begin
    part_held_read(held, sampled);
    reads.push_back(held[1]);
    read_at.push_back(sampled);
    if (held[1] <= LIMIT_LOW) drained = sampled;
    if (cycle - lowered > 20000) fail("class 1 did not drain to its lowered limit in 20,000 cycles");
  end

  // Reads over the limit only fall, and no take of class 1 comes before the
  // drain. A take is allowed once the count is under the limit, and after it
  // the count never reads above the limit again.
  foreach (reads[i])
  if (i > 0 && reads[i-1] > LIMIT_LOW && read_at[i-1] >= lowered && reads[i] > reads[i-1])
    fail($sformatf("class 1 held %0d at cycle %0d and %0d at cycle %0d, over its lowered limit %0d",
                   reads[i-1], read_at[i-1], reads[i], read_at[i], LIMIT_LOW));
  // Takes are known once their requests are answered
  repeat (2 * mem_lat + 100) @(negedge clk);
  first = part_first_take(1, lowered);
  foreach (part_take_at[k]) begin
    if (part_take_class[k] != 1 || part_take_at[k] < lowered) continue;
    foreach (reads[i])
    if (read_at[i] > part_take_by[k] && reads[i] > LIMIT_LOW)
      fail($sformatf(
           "class 1 took a tracker in cycles %0d to %0d, and held %0d over its lowered limit %0d in cycle %0d",
           part_take_at[k],
           part_take_by[k],
           reads[i],
           LIMIT_LOW,
           read_at[i]
           ));
  end
  target($sformatf("qos_limit_drain_cycles %0d none", drained - lowered), "INFO");
  target($sformatf("qos_limit_drain_reads %0d none", reads.size()), "INFO");
  target($sformatf("qos_limit_first_take_after_drain %0d none", first < 0 ? -1 : first - drained),
         "INFO");

  // Under the new limit from then on, and class 1 still making progress
  part_held_watch(4000);
  if (part_first_take(1, drained) < 0) fail("class 1 took no tracker after it drained");
  random_on    = 1'b0;
  part_feed_on = 1'b0;
  part_finish("qos_limit");
endtask

// ---- Register writes that free trackers ------------------------------------------------------
// Four class-1 agents send eight misses each against a slow memory. Their
// trackers are held for the whole step, the rest are retried, and the block
// is otherwise idle. A write then lets class 1 take more: one grant per
// cycle must follow.
localparam int SLOW_MEM = 3000;
localparam int RAISE_AGENTS = 4;
// Counted from the second cycle after the write's edge, when the new values
// are in force, to the CreditGrant at the port.
localparam int GRANT_LATENCY = 2;

task automatic part_queue_class1(int expect_held);
  int held    [NUM_CLS];
  int sampled;
  int started;
  int queued;
  queued = RAISE_AGENTS * MAX_AGENT_REQ - expect_held;
  for (int a = 0; a < RAISE_AGENTS; a++)
    for (int k = 0; k < MAX_AGENT_REQ; k++) send_cmd(a, OP_READ_SHARED, part_fresh_line(FLOOD_QOS));
  started = cycle;
  while (part_retries[1] < queued) begin
    @(negedge clk);
    if (cycle - started > 2000)
      fail($sformatf("%0d of %0d class-1 requests retried after 2,000 cycles", part_retries[1],
                     queued));
  end
  repeat (100) @(negedge clk);
  if (part_retries[1] != queued || part_grants[1] != 0)
    fail($sformatf("class 1: %0d Retries and %0d grants, expected %0d and 0", part_retries[1],
                   part_grants[1], queued));
  part_held_read(held, sampled);
  if (held[1] != expect_held)
    fail($sformatf("QOS_HELD class 1 reads %0d, expected %0d", held[1], expect_held));
endtask

// Grants of class 1 after a write in force at cycle from: want of them, one
// per cycle
task automatic part_grant_burst(string test, int from, int want, int expect_held);
  int held    [NUM_CLS];
  int sampled;
  int first;
  int last;
  int count;
  repeat (want + 4 * GRANT_LATENCY) @(negedge clk);
  first = -1;
  last  = -1;
  count = 0;
  foreach (part_grant_cycle[i]) begin
    if (part_grant_class[i] != 1 || part_grant_cycle[i] < from - 2) continue;
    if (first < 0) first = part_grant_cycle[i];
    last = part_grant_cycle[i];
    count++;
  end
  target($sformatf("%s_first_grant_latency %0d %0d", test, first - from, GRANT_LATENCY), "INFO");
  target($sformatf("%s_grant_spread %0d %0d", test, last - first + 1, want), "INFO");
  if (count != want)
    fail($sformatf("%0d grants of class 1 followed the write, expected %0d", count, want));
  if (first - from > GRANT_LATENCY)
    fail($sformatf("the first grant came %0d cycles after the write was in force, bound %0d",
                   first - from, GRANT_LATENCY));
  if (last - first + 1 > want)
    fail($sformatf("%0d grants took %0d cycles with the block idle, expected one per cycle", want,
                   last - first + 1));
  part_held_read(held, sampled);
  if (held[1] != expect_held)
    fail($sformatf("QOS_HELD class 1 reads %0d after the grants, expected %0d", held[1],
                   expect_held));
endtask

task automatic t_qos_limit_raise();
  int from;
  mem_lat       = SLOW_MEM;
  net_delay_max = 4;
  wd_idle       = 2 * SLOW_MEM;
  part_start();
  part_agents_qos(0, RAISE_AGENTS, FLOOD_QOS);
  part_map_write(32'(1) << (2 * FLOOD_QOS));
  part_set(1, 0, 8);
  part_queue_class1(8);
  part_set(1, 0, 24);
  from = part_limit_at[1];
  part_grant_burst("qos_limit_raise", from, 16, 24);
  part_finish("qos_limit_raise");
endtask

// Class 2 keeps 40 trackers while it sends nothing, so class 1 gets the 16
// shared ones. Lowering that reserve to 4 frees 36 at once.
task automatic t_qos_reserve_lower();
  int from;
  mem_lat       = SLOW_MEM;
  net_delay_max = 4;
  wd_idle       = 2 * SLOW_MEM;
  part_start();
  part_agents_qos(0, RAISE_AGENTS, FLOOD_QOS);
  part_map_write(32'(1) << (2 * FLOOD_QOS));
  part_set(2, 40, PART_LIMIT_MAX);
  part_queue_class1(NUM_GEN_TRK - 40);
  part_set(2, 4, PART_LIMIT_MAX);
  from = part_limit_at[2];
  part_grant_burst("qos_reserve_lower", from, RAISE_AGENTS * MAX_AGENT_REQ - (NUM_GEN_TRK - 40),
                   RAISE_AGENTS * MAX_AGENT_REQ);
  part_finish("qos_reserve_lower");
endtask

// ---- Reserves at their sum ---------------------------------------------------------------------
// Classes 1 to 3 reserve 52 trackers between them and flood, while four
// class-0 agents, with no reserve, keep two misses each.
localparam int SHARED_AGENTS = 4;

task automatic t_qos_reserve_full();
  int flood;
  int done_before;
  flood         = NUM_AGENTS - SHARED_AGENTS;
  stream_mode   = 1;
  stream_from   = 0;
  active_agents = flood;
  issue_pm      = 1000;
  mem_lat       = 150;
  net_delay_max = 10;
  part_start();
  for (int c = 1; c < NUM_CLS; c++)
    part_agents_qos((c - 1) * flood / 3, flood / 3 + (c == 3 ? flood % 3 : 0), c);
  part_agents_qos(flood, SHARED_AGENTS, 0);
  part_map_write(32'hE4);
  part_set(1, 20, PART_LIMIT_MAX);
  part_set(2, 16, PART_LIMIT_MAX);
  part_set(3, 16, PART_LIMIT_MAX);
  done_before = 0;
  random_on = 1'b1;
  part_feed(flood, SHARED_AGENTS, 2);
  part_held_watch(LP64 ? 8000 : 12000);
  random_on    = 1'b0;
  part_feed_on = 1'b0;
  wait_idle();
  for (int a = flood; a < NUM_AGENTS; a++) done_before += agents[a].done;
  target($sformatf("qos_reserve_full_class0_completions %0d none", done_before), "INFO");
  if (part_retries[0] == 0) fail("no class-0 request was retried, so the shared trackers never ran out");
  if (done_before < 8) fail($sformatf("only %0d class-0 requests completed", done_before));
  part_wait_print("qos_reserve_full", 0);
  part_bound_check("qos_reserve_full", 0, 1'b0, 1'b1);
  part_finish("qos_reserve_full");
endtask

// ---- Registers ----------------------------------------------------------------------------------
task automatic part_refuse(int cls, int reserve, int limit, string what);
  bit refused;
  part_write(cls, reserve, limit, refused);
  if (!refused) fail($sformatf("%s: QOS_PART%0d write of reserve %0d limit %0d accepted", what, cls,
                               reserve, limit));
  part_regs_check($sformatf("after the refused %s", what), 1'b1);
endtask

task automatic t_qos_regs();
  bit [31:0] value;
  bit        err;
  int        held     [NUM_CLS];
  int        sampled;
  int        count;
  int        ro_regs  [$];
  active_agents = 0;
  net_delay_max = 4;
  part_start();

  // Version and reset values
  apb_read('h000, value);
  if (value[15:8] != 8'(PART_VERSION))
    fail($sformatf("HK_ID reads %08h, VERSION %02h expected", value, PART_VERSION));
  part_regs_check("after reset", 1'b1);
  part_held_read(held, sampled);
  foreach (held[c]) if (held[c] != 0) fail($sformatf("QOS_HELD class %0d reads %0d after reset", c, held[c]));

  // Accepted writes read back
  foreach (part_limit[c]) begin
    part_set(c, 0, 1);
    part_regs_check($sformatf("QOS_PART%0d limit 1", c), 1'b1);
    part_set(c, 1, 1);
    part_regs_check($sformatf("QOS_PART%0d reserve 1 limit 1", c), 1'b1);
    part_set(c, 13, PART_LIMIT_MAX);
    part_regs_check($sformatf("QOS_PART%0d reserve 13 limit 56", c), 1'b1);
  end
  // Bits outside the fields are ignored
  apb_write(QOS_PART(0), 32'hFFC0_FFC0 | part_word(3, 9));
  part_reserve[0] = 3;
  part_limit[0]   = 9;
  part_regs_check("QOS_PART0 with bits outside its fields", 1'b1);
  part_map_write(32'hFFFF_FFFF);
  part_regs_check("QOS_MAP all ones", 1'b1);
  part_map_write(32'h5A5A_A5A5);
  part_regs_check("QOS_MAP pattern", 1'b1);
  part_mem_qos_write('hF);
  part_regs_check("QOS_CTRL MEM_QOS F", 1'b1);
  apb_write(QOS_CTRL, 32'hFFFF_FEF6);
  part_mem_qos = 6;
  part_regs_check("QOS_CTRL with bits outside its fields", 1'b1);

  // Refused writes change nothing: limit 0, reserve above limit, limit above
  // 56, reserves summing past 52
  foreach (part_limit[c]) begin
    part_refuse(c, 0, 0, $sformatf("limit 0 of class %0d", c));
    part_refuse(c, 5, 4, $sformatf("reserve 5 over limit 4 of class %0d", c));
    part_refuse(c, 0, PART_LIMIT_MAX + 1, $sformatf("limit 57 of class %0d", c));
    part_refuse(c, 63, 63, $sformatf("limit 63 of class %0d", c));
    part_refuse(c, 2, 1, $sformatf("reserve 2 over limit 1 of class %0d", c));
  end
  part_set(2, 0, PART_LIMIT_MAX);
  part_set(3, 0, PART_LIMIT_MAX);
  part_set(0, 20, PART_LIMIT_MAX);
  part_set(1, 20, PART_LIMIT_MAX);
  part_refuse(2, 13, PART_LIMIT_MAX, "reserves summing to 53");
  part_set(2, 12, PART_LIMIT_MAX);
  part_refuse(3, 1, PART_LIMIT_MAX, "reserves summing to 53 with a fourth class");
  part_refuse(0, 21, 30, "a raised reserve summing to 53");
  part_set(0, 19, 30);
  part_set(3, 1, 1);
  part_regs_check("reserves summing to 52", 1'b1);
  part_refuse(3, 2, 2, "reserves summing to 53 again");

  // Retries of every class, counted and cleared. Eight agents of class 0
  // fill the trackers with misses on a slow memory, then one request of each
  // other class is retried.
  mem_lat = 400;
  foreach (part_limit[c]) part_set(c, 0, PART_LIMIT_MAX);
  part_map_write(32'hE4);
  part_agents_qos(0, NUM_GEN_TRK / MAX_AGENT_REQ + 1, 0);
  for (int c = 1; c < NUM_CLS; c++) part_agents_qos(NUM_GEN_TRK / MAX_AGENT_REQ + c, 1, c);
  for (int a = 0; a <= NUM_GEN_TRK / MAX_AGENT_REQ; a++)
    for (int k = 0; k < MAX_AGENT_REQ; k++) send_cmd(a, OP_READ_SHARED, part_fresh_line(0));
  repeat (150) @(negedge clk);
  for (int c = 1; c < NUM_CLS; c++)
    send_cmd(NUM_GEN_TRK / MAX_AGENT_REQ + c, OP_READ_SHARED, part_fresh_line(c));
  repeat (60) @(negedge clk);
  foreach (part_retries[c])
    if (part_retries[c] == 0) fail($sformatf("no Retry of class %0d", c));
  part_regs_check("with Retries of every class", 1'b1);
  wait_idle();
  part_regs_check("after the retried requests completed", 1'b1);
  qos_ctrl_write(part_mem_qos, 1'b1);
  foreach (part_retries[c]) part_retries[c] = 0;
  part_regs_check("after QOS_CTRL.CLEAR", 1'b1);
  for (int c = 0; c < NUM_CLS; c++) begin
    part_retry_read(c, count);
    if (count != 0) fail($sformatf("QOS_RETRY%0d reads %0d after CLEAR", c, count));
  end

  // Read-only registers refuse writes
  ro_regs = '{QOS_HELD, QOS_RETRY(0), QOS_RETRY(1), QOS_RETRY(2), QOS_RETRY(3)};
  foreach (ro_regs[i]) begin
    apb_write_err(ro_regs[i], 32'hFFFF_FFFF, err);
    if (!err) fail($sformatf("write to read-only 0x%03h completed without PSLVERR", ro_regs[i]));
  end
  part_regs_check("after writes to read-only registers", 1'b1);
  part_finish("qos_regs");
endtask

// ---- I/O operations ------------------------------------------------------------------------------
// Class 1 keeps eight trackers for its agents, whose four agents keep two
// misses each. Sixteen I/O reads of class 1 are held by a stalled R channel
// while class 2 floods, so the reads can hold only shared trackers.
localparam int IO_CLASS_QOS = 1;
localparam int IO_FLOOD_QOS = 2;
localparam int IO_RESERVE = 8;
localparam int IO_PROBES = 4;

task automatic t_qos_io_reserve();
  int flood;
  int reads [$];
  int held_with_io;
  int held  [NUM_CLS];
  flood         = NUM_AGENTS - IO_PROBES;
  stream_mode   = 1;
  stream_from   = 0;
  active_agents = flood;
  issue_pm      = 1000;
  mem_lat       = 150;
  net_delay_max = 10;
  part_start();
  part_agents_qos(0, flood, IO_FLOOD_QOS);
  part_agents_qos(flood, IO_PROBES, IO_CLASS_QOS);
  part_map_write(32'(1) << (2 * IO_CLASS_QOS) | 32'(2) << (2 * IO_FLOOD_QOS));
  part_set(1, IO_RESERVE, PART_LIMIT_MAX);

  // Reads first, with the block idle, so they hold shared trackers at once
  u_io.r_stall = 1'b1;
  for (int i = 0; i < IO_TRK_MAX; i++)
    reads.push_back(u_io.read_line_qos(i, part_fresh_line(IO_CLASS_QOS), IO_CLASS_QOS));
  while (u_io.outstanding_reads() < IO_TRK_MAX) @(negedge clk);
  repeat (40) @(negedge clk);
  part_held_sample(held);
  held_with_io = held[1];
  if (held[1] != IO_TRK_MAX)
    fail($sformatf("QOS_HELD class 1 reads %0d with %0d I/O reads held, expected %0d", held[1],
                   IO_TRK_MAX, IO_TRK_MAX));

  random_on = 1'b1;
  part_feed(flood, IO_PROBES, 2);
  part_held_watch(8000);
  part_feed_on = 1'b0;
  random_on    = 1'b0;
  u_io.r_stall = 1'b0;
  foreach (reads[i]) io_wait(reads[i]);
  wait_idle();
  target($sformatf("qos_io_reserve_held_with_io %0d none", held_with_io), "INFO");
  part_wait_print("qos_io_reserve", 1);
  part_bound_check("qos_io_reserve", 1, 1'b1, 1'b0);
  part_finish("qos_io_reserve");
endtask

// I/O reads, full and partial writes and stashing writes of every class,
// each with a QoS value other than its class
task automatic t_qos_io_classes();
  int     seq   [$];
  int     held  [NUM_CLS];
  int     sampled;
  longint line;
  net_delay_max = 6;
  part_start();
  part_map_write(32'hE4E4_E4E4);
  stash_enable(1'b1);
  for (int c = 0; c < NUM_CLS; c++) begin
    int qos;
    qos = c == 0 ? 4 : c == 1 ? 9 : c == 2 ? 14 : 7;
    if (part_class_of(part_map, qos) != c) fail($sformatf("QoS %0d is not of class %0d", qos, c));

    // Reads held by a stalled R channel show in the class's held count
    u_io.r_stall = 1'b1;
    seq.delete();
    for (int i = 0; i < 3; i++) seq.push_back(u_io.read_line_qos(i, part_fresh_line(qos), qos));
    while (u_io.outstanding_reads() < 3) @(negedge clk);
    repeat (80) @(negedge clk);
    part_held_read(held, sampled);
    foreach (held[k])
      if (held[k] != (k == c ? 3 : 0))
        fail($sformatf("class %0d reads held: QOS_HELD class %0d reads %0d, expected %0d", c, k,
                       held[k], k == c ? 3 : 0));
    u_io.r_stall = 1'b0;
    foreach (seq[i]) io_expect(seq[i], IO_OKAY, $sformatf("class %0d read", c));

    // Writes: full, partial, and full and partial stashing writes
    seq.delete();
    u_io.op_qos = qos_t'(qos);
    seq.push_back(u_io.write_line(4, part_fresh_line(qos)));
    seq.push_back(u_io.write_part(5, part_fresh_line(qos), 8, 8));
    seq.push_back(u_io.write_line_stash(6, part_fresh_line(qos), c + 1));
    seq.push_back(u_io.write_part_stash(7, part_fresh_line(qos), 16, 16, c + 2));
    u_io.op_qos = '0;
    foreach (seq[i]) io_expect(seq[i], IO_OKAY, $sformatf("class %0d write %0d", c, i));

    // An agent miss of the class
    part_agents_qos(8 + c, 1, qos);
    line = part_fresh_line(qos);
    run_cmd(8 + c, OP_READ_SHARED, line);

    // A stashing write releases its tracker a few cycles after its StashAck,
    // which the specification does not fix
    settle(64);
    part_held_read(held, sampled);
    foreach (held[k])
      if (held[k] != 0)
        fail($sformatf("after class %0d: QOS_HELD class %0d reads %0d idle", c, k, held[k]));
  end
  target($sformatf("qos_io_classes_memory_qos_checked %0d none", part_mem_checked), "INFO");
  if (part_mem_checked < 4 * NUM_CLS)
    fail($sformatf("only %0d memory transfers of the watched lines", part_mem_checked));
  part_finish("qos_io_classes");
endtask

// ---- Credited requests ----------------------------------------------------------------------------
// Traffic of every class with its resends checked at the port, then a
// credited request of the wrong class while a grant of another class is
// unspent, and one with no grant at all
task automatic part_fill_class0(int from_agent);
  for (int a = from_agent; a < from_agent + NUM_GEN_TRK / MAX_AGENT_REQ; a++)
    for (int k = 0; k < MAX_AGENT_REQ; k++) send_cmd(a, OP_READ_SHARED, part_fresh_line(0));
endtask

task automatic part_credit_log(int agent, longint line, string what);
  err_head_t r;
  bit        have;
  log_take(EC_PROTO, '0, 2000, r, have);
  if (!have) fail($sformatf("%s: no protocol error record", what));
  if (r.detail != int'(PK_CREDIT) || r.line != line || !r.src_valid || r.src != agent)
    fail($sformatf(
         "%s: record DETAIL %0d ADDR line %0h SRC %0d (valid %0d), expected %0d, %0h and %0d",
         what,
         r.detail,
         r.line,
         r.src,
         r.src_valid,
         PK_CREDIT,
         line,
         agent
         ));
endtask

task automatic t_qos_credit();
  int     wrong;
  int     none;
  int     held    [NUM_CLS];
  int     sampled;
  int     started;
  longint line;
  bit [31:0] count_before;
  bit [31:0] count_after;
  wrong          = NUM_AGENTS - 1;
  none           = NUM_AGENTS - 2;
  stream_mode    = 1;
  stream_from    = 0;
  active_agents  = NUM_AGENTS / 2;
  issue_pm       = 600;
  mem_lat        = 150;
  net_delay_max  = 12;
  part_start();
  for (int a = 0; a < NUM_AGENTS; a++) part_agents_qos(a, 1, a % NUM_CLS);
  part_map_write(32'hE4);
  part_set(1, 6, PART_LIMIT_MAX);
  part_set(3, 2, 30);

  // Resends of every class
  random_on = 1'b1;
  part_held_watch(5000);
  random_on = 1'b0;
  wait_idle();
  foreach (part_credited[c])
    if (part_credited[c] == 0) fail($sformatf("no credited request of class %0d", c));

  // Wrong class: agent wrong's class-2 request is retried behind the
  // trackers filled by class 0, and its grant is spent with class 3
  mem_lat = 500;
  part_set(1, 0, PART_LIMIT_MAX);
  part_set(3, 0, PART_LIMIT_MAX);
  part_agents_qos(0, NUM_GEN_TRK / MAX_AGENT_REQ, 0);
  part_agents_qos(wrong, 1, 2);
  part_fill_class0(0);
  repeat (120) @(negedge clk);
  line = part_fresh_line(2);
  agents[wrong].credit_fault     = CREDIT_FAULT_CLASS;
  agents[wrong].credit_fault_cls = 3;
  part_bad_credit[wrong]         = 1'b1;
  apb_read(R_ERR_COUNT0 + 4 * EC_PROTO, count_before);
  net_extra[OP_CREDIT_GRANT] = 300;
  send_cmd(wrong, OP_READ_SHARED, line);
  started = cycle;
  while (part_unspent[wrong][2] == 0) begin
    @(negedge clk);
    if (cycle - started > 3000) fail("no grant of class 2 for the wrong-class case");
  end
  net_extra[OP_CREDIT_GRANT] = 0;
  repeat (10) @(negedge clk);
  part_held_read(held, sampled);
  if (held[2] != 1)
    fail($sformatf("QOS_HELD class 2 reads %0d with its grant unspent, expected 1", held[2]));
  wait_agent(wrong);
  repeat (10) @(negedge clk);
  part_held_read(held, sampled);
  if (held[2] != 0)
    fail($sformatf("QOS_HELD class 2 reads %0d after the wrong-class request, expected 0", held[2]));
  if (part_err_comps != 1 || part_error_spends[2] != 1)
    fail($sformatf("%0d error Comps and %0d class-2 grants spent by errors, expected 1 and 1",
                   part_err_comps, part_error_spends[2]));
  wait_idle();
  part_credit_log(wrong, line, "wrong-class credited request");

  // No grant at all
  agents[none].credit_fault     = CREDIT_FAULT_NONE;
  agents[none].credit_fault_cls = 1;
  part_bad_credit[none]         = 1'b1;
  line = part_fresh_line(0);
  run_cmd(none, OP_READ_SHARED, line);
  repeat (10) @(negedge clk);
  part_held_read(held, sampled);
  foreach (held[c])
    if (held[c] != 0) fail($sformatf("QOS_HELD class %0d reads %0d after the grantless request", c,
                                     held[c]));
  if (part_err_comps != 2) fail($sformatf("%0d error Comps, expected 2", part_err_comps));
  part_credit_log(none, line, "grantless credited request");
  apb_read(R_ERR_COUNT0 + 4 * EC_PROTO, count_after);
  if (count_after[15:0] != count_before[15:0] + 2)
    fail($sformatf("ERR_COUNT of class PROTO went from %0d to %0d, expected two more",
                   count_before[15:0], count_after[15:0]));
  if (part_stat("credit_errors", -1) != 2 || part_stat("credit_error_spends", -1) != 1)
    fail($sformatf("model counts %0d credit errors and %0d spends, expected 2 and 1",
                   part_stat("credit_errors", -1), part_stat("credit_error_spends", -1)));
  log_faults_end();
  part_finish("qos_credit");
endtask

// ---- Register writes under traffic --------------------------------------------------------------
task automatic t_qos_random_regs();
  hk_tb_rng rng;
  int       held [NUM_CLS];
  int       writes;
  int       refused_count;
  rng = new(seed, 3400);
  pool_large(1024);
  issue_pm      = 250;
  mem_lat       = 80;
  net_delay_max = 20;
  part_start();
  for (int a = 0; a < NUM_AGENTS; a++) begin
    if (a % 4 == 3) agents[a].qos_random = 1'b1;
    else part_agents_qos(a, 1, rng.range(0, NUM_QOS - 1));
  end
  part_map_write(rng.next());
  random_on     = 1'b1;
  writes        = 0;
  refused_count = 0;
  for (int step = 0; step < 60; step++) begin
    int kind;
    repeat (rng.range(80, 400)) @(negedge clk);
    kind = rng.range(0, 99);
    if (kind < 30) begin
      part_map_write(rng.next());
    end else if (kind < 90) begin
      int  c;
      int  limit;
      int  reserve;
      bit  refused;
      c = rng.range(0, NUM_CLS - 1);
      case (rng.range(0, 9))
        0:       limit = 0;
        1:       limit = rng.range(PART_LIMIT_MAX + 1, 63);
        default: limit = rng.range(1, PART_LIMIT_MAX);
      endcase
      reserve = rng.pct(20) ? rng.range(0, 63) : rng.range(0, limit < 24 ? limit : 24);
      part_write(c, reserve, limit, refused);
      if (refused) refused_count++;
    end else begin
      part_mem_qos_write(rng.range(0, NUM_QOS - 1));
    end
    writes++;
    part_held_sample(held);
    if (step % 10 == 9) part_regs_check($sformatf("after step %0d", step), 1'b0);
  end
  random_on = 1'b0;
  target($sformatf("qos_random_regs_writes %0d none", writes), "INFO");
  target($sformatf("qos_random_regs_refused %0d none", refused_count), "INFO");
  if (refused_count == 0) fail("no partition write was refused");
  wait_idle();
  part_regs_check("at the end", 1'b1);
  part_finish("qos_random_regs");
endtask

// ---- Map change ------------------------------------------------------------------------------------
// Two groups of agents with QoS values 3 and 5 flood the trackers, and the
// map swaps their classes while many of their requests are retried. Each
// grant and resend keeps the class of its Retry.
task automatic t_qos_map_change();
  stream_mode   = 1;
  stream_from   = 0;
  issue_pm      = 1000;
  mem_lat       = 300;
  net_delay_max = 10;
  part_start();
  part_agents_qos(0, NUM_AGENTS / 2, 3);
  part_agents_qos(NUM_AGENTS / 2, NUM_AGENTS - NUM_AGENTS / 2, 5);
  part_map_write(32'(1) << 6 | 32'(2) << 10);
  part_set(1, 10, 40);
  part_set(2, 4, PART_LIMIT_MAX);
  random_on = 1'b1;
  part_held_watch(3000);
  part_map_write(32'(2) << 6 | 32'(1) << 10);
  part_map_change_at = cycle - 1;
  part_held_watch(3000);
  random_on = 1'b0;
  wait_idle();
  target($sformatf("qos_map_change_crossings %0d none", part_crossings), "INFO");
  if (part_crossings == 0) fail("no request retried before the map change was resent after it");
  part_finish("qos_map_change");
endtask

// ---- Recalls -----------------------------------------------------------------------------------------
// Two sets are filled with idle lines, and fourteen class-0 misses then land
// in them at once while snoop answers are slow: eight victim recalls take the
// reserved trackers and the next ones may take only shared general trackers.
// Class 1, idle, keeps 40 trackers, and 40 class-1 requests sent while the
// recalls run must all be allocated without a Retry.
localparam int RECALL_RESERVE = 40;
localparam int RECALL_MISSES = 14;
localparam int RECALL_PROBES = RECALL_RESERVE / MAX_AGENT_REQ;
localparam int RECALL_OWNER = RECALL_MISSES + RECALL_PROBES;
localparam int RECALL_ROUNDS = 3;

task automatic t_qos_recall_shared();
  int set  [2];
  int held [NUM_CLS];
  int sampled;
  int general;
  int reserved;
  int probe_retries;
  set           = '{1700, 1701};
  net_delay_max = 4;
  mem_lat       = 30;
  wd_idle       = 4000;
  need("victims");
  part_start();
  part_agents_qos(RECALL_MISSES, RECALL_PROBES, 1);
  part_map_write(32'(1) << 2);
  part_set(1, RECALL_RESERVE, PART_LIMIT_MAX);
  for (int s = 0; s < 2; s++)
    for (int w = 0; w < WAYS; w++)
      run_cmd(RECALL_OWNER + w % 8, OP_READ_SHARED, mk_line(2000 + w, set[s]));
  settle(10);

  general       = 0;
  reserved      = 0;
  probe_retries = 0;
  for (int round = 0; round < RECALL_ROUNDS; round++) begin
    int gen_before;
    int res_before;
    int retries_before;
    gen_before     = part_gen_snoops;
    res_before     = part_res_snoops;
    retries_before = part_retries[1];
    mem_lat                = 600;
    net_extra[OP_SNP_RESP] = 500;
    for (int i = 0; i < RECALL_MISSES; i++)
      send_cmd(i, OP_READ_SHARED, mk_line(3000 + round * 32 + i, set[i%2]));
    repeat (60) @(negedge clk);
    for (int a = RECALL_MISSES; a < RECALL_OWNER; a++)
      for (int k = 0; k < MAX_AGENT_REQ; k++) send_cmd(a, OP_READ_SHARED, part_fresh_line(1));
    repeat (200) @(negedge clk);
    part_held_read(held, sampled);
    if (held[1] != RECALL_RESERVE)
      fail($sformatf("round %0d: QOS_HELD class 1 reads %0d with its %0d requests sent, expected %0d",
                     round, held[1], RECALL_RESERVE, RECALL_RESERVE));
    net_extra[OP_SNP_RESP] = 0;
    mem_lat                = 30;
    wait_idle();
    general += part_gen_snoops - gen_before;
    reserved += part_res_snoops - res_before;
    probe_retries += part_retries[1] - retries_before;
    $display("tb_top: recall round %0d: %0d recall snoops from general trackers, %0d from reserved",
             round, part_gen_snoops - gen_before, part_res_snoops - res_before);
  end
  target($sformatf("qos_recall_shared_general_recall_snoops %0d none", general), "INFO");
  target($sformatf("qos_recall_shared_reserved_recall_snoops %0d none", reserved), "INFO");
  target($sformatf("qos_recall_shared_class1_retries %0d 0", probe_retries), "INFO");
  if (probe_retries != 0)
    fail($sformatf("%0d class-1 requests were retried while class 1 had kept trackers free",
                   probe_retries));
  if (reserved < 8 * RECALL_ROUNDS) fail($sformatf("only %0d recalls on reserved trackers", reserved));
  if (general == 0) fail("no recall took a general tracker");
  part_finish("qos_recall_shared");
endtask

// ---- Deepest queues ----------------------------------------------------------------------------------
// Sixty-four agents in four classes each send eight misses against a slow
// memory, so every grant queue holds all the requests its class could not
// place. The queues can hold a few more than 512 - 56 entries, because an
// agent sends its next request once its data has arrived, while its tracker
// waits for the CompAck.
task automatic t_qos_deep();
  int deepest;
  if (!LP64) fail("qos_deep needs the LP64 build");
  stream_mode   = 1;
  stream_from   = 0;
  issue_pm      = 1000;
  mem_lat       = 1500;
  net_delay_max = 4;
  wd_idle       = 4000;
  part_start();
  for (int a = 0; a < NUM_AGENTS; a++) part_agents_qos(a, 1, a % NUM_CLS);
  part_map_write(32'hE4);
  for (int c = 0; c < NUM_CLS; c++) part_set(c, 4, PART_LIMIT_MAX);
  random_on = 1'b1;
  part_held_watch(8000);
  random_on = 1'b0;
  wait_idle();
  deepest = NUM_AGENTS * MAX_AGENT_REQ - NUM_GEN_TRK;
  for (int c = 0; c < NUM_CLS; c++)
    target($sformatf("qos_deep_queue_peak_class%0d %0d none", c, part_queued_peak[c]), "INFO");
  target($sformatf("qos_deep_queue_peak %0d %0d", part_queued_total_peak, deepest), "INFO");
  if (part_queued_total_peak < deepest)
    fail($sformatf("the grant queues held at most %0d entries, expected at least %0d",
                   part_queued_total_peak, deepest));
  for (int c = 0; c < NUM_CLS; c++) begin
    part_wait_print("qos_deep", c);
    part_bound_check("qos_deep", c, 1'b1, 1'b1);
  end
  part_finish("qos_deep");
endtask

// ---- I/O turn ----------------------------------------------------------------------------------
// Agent 0 owns 80 lines in E, and 72 ReadShared requests of the other agents
// to those lines fill the 56 general trackers and leave 16 grants owed. The
// 56 forwards are parked, so every tracker stays held. An I/O read of an
// idle line then waits, and the forwards are let go one every 60 cycles.
// Forwards of the credited resends are answered at once. With grants owed
// and the read waiting, freed trackers alternate between the grant queue and
// the I/O unit, so at most one CreditGrant may go out between the first
// release and the read's memory read, which follows the second release.
localparam int TURN_OWNER = 0;
localparam int TURN_LINES = 80;
localparam int TURN_REQUESTS = 72;
localparam int TURN_RETRIED = TURN_REQUESTS - NUM_GEN_TRK;
localparam int TURN_IDLE_WAIT = 100;
localparam int TURN_GAP = 60;

bit     turn_watch_on;
longint turn_io_line;
int     turn_forwards;
int     turn_io_ar_at;
int     turn_mem_ar_at;
int     turn_first_release;
int     turn_grants;
int     turn_ends;
int     turn_grants_at_read;
int     turn_ends_at_read;
int     turn_acks          [int];
string  turn_events;

function automatic void turn_event(string what);
  if (turn_first_release >= 0 && turn_mem_ar_at < 0)
    turn_events = $sformatf("%s %s%0d", turn_events, what, cycle);
endfunction

// Transactions end at the port when both the FwdAck and the CompAck of
// their tracker are in
always @(posedge clk) begin
  if (rst_n && model_on && turn_watch_on) begin
    if (lnk_out_valid) begin
      flit_hdr_t h;
      h = flit_hdr_t'(lnk_out_hdr);
      if (h.opcode == OP_SNP_FWD_SHARED) turn_forwards++;
      if (h.opcode == OP_CREDIT_GRANT && turn_first_release >= 0) begin
        turn_event("grant@");
        turn_grants++;
      end
    end
    if (lnk_in_valid) begin
      flit_hdr_t h;
      int        key;
      h   = flit_hdr_t'(lnk_in_hdr);
      key = int'(h.htid);
      if (h.opcode == OP_FWD_ACK || h.opcode == OP_COMP_ACK ||
          (h.opcode == OP_FWD_ACK_DATA && h.beat == 1'b1)) begin
        turn_acks[key] = turn_acks.exists(key) ? turn_acks[key] + 1 : 1;
        if (turn_acks[key] == 2) begin
          turn_acks.delete(key);
          if (turn_first_release >= 0) begin
            turn_event("end@");
            turn_ends++;
          end
        end
      end
    end
    if (io_arvalid && io_arready && longint'(io_araddr >> 6) == turn_io_line) turn_io_ar_at = cycle;
    if (mem_arvalid && longint'(mem_araddr >> 6) == turn_io_line && turn_mem_ar_at < 0) begin
      turn_mem_ar_at      = cycle;
      turn_grants_at_read = turn_grants;
      turn_ends_at_read   = turn_ends;
    end
  end
end

task automatic t_qos_io_turn();
  longint lines   [TURN_LINES];
  int     read;
  int     released;
  int     started;
  int     parked_count;
  net_delay_min = 0;
  net_delay_max = 4;
  mem_lat       = 40;
  need("readshared_forward");
  need("retries");
  part_start();
  turn_io_line = mk_line(700, 5);
  foreach (lines[i]) lines[i] = mk_line(600, (i * 23 + 100) % NUM_SETS);

  // Owner in E on every line
  foreach (lines[i]) send_cmd(TURN_OWNER, OP_READ_SHARED, lines[i]);
  wait_agent(TURN_OWNER);
  foreach (lines[i])
    if (agents[TURN_OWNER].state_of(lines[i]) != ST_E)
      fail($sformatf("owner holds line %0h in %s, expected E", lines[i],
                     agents[TURN_OWNER].state_of(lines[i]).name()));
  settle(20);

  // Every general tracker waits for a parked forward
  turn_forwards       = 0;
  turn_first_release  = -1;
  turn_grants         = 0;
  turn_ends           = 0;
  turn_io_ar_at       = -1;
  turn_mem_ar_at      = -1;
  turn_grants_at_read = -1;
  turn_ends_at_read   = -1;
  turn_acks.delete();
  turn_events   = "";
  turn_watch_on = 1'b1;
  net_extra[OP_SNP_FWD_SHARED] = MAX_DELAY;
  for (int i = 0; i < TURN_REQUESTS; i++)
    send_cmd(1 + i % (NUM_AGENTS - 1), OP_READ_SHARED, lines[i]);
  started = cycle;
  while (turn_forwards < NUM_GEN_TRK || part_retries[0] < TURN_RETRIED) begin
    @(negedge clk);
    if (cycle - started > 2000)
      fail($sformatf("%0d forwards and %0d Retries after 2,000 cycles, expected %0d and %0d",
                     turn_forwards, part_retries[0], NUM_GEN_TRK, TURN_RETRIED));
  end
  repeat (40) @(negedge clk);
  parked_count = park_flits(OP_SNP_FWD_SHARED, HOME);
  net_extra[OP_SNP_FWD_SHARED] = 0;
  if (parked_count != NUM_GEN_TRK || turn_forwards != NUM_GEN_TRK ||
      part_retries[0] != TURN_RETRIED || part_grants[0] != 0)
    fail($sformatf(
         "%0d forwards parked of %0d sent, %0d Retries and %0d grants, expected %0d, %0d and 0",
         parked_count,
         turn_forwards,
         part_retries[0],
         part_grants[0],
         NUM_GEN_TRK,
         TURN_RETRIED
         ));

  // The I/O read waits with no tracker free
  read = u_io.read_line(0, turn_io_line);
  started = cycle;
  while (turn_io_ar_at < 0) begin
    @(negedge clk);
    if (cycle - started > 200) fail("the I/O read was not accepted on AR in 200 cycles");
  end
  repeat (TURN_IDLE_WAIT) @(negedge clk);
  if (turn_mem_ar_at >= 0)
    fail($sformatf("the I/O read issued its memory read in cycle %0d with no tracker free",
                   turn_mem_ar_at));

  // One forward answered every 60 cycles until the read's memory read
  released = 0;
  while (turn_mem_ar_at < 0 && parked.size() > 0) begin
    if (turn_first_release < 0) turn_first_release = cycle;
    turn_event("release@");
    unpark_line(longint'(addr_line(parked[0].hdr.addr)));
    released++;
    repeat (TURN_GAP) @(negedge clk);
  end
  if (turn_mem_ar_at < 0) begin
    started = cycle;
    while (turn_mem_ar_at < 0) begin
      @(negedge clk);
      if (cycle - started > 2000)
        fail($sformatf("no memory read of the I/O read after all %0d forwards were answered",
                       released));
    end
  end
  unpark_all();
  io_expect(read, IO_OKAY, "I/O read behind the owed grants");
  wait_idle();
  turn_watch_on = 1'b0;

  target($sformatf("qos_io_turn_grants_before_io_read %0d 1", turn_grants_at_read), "INFO");
  target($sformatf("qos_io_turn_ends_before_io_read %0d 2", turn_ends_at_read), "INFO");
  target($sformatf("qos_io_turn_io_read_after_first_release %0d none",
                   turn_mem_ar_at - turn_first_release), "INFO");
  $display("tb_top: qos_io_turn: first release in cycle %0d, I/O memory read in cycle %0d, %0d%s%0d%s",
           turn_first_release, turn_mem_ar_at, turn_grants_at_read,
           " CreditGrants and ", turn_ends_at_read, " transaction ends between them");
  $display("tb_top: qos_io_turn: events up to the memory read:%s", turn_events);
  if (turn_grants_at_read > 1)
    fail($sformatf(
         "%0d CreditGrants went out between the first release and the I/O read's memory read, expected at most 1",
         turn_grants_at_read));
  if (turn_ends_at_read > 2)
    fail($sformatf(
         "%0d transactions ended before the I/O read's memory read, expected it after the second",
         turn_ends_at_read));
  part_finish("qos_io_turn");
endtask

// ---- Dispatch -------------------------------------------------------------------------------
task automatic run_test_qos(string name, output bit found);
  found = 1'b1;
  case (name)
    "qos_flood":         t_qos_flood();
    "qos_limit":         t_qos_limit();
    "qos_limit_raise":   t_qos_limit_raise();
    "qos_reserve_lower": t_qos_reserve_lower();
    "qos_reserve_full":  t_qos_reserve_full();
    "qos_regs":          t_qos_regs();
    "qos_io_reserve":    t_qos_io_reserve();
    "qos_io_classes":    t_qos_io_classes();
    "qos_credit":        t_qos_credit();
    "qos_random_regs":   t_qos_random_regs();
    "qos_map_change":    t_qos_map_change();
    "qos_recall_shared": t_qos_recall_shared();
    "qos_deep":          t_qos_deep();
    "qos_io_turn":       t_qos_io_turn();
    default:             found = 1'b0;
  endcase
endtask
