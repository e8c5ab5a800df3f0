// ============================================================================
// hk_tb_tests_recall.svh  Recall queue bound and victim storm tests
// ============================================================================

import hk_tb_regs_pkg::*;

// ---- Lifetimes from the ports ----------------------------------------------------------------
// The recall queue bound is counted in rounds of A + L + 40 cycles, with L the
// longest life of a recall tracker and A the longest time a transaction
// spends at the head of its line, less the cycles in which its own ticket
// waits. Neither is visible at the ports, so both are taken from above out of
// the port traffic, the commits and the ticket monitor, and the verdict is
// made against the largest values the run showed.
//
// A: a request's time at the head starts no earlier than its acceptance and
// than the last message of the transaction before it on its line, because
// one line serves one transaction at a time and a transaction is released
// only after its last message. It ends at its last message (CompAck, Comp,
// CompDBID, CompData, FwdAck or WriteData), or, when it writes memory, at the
// memory write of its line or the next commit on the line. The waits of the
// ticket of its tracker (the htid of its messages) within that time are taken
// off.
//
// L: a recall starts no earlier than one pass and the commit lag before the
// commit that moves its entry, and than the last message of the transaction
// before it on the line. It ends at its last snoop answer, or at the memory
// write of its dirty data or the next commit on the line.
//
// RELEASE_SLACK is taken as the cycles from a tracker's last message to its
// release. Atomics are left out of the traffic of these tests, because an
// Atomic's memory write cannot be told at the ports from an older write to
// its line still leaving the write buffer.
localparam int RECALL_PASS = 24;
localparam int ROUND_PASS = 40;
localparam int COMMIT_LAG = 2;
localparam int RELEASE_SLACK = 4;
localparam int RECALL_KEY = -1;

bit     life_on;
int     life_started;
int     life_commits;
int     recall_life;
int     head_life;
int     head_all;
longint recall_life_line;
longint head_life_line;
int     recall_life_end;
int     head_life_end;
int     victims_seen;
int     req_start        [int];
longint req_line         [int];
int     req_from         [int];
int     req_htid         [int];
int     htid_req         [int];
int     line_end         [longint];
int     line_end_key     [longint];
int     recall_from      [longint];
int     recall_snoops    [longint];
int     recall_beats     [longint];
bit     recall_dirty     [longint];
int     post_recall      [longint];
int     post_request     [longint];
int     post_request_net [longint];

function automatic void life_clear();
  commit_log.delete();
  accept_log.delete();
  life_commits = 0;
  recall_life  = 0;
  head_life    = 0;
  head_all     = 0;
  victims_seen = 0;
  req_start.delete();
  req_line.delete();
  req_from.delete();
  req_htid.delete();
  htid_req.delete();
  line_end.delete();
  line_end_key.delete();
  recall_from.delete();
  recall_snoops.delete();
  recall_beats.delete();
  recall_dirty.delete();
  post_recall.delete();
  post_request.delete();
  post_request_net.delete();
endfunction

function automatic void note_recall(longint line, int life);
  if (life + RELEASE_SLACK <= recall_life) return;
  recall_life      = life + RELEASE_SLACK;
  recall_life_line = line;
  recall_life_end  = cycle;
endfunction

// head_all keeps the time with the own ticket waits, for the report only
function automatic void note_head(longint line, int life, int own_wait);
  if (life + RELEASE_SLACK > head_all) head_all = life + RELEASE_SLACK;
  if (life - own_wait + RELEASE_SLACK <= head_life) return;
  head_life      = life - own_wait + RELEASE_SLACK;
  head_life_line = line;
  head_life_end  = cycle;
endfunction

// Cycles of the ticket's waits that fall between the two cycles
function automatic int ticket_overlap(int ticket, int from, int to);
  int total;
  total = 0;
  if (ticket < 0 || ticket >= NUM_GEN_TRK) return 0;
  for (int k = ticket_wait_list[ticket].size() - 1; k >= 0; k--) begin
    tb_ticket_wait_t w;
    int              lo;
    int              hi;
    w  = ticket_waits[ticket_wait_list[ticket][k]];
    hi = w.finish >= 0 ? w.finish : cycle;
    if (hi < from) break;
    lo = w.start > from ? w.start : from;
    if (hi > to) hi = to;
    if (hi > lo) total += hi - lo;
  end
  return total;
endfunction

// The earliest cycle a transaction on the line can have reached the head
function automatic int head_from(longint line, int key, int from);
  if (line_end.exists(line) && line_end_key[line] != key && line_end[line] > from)
    return line_end[line];
  return from;
endfunction

function automatic void line_message(longint line, int key, int at);
  line_end[line]     = at;
  line_end_key[line] = key;
endfunction

function automatic void request_message(int key, int at, int htid);
  longint line;
  if (!req_start.exists(key)) return;
  line = req_line[key];
  if (!req_from.exists(key)) req_from[key] = head_from(line, key, req_start[key]);
  req_htid[key] = htid;
  note_head(line, at - req_from[key], ticket_overlap(htid, req_from[key], at));
  line_message(line, key, at);
endfunction

// A new commit on a line ends any memory write still awaited for it, because
// the write buffer may have replaced that write
function automatic void line_commit(longint line, int state, int at);
  if (post_recall.exists(line)) begin
    note_recall(line, at - post_recall[line]);
    post_recall.delete(line);
  end
  if (post_request.exists(line)) begin
    note_head(line, at - post_request[line], post_request_net[line] - post_request[line]);
    post_request.delete(line);
  end
  if (recall_from.exists(line) && recall_snoops[line] == 0) recall_from.delete(line);
  if (state == int'(DIR_I)) begin
    recall_from[line]   = head_from(line, RECALL_KEY, at - RECALL_PASS - COMMIT_LAG);
    recall_snoops[line] = 0;
    recall_beats[line]  = 0;
    recall_dirty[line]  = 1'b0;
  end
endfunction

function automatic void recall_answer(longint line, bit data);
  if (!recall_from.exists(line) || recall_snoops[line] == 0) return;
  if (data) begin
    recall_dirty[line] = 1'b1;
    recall_beats[line]++;
    if (recall_beats[line] % 2 != 0) return;
  end
  recall_snoops[line]--;
  line_message(line, RECALL_KEY, cycle);
  if (recall_snoops[line] != 0) return;
  if (recall_dirty[line]) post_recall[line] = recall_from[line];
  else note_recall(line, cycle - recall_from[line]);
  recall_from.delete(line);
endfunction

function automatic void request_write(int key);
  if (!req_from.exists(key)) return;
  post_request[req_line[key]]     = req_from[key];
  post_request_net[req_line[key]] = req_from[key]
      + ticket_overlap(req_htid[key], req_from[key], cycle);
endfunction

always @(posedge clk) begin
  if (rst_n && life_on) begin
    flit_hdr_t h;
    longint    line;
    int        key;

    // Commits, with the victim that leaves in the same write
    while (life_commits < commit_log.size()) begin
      tb_commit_t c;
      c = commit_log[life_commits];
      life_commits++;
      if (c.victim) begin
        victims_seen++;
        line_commit(c.victim_line, int'(DIR_I), c.cycle);
      end
      line_commit(c.line, c.state, c.cycle);
    end

    // Home to agents
    if (lnk_out_valid) begin
      h    = flit_hdr_t'(lnk_out_hdr);
      line = longint'(addr_line(h.addr));
      key  = int'(h.dst) * 256 + int'(h.txn);
      case (h.opcode)
        OP_SNP_INV: if (recall_from.exists(line)) recall_snoops[line]++;
        OP_SNP_FWD_SHARED, OP_SNP_FWD_UNIQUE:
        htid_req[int'(h.htid)] = int'(h.fwd_id) * 256 + int'(h.fwd_txn);
        OP_RETRY: begin
          req_start.delete(key);
          req_from.delete(key);
        end
        OP_COMP, OP_COMP_DBID, OP_COMP_DATA, OP_ATOMIC_RESULT:
        request_message(key, cycle, int'(h.htid));
        default: ;
      endcase
    end

    // Agents to home
    if (lnk_in_valid) begin
      h    = flit_hdr_t'(lnk_in_hdr);
      line = longint'(addr_line(h.addr));
      key  = int'(h.src) * 256 + int'(h.txn);
      if (lnk_in_ch == CH_REQ) begin
        req_start[key] = cycle;
        req_line[key]  = line;
        req_from.delete(key);
      end
      case (h.opcode)
        OP_SNP_RESP: recall_answer(line, 1'b0);
        OP_SNP_RESP_DATA: recall_answer(line, 1'b1);
        OP_COMP_ACK: request_message(key, cycle, int'(h.htid));
        OP_WRITE_DATA: begin
          request_message(key, cycle, int'(h.htid));
          if (h.state == ST_M) request_write(key);
        end
        OP_FWD_ACK, OP_FWD_ACK_DATA:
        if (htid_req.exists(int'(h.htid))) begin
          key = htid_req[int'(h.htid)];
          request_message(key, cycle, int'(h.htid));
          if (h.opcode == OP_FWD_ACK_DATA) request_write(key);
        end
        default: ;
      endcase
    end

    // A dirty line is in the write buffer by the time its write is issued
    if (mem_awvalid && mem_awready) begin
      line = longint'(addr_line(mem_awaddr));
      if (post_recall.exists(line)) begin
        note_recall(line, cycle - post_recall[line]);
        post_recall.delete(line);
      end
      if (post_request.exists(line)) begin
        note_head(line, cycle - post_request[line], post_request_net[line] - post_request[line]);
        post_request.delete(line);
      end
    end
  end
end

task automatic life_start();
  life_clear();
  life_started = cycle;
  log_on = 1'b1;
  life_on = 1'b1;
endtask

// Dirty data may still sit in the write buffer after the agents are idle
task automatic life_stop();
  for (int k = 0; k < 2000 && post_recall.size() + post_request.size() != 0; k++) @(negedge clk);
  life_on = 1'b0;
  log_on  = 1'b0;
  $display("tb_top: recall queue round from the traffic: A %0d, L %0d, round %0d cycles",
           head_life, recall_life, ticket_round());
  $display("tb_top: A would be %0d with the own ticket waits", head_all);
  $display("tb_top: A from line %0h set %0d at cycle %0d, L from line %0h set %0d at cycle %0d",
           head_life_line, head_life_line >> SLICE_W & (NUM_SETS - 1), head_life_end,
           recall_life_line, recall_life_line >> SLICE_W & (NUM_SETS - 1), recall_life_end);
  if (post_recall.size() != 0 || post_request.size() != 0)
    fail($sformatf(
         "%0d recall and %0d request memory writes never seen",
         post_recall.size(),
         post_request.size()
         ));
endtask

// ---- Recall queue bound -------------------------------------------------------------------------
// A ticket in position k is given a recall tracker within k / 8 rounded up
// rounds of A + L + 40 cycles from the start of its wait, and a wait given up
// because the ticket ended or its operation stopped being able to proceed
// must not have outlasted that bound either. A tracker given to the walk is
// used within one walk pass of 40 cycles, and one given to a miss before the
// miss leaves the head of its line, so within A. Each pulse of the monitor
// comes in the cycle after the decision that made it, hence the one cycle
// added.
function automatic int ticket_round();
  return head_life + recall_life + ROUND_PASS;
endfunction

function automatic int ticket_bound(int position, int round);
  return (position + NUM_RECALL_TRK - 1) / NUM_RECALL_TRK * round;
endfunction

function automatic string wait_kind(int kind);
  case (kind)
    TICKET_WAIT_TAKE: return "take";
    TICKET_WAIT_PASS: return "pass-on";
    default:          return "wake-up";
  endcase
endfunction

function automatic void report_case(string msg);
  $display("tb_top: CASE %s seed %0d: %s", test_name, seed, msg);
endfunction

// Checks every wait that started from the given cycle on, or only the
// walk's, and prints the worst wait that ended with a gift
task automatic ticket_verdict(string name, int from, bit walk_only);
  int round;
  int checked;
  int given_up;
  int late;
  int slow_use;
  int worst;
  int worst_bound;
  int worst_index;
  int least_slack;
  int from_refusal;
  int use_worst;
  int length;
  int bound;
  int finish;
  string kind;
  int slack_wait;
  int slack_position;
  int slack_bound;
  round        = ticket_round();
  checked      = 0;
  given_up     = 0;
  late         = 0;
  slow_use     = 0;
  worst        = -1;
  worst_bound  = 0;
  worst_index  = -1;
  least_slack  = 1 << 30;
  from_refusal = 0;
  use_worst    = 0;
  foreach (ticket_waits[i]) begin
    tb_ticket_wait_t w;
    int              limit;
    w = ticket_waits[i];
    if (w.start < from) continue;
    if (walk_only && w.ticket != NUM_GEN_TRK) continue;
    finish = w.finish >= 0 ? w.finish : cycle;
    length = finish - w.start;
    bound  = ticket_bound(w.position, round);
    if (bound - length < least_slack) begin
      least_slack    = bound - length;
      slack_wait     = length;
      slack_position = w.position;
      slack_bound    = bound;
    end
    if (w.gift) begin
      checked++;
      if (length > worst) begin
        worst       = length;
        worst_bound = bound;
        worst_index = i;
      end
      if (finish - w.taken > from_refusal) from_refusal = finish - w.taken;
    end else begin
      given_up++;
    end
    if (length > bound) begin
      late++;
      kind = wait_kind(w.kind);
      report_case($sformatf(
                  "cycle %0d, ticket %0d, %s wait from %0d in position %0d, bound %0d, %s %0d",
                  w.start + bound,
                  w.ticket,
                  kind,
                  w.start,
                  w.position,
                  bound,
                  w.gift ? "given a tracker after" : "no tracker after",
                  length
                  ));
    end

    // Use of the tracker given
    if (!w.gift) continue;
    limit = w.ticket == NUM_GEN_TRK ? ROUND_PASS + 1 : head_life + 1;
    if (w.used < 0) begin
      slow_use++;
      report_case($sformatf("ticket %0d never used the tracker given at %0d", w.ticket, finish));
    end else begin
      if (w.used - finish > use_worst) use_worst = w.used - finish;
      if (w.used - finish > limit) begin
        slow_use++;
        report_case($sformatf(
                    "ticket %0d used the tracker given at %0d after %0d cycles, limit %0d",
                    w.ticket,
                    finish,
                    w.used - finish,
                    limit
                    ));
      end
    end
  end

  $display("tb_top: tickets %0d taken, %0d trackers given, %0d passed on, %0d stops, %s %0d",
           ticket_takes, ticket_gives, ticket_passes, ticket_stops, "longest queue",
           ticket_longest_queue);
  if (worst_index >= 0) begin
    kind = wait_kind(ticket_waits[worst_index].kind);
    $display("tb_top: %0d waits given a tracker, worst %0d cycles (ticket %0d, %s wait, %s %0d)",
             checked, worst, ticket_waits[worst_index].ticket, kind, "position",
             ticket_waits[worst_index].position);
  end
  $display("tb_top: %0d waits given up, %0d late", given_up, late);
  $display("tb_top: least slack %0d cycles, a wait of %0d in position %0d against %0d",
           least_slack, slack_wait, slack_position, slack_bound);
  $display("tb_top: worst from a first refusal to a tracker %0d cycles, worst use %0d cycles",
           from_refusal, use_worst);
  target($sformatf("%s %0d %0d", name, worst, worst_bound), verdict(late == 0 && checked > 0));
  if (checked == 0) fail("no ticket was given a recall tracker");
  if (late != 0) fail($sformatf("%0d ticket waits past the recall queue bound", late));
  if (slow_use != 0) fail($sformatf("%0d trackers given to tickets were used late", slow_use));
endtask

// ---- Victim storm ------------------------------------------------------------------------------
// Eight agents keep the general trackers full and credit grants owed while
// the pool is set, and twelve stream fresh misses into three full sets, which
// keeps the recall trackers busy with victims. A sweep runs through it all.
//
// Each round works on a hot set that the sweep has already left, so that no
// walk recall queues behind its held lines. With the traffic stopped, twelve
// agents fill the set and twelve ReadUniques then hold every way, each
// victimizing one of the fill lines. The CompAcks of the holders and the
// answers to the victim SnpInvs are parked, so the victim recalls keep their
// recall trackers, every reserved one among them. Eleven misses then claim
// eleven ways, and their recall trackers can only be general ones. Four more
// ReadShareds, to victim lines whose recalls hold general trackers, are
// linked behind those recalls, so they look up only when the test lets them.
// The overload then starts, and while the port shows credit grants owed the
// four recalls end one at a time. Each of the four misses then finds one
// usable way unclaimed and no recall tracker it may take, so it is refused
// and takes a ticket. When the other victim recalls end, the first of them
// given a tracker claims the last way and the others find every usable way
// held and claimed, which parks them while the holders still wait.
localparam int STORM_OVERLOAD = 8;
localparam int STORM_STREAM = 12;
localparam int STORM_HOLDER = STORM_OVERLOAD + STORM_STREAM;
localparam int STORM_ROUNDS = 3;
localparam int STORM_PARK = 2500;
localparam int STORM_TAIL = 6000;
localparam int STORM_CLAIMS = WAYS - 1;
localparam int STORM_LATE_MISSES = 4;
localparam int STORM_LATE_AGENT = STORM_OVERLOAD + 4;
localparam int STORM_TAG = 1 << 20;
localparam int STORM_SETUP_LIMIT = 6000;
localparam int STORM_WALK_LEAD = 48;
localparam int STORM_LOOKUP_GAP = 150;
localparam int STORM_EXTRA_LIMIT = 8;
localparam int STORM_OWED_MARGIN = 8;
localparam int STORM_CLAIM_GAP = 40;

int storm_sets[3] = '{1201, 1302, 1403};
bit storm_used[int];
bit storm_retried[longint];
bit storm_stall_set[int];
int storm_stall_htid[longint];
int storm_owed;

function automatic int line_set(longint line);
  return int'(line >> SLICE_W) & (NUM_SETS - 1);
endfunction

// Retries of the round's own requests, grants owed as the port shows them,
// and the tracker that snoops each stalled line. General trackers are 0 to
// 55, like their tickets.
always @(posedge clk) begin
  if (!rst_n) storm_owed = 0;
  if (rst_n && life_on && lnk_out_valid) begin
    flit_hdr_t h;
    longint    line;
    h    = flit_hdr_t'(lnk_out_hdr);
    line = longint'(addr_line(h.addr));
    if (h.opcode == OP_RETRY) begin
      storm_retried[line] = 1'b1;
      storm_owed++;
    end
    if (h.opcode == OP_CREDIT_GRANT) storm_owed--;
    if (h.opcode == OP_SNP_INV && storm_stall_set.exists(line_set(line)))
      storm_stall_htid[line] = int'(h.htid);
  end
end

function automatic int stalled_reserved();
  bit trackers[int];
  foreach (storm_stall_htid[line])
  if (storm_stall_htid[line] >= NUM_GEN_TRK) trackers[storm_stall_htid[line]] = 1'b1;
  return trackers.num();
endfunction

function automatic void unpark_set(int set);
  for (int k = parked.size() - 1; k >= 0; k--) begin
    if (line_set(longint'(addr_line(parked[k].hdr.addr))) == set) begin
      net.wheel[cycle%WHEEL].push_back(parked[k]);
      net.in_flight++;
      parked.delete(k);
    end
  end
endfunction

// Answers to snoops on lines of the set, taken out of the network
function automatic int park_answers(int set, ref bit lines[longint]);
  int found;
  found = 0;
  for (int slot = 0; slot < WHEEL; slot++) begin
    for (int k = net.wheel[slot].size() - 1; k >= 0; k--) begin
      tb_flit_t f;
      longint   line;
      f    = net.wheel[slot][k];
      line = longint'(addr_line(f.hdr.addr));
      if (f.hdr.opcode != OP_SNP_RESP && f.hdr.opcode != OP_SNP_RESP_DATA) continue;
      if (line_set(line) != set) continue;
      parked.push_back(f);
      net.wheel[slot].delete(k);
      net.in_flight--;
      if (!lines.exists(line)) found++;
      lines[line] = 1'b1;
    end
  end
  return found;
endfunction

// The highest set behind the sweep that no pool line, cold set or earlier
// round uses
task automatic storm_pick_set(output int set);
  bit        pool_set [int];
  bit [31:0] progress;
  int        waited;
  for (int i = 0; i < 1024; i++) pool_set[(i*37)%NUM_SETS] = 1'b1;
  foreach (storm_sets[i]) pool_set[storm_sets[i]] = 1'b1;
  waited = 0;
  set    = -1;
  while (set < 0) begin
    apb_read(R_WALK_PROGRESS, progress);
    for (int s = int'(progress[10:0]) - STORM_WALK_LEAD; s > 0 && set < 0; s--)
    if (!pool_set.exists(s) && !storm_used.exists(s)) set = s;
    if (set >= 0) break;
    repeat (100) @(negedge clk);
    waited += 100;
    if (waited > 20000) fail($sformatf("the sweep reached set %0d only", progress[10:0]));
  end
  storm_used[set] = 1'b1;
endtask

task automatic storm_wait_agents(int round, int first, int count, string what);
  int waited;
  waited = 0;
  for (int i = first; i < first + count; i++) begin
    while (!agents[i].idle()) begin
      @(negedge clk);
      if (++waited > STORM_SETUP_LIMIT)
        fail($sformatf("round %0d: agent %0d still busy with the %s", round, i, what));
    end
  end
endtask

task automatic storm_round(int round);
  longint fill   [WAYS];
  longint held   [WAYS];
  longint late   [STORM_LATE_MISSES];
  bit     parked_ack [WAYS];
  bit     stalled[longint];
  int     hot_set;
  int     acks;
  int     waited;
  int     tag;
  int     stops;
  int     takes;
  int     linked;
  int     extra_set;
  int     extras;
  int     reserved;
  int     general;
  int     owed_lookups;
  int     claim_takes;
  bit     extra_stalled[longint];
  tag   = STORM_TAG + round * 64;
  stops = ticket_stops;
  storm_stall_set.delete();
  storm_stall_htid.delete();

  // Traffic stopped and drained
  random_on = 1'b0;
  pool.delete();
  agent_max_out = 1;
  storm_wait_agents(round, 0, STORM_HOLDER + WAYS, "traffic before the round");
  repeat (200) @(negedge clk);
  storm_pick_set(hot_set);
  storm_stall_set[hot_set] = 1'b1;

  // Fill lines in every way
  foreach (fill[i]) begin
    fill[i] = mk_line(tag + i, hot_set);
    send_cmd(i, OP_READ_SHARED, fill[i]);
  end
  storm_wait_agents(round, 0, WAYS, "fill lines");

  // Holders over every way, with their CompAcks and the victim answers parked
  foreach (held[i]) begin
    held[i]       = mk_line(tag + WAYS + i, hot_set);
    parked_ack[i] = 1'b0;
    send_cmd(STORM_HOLDER + i, OP_READ_UNIQUE, held[i]);
  end
  acks   = 0;
  waited = 0;
  while (acks < WAYS || stalled.num() < WAYS) begin
    @(negedge clk);
    void'(park_answers(hot_set, stalled));
    foreach (held[i]) begin
      if (parked_ack[i] || park_flits(OP_COMP_ACK, STORM_HOLDER + i) == 0) continue;
      parked_ack[i] = 1'b1;
      acks++;
    end
    if (++waited > STORM_SETUP_LIMIT)
      fail($sformatf(
           "round %0d: %0d CompAcks and %0d victim answers parked", round, acks, stalled.num()));
  end
  foreach (fill[i])
  if (!stalled.exists(fill[i]))
    fail($sformatf("round %0d: fill line %0h was not the victim of a holder", round, fill[i]));

  // A holder's victim recall takes a general tracker when a walk recall has
  // a reserved one, so more victims are stalled in a second set until every
  // reserved tracker is seen stalled
  extra_set = -1;
  extras    = 0;
  if (stalled_reserved() < NUM_RECALL_TRK) begin
    storm_pick_set(extra_set);
    storm_stall_set[extra_set] = 1'b1;
    foreach (fill[i]) send_cmd(i, OP_READ_SHARED, mk_line(tag + 40 + i, extra_set));
    storm_wait_agents(round, 0, WAYS, "fill lines of the second set");
    while (stalled_reserved() < NUM_RECALL_TRK && extras < STORM_EXTRA_LIMIT) begin
      send_cmd(extras % WAYS, OP_READ_SHARED, mk_line(tag + 52 + extras, extra_set));
      extras++;
      waited = 0;
      while (extra_stalled.num() < extras) begin
        @(negedge clk);
        void'(park_answers(extra_set, extra_stalled));
        if (++waited > STORM_SETUP_LIMIT)
          fail($sformatf("round %0d: victim %0d of the second set never snooped", round, extras));
      end
    end
  end
  reserved = stalled_reserved();

  // Eleven claims, then four requests waiting behind victim recalls. The
  // claims are spaced because a pass without a ticket is refused in the
  // cycle after a request and a recall were allocated together, and a claim
  // that takes a ticket here would hold a reserved tracker in its claim.
  takes = ticket_takes;
  for (int k = 0; k < STORM_CLAIMS; k++) begin
    send_cmd(STORM_HOLDER + k, OP_READ_SHARED, mk_line(tag + 2 * WAYS + k, hot_set));
    repeat (STORM_CLAIM_GAP) @(negedge clk);
  end
  repeat (200) @(negedge clk);
  claim_takes = ticket_takes - takes;
  // The late requests wait behind recalls on general trackers, so that the
  // tracker freed at each lookup goes to the grant queue and never to the
  // request
  general = 0;
  foreach (fill[i])
  if (general < STORM_LATE_MISSES && storm_stall_htid.exists(fill[i]) &&
        storm_stall_htid[fill[i]] < NUM_GEN_TRK) begin
    late[general] = fill[i];
    general++;
  end
  if (general < STORM_LATE_MISSES)
    fail($sformatf("round %0d: only %0d victim recalls on general trackers", round, general));
  foreach (late[k]) begin
    storm_retried.delete(late[k]);
    send_cmd(STORM_LATE_AGENT + k, OP_READ_SHARED, late[k]);
  end
  repeat (200) @(negedge clk);
  linked = 0;
  foreach (late[k])
  if (accepted_at(STORM_LATE_AGENT + k, OP_READ_SHARED, late[k], 0) >= 0 &&
        !storm_retried.exists(late[k]))
    linked++;

  // Overload, then the four lookups one at a time and the other recalls
  agent_max_out = MAX_AGENT_REQ;
  pool_large(1024);
  random_on = 1'b1;
  repeat (600) @(negedge clk);
  takes = ticket_takes;
  owed_lookups = 0;
  foreach (late[k]) begin
    waited = 0;
    while (storm_owed < STORM_OWED_MARGIN && waited < STORM_SETUP_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (storm_owed >= STORM_OWED_MARGIN) owed_lookups++;
    unpark_line(late[k]);
    repeat (STORM_LOOKUP_GAP) @(negedge clk);
  end
  foreach (fill[i]) unpark_line(fill[i]);
  if (extra_set >= 0) unpark_set(extra_set);
  repeat (STORM_PARK) @(negedge clk);
  unpark_all();
  repeat (500) @(negedge clk);
  $display("tb_top: victim_storm round %0d on set %0d: %0d reserved trackers stalled, %0d %s, %0d %s",
           round, hot_set, reserved, extras, "victims stalled in a second set", claim_takes,
           "tickets taken by the claims");
  $display("tb_top: victim_storm round %0d: %0d of %0d late requests %s, %0d %s, %0d %s, %0d %s",
           round, linked, STORM_LATE_MISSES, "linked before the overload", owed_lookups,
           "looked up with grants owed",
           ticket_takes - takes, "tickets taken after the lookups began", ticket_stops - stops,
           "stops of ticket holders");
endtask

task automatic t_victim_storm();
  bit [31:0] status;
  int        started;
  int        sweep_victims;
  net_delay_min   = 2;
  net_delay_max   = 12;
  weight[CORE_AT] = 0;
  need("victims");
  start();

  cold_sets.delete();
  foreach (storm_sets[i]) cold_sets.push_back(storm_sets[i]);
  active_agents = STORM_HOLDER;
  stream_mode   = 1;
  stream_from   = STORM_OVERLOAD;
  issue_pm      = 300;
  wd_idle       = 8000;
  life_start();
  pool_large(1024);
  random_on = 1'b1;
  repeat (2000) @(negedge clk);
  if (victims_seen == 0) fail("the misses made no victim recall before the sweep");

  walk_start(WALK_CMD_SWEEP, 0, 0);
  started       = cycle;
  sweep_victims = victims_seen;
  for (int round = 0; round < STORM_ROUNDS; round++) storm_round(round);
  repeat (STORM_TAIL) @(negedge clk);
  apb_read(R_WALK_STATUS, status);
  if (!status[0]) fail($sformatf("the sweep ended before the storm, status %08h", status));
  sweep_victims = victims_seen - sweep_victims;
  random_on     = 1'b0;
  walk_finish(400000, status);
  wait_idle();
  life_stop();

  $display("tb_top: victim_storm: %0d victim recalls during the sweep, sweep %0d cycles",
           sweep_victims, cycle - started);
  ticket_verdict("recall_ticket_wait", life_started, 1'b0);
  if (sweep_victims == 0) fail("no victim recall was made while the sweep ran");
  if (ticket_stops == 0) fail("no ticket holder waited for a claim in a fully claimed set");
  if (ticket_passes == 0) fail("no ticket holder passed its tracker on");
  if (!walk_ticket_seen()) fail("the walk's ticket was never given a tracker");
  if (ticket_live != 0) fail($sformatf("%0d tickets still in the queue at the end", ticket_live));
  log_faults_end();
  finish_test();
endtask

function automatic bit walk_ticket_seen();
  foreach (ticket_waits[i])
  if (ticket_waits[i].ticket == NUM_GEN_TRK && ticket_waits[i].gift && ticket_waits[i].start >= life_started)
    return 1'b1;
  return 1'b0;
endfunction
