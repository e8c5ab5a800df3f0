// ============================================================================
// hk_model_agent.c  Agent rules of the reference model
// ============================================================================

#define HKM_INTERNAL
#include "hk_model.h"

#include <stdlib.h>
#include <string.h>

// ---- Obligations -----------------------------------------------------------------

static hkm_owe *owe_add(int agent, int op, int dst, int line) {
  hkm_agent *ag = &hkm.agents[agent];
  hkm_owe *o;
  if (ag->n_owe == ag->cap_owe) {
    ag->cap_owe = ag->cap_owe ? ag->cap_owe * 2 : 8;
    ag->owe = (hkm_owe *)realloc(ag->owe, (size_t)ag->cap_owe * sizeof *ag->owe);
  }
  o = &ag->owe[ag->n_owe++];
  memset(o, 0, sizeof *o);
  o->op = op;
  o->dst = dst;
  o->line = line;
  o->done_txn = -1;
  return o;
}

static void owe_remove(int agent, int i) {
  hkm_agent *ag = &hkm.agents[agent];
  ag->owe[i] = ag->owe[ag->n_owe - 1];
  ag->n_owe--;
}

static void owe_list(int agent, char *buf, size_t len) {
  hkm_agent *ag = &hkm.agents[agent];
  size_t n = 0;
  buf[0] = 0;
  for (int i = 0; i < ag->n_owe && n + 60 < len; i++) {
    hkm_owe *o = &ag->owe[i];
    n += (size_t)snprintf(buf + n, len - n, "%s%s to node%d line=%llx htid=%d", i ? ", " : "",
                          hkm_op_name(o->op), o->dst, (unsigned long long)hkm_line_addr(o->line), o->htid);
  }
  if (ag->n_owe == 0) snprintf(buf, len, "an owed answer (agent %d owes none)", agent);
}

// ---- Requests ----------------------------------------------------------------------

static void req_complete(int agent, int txn) {
  hkm_agent *ag = &hkm.agents[agent];
  hkm_areq *r = &ag->req[txn];
  if (r->status == AR_FREE) return;
  if (hkm_copy_of(agent, r->line)->txn == txn) hkm_copy_of(agent, r->line)->txn = -1;
  r->status = AR_FREE;
  ag->outstanding--;
}

// Oldest retried request of class c, or of any class for c = -1
static int oldest_retried(int agent, int c) {
  hkm_agent *ag = &hkm.agents[agent];
  int best = -1;
  for (int x = 0; x < HKM_NUM_TXN; x++) {
    if (ag->req[x].status != AR_RETRIED) continue;
    if (c >= 0 && ag->req[x].cls != c) continue;
    if (best < 0 || ag->req[x].retry_seq < ag->req[best].retry_seq) best = x;
  }
  return best;
}

static void check_field(const char *rule, const char *field, unsigned long long want,
                        unsigned long long seen) {
  char e[64];
  char s[64];
  char r[96];
  if (want == seen) return;
  snprintf(e, sizeof e, "%s=%llx", field, want);
  snprintf(s, sizeof s, "%s=%llx", field, seen);
  snprintf(r, sizeof r, "%s field", rule);
  hkm_error(r, e, s);
}

static int data_zero(const uint64_t *d) {
  return (d[0] | d[1] | d[2] | d[3]) == 0;
}

static int request_state_ok(int op, int st, int *injected) {
  *injected = 0;
  switch (op) {
    case OP_READ_SHARED:
      if (st == ST_E || st == ST_M) *injected = 1;
      return st != ST_S;
    case OP_READ_UNIQUE:
      if (st == ST_E || st == ST_M) *injected = 1;
      return 1;
    case OP_CLEAN_UNIQUE:
      if (st == ST_E || st == ST_M) *injected = 1;
      return st != ST_I;
    case OP_WRITE_BACK:
      return st == ST_E || st == ST_M;
    case OP_EVICT:
      return st == ST_S || st == ST_E;
    default:
      return 1;
  }
}

static int agent_request(hkm_event *e) {
  int a = e->src;
  hkm_hdr *h = &e->h;
  hkm_agent *ag = &hkm.agents[a];
  hkm_areq *r = &ag->req[h->txn];
  int line = hkm_line_get(h->addr >> 6);
  hkm_copy *cp = hkm_copy_of(a, line);
  int injected = 0;
  const char *rule = "agent request";

  if (e->dst != hkm.home) {
    hkm_why("request to home node%d, sent to node%d", hkm.home, e->dst);
    return 0;
  }

  // Wrong slice: an error stimulus that the home answers with Comp err
  if (hkm.slice >= 0 && (int)((h->addr >> 6) & 0xf) != hkm.slice) {
    if (r->status != AR_FREE) {
      hkm_why("txn %u of agent %d free", h->txn, a);
      return 0;
    }
    memset(r, 0, sizeof *r);
    r->status = AR_SENT;
    r->op = (int)h->op;
    r->line = line;
    r->addr = h->addr;
    r->injected = 1;
    ag->outstanding++;
    hkm_msg_sent(a, e->dst, h, line, e->data);
    hkm_trace("agent %d sends %s to another slice line=%llx txn=%u", a, hkm_op_name((int)h->op),
              (unsigned long long)(h->addr >> 6), h->txn);
    return 1;
  }

  // Resend of a retried request with a grant of its class
  if (cp->txn == (int)h->txn && r->status == AR_RETRIED && r->line == line) {
    int oldest = oldest_retried(a, r->cls);
    if (!h->credit) {
      hkm_why("retried request txn %u resent with credit set", h->txn);
      return 0;
    }
    if ((int)h->cls != r->cls) {
      hkm_why("the resend of txn %u with cls %d, the class of its Retry", h->txn, r->cls);
      return 0;
    }
    if (ag->unspent[r->cls] <= 0) {
      hkm_why("an unspent CreditGrant of class %d at agent %d before the resend of txn %u", r->cls, a,
              h->txn);
      return 0;
    }
    if (oldest != (int)h->txn) {
      hkm_why("the grant spent on the oldest retried request of class %d, txn %d", r->cls, oldest);
      return 0;
    }
    if ((int)h->op != r->op) check_field(rule, "opcode", (unsigned)r->op, h->op);
    check_field(rule, "addr", r->addr, h->addr);
    check_field(rule, "qos", (unsigned)r->qos, h->qos);
    ag->unspent[r->cls]--;
    r->status = AR_SENT;
    r->credit = 1;
    hkm.stat[HKM_STAT_CREDITED]++;
    hkm_msg_sent(a, e->dst, h, line, e->data);
    hkm_trace("agent %d resends %s txn=%u with credit", a, hkm_op_name(r->op), h->txn);
    return 1;
  }

  if (h->credit) {
    hkm_why("credit set only on a retried request (agent %d txn %u has none)", a, h->txn);
    return 0;
  }
  if (r->status != AR_FREE) {
    hkm_why("txn %u of agent %d free", h->txn, a);
    return 0;
  }
  if (cp->txn >= 0) {
    hkm_why("one request per line: agent %d already has txn %d on line %llx", a, cp->txn,
            (unsigned long long)(h->addr >> 6));
    return 0;
  }
  if (ag->outstanding >= HKM_MAX_AGENT_REQ) {
    hkm_why("at most %d requests outstanding at agent %d", HKM_MAX_AGENT_REQ, a);
    return 0;
  }
  if (!request_state_ok((int)h->op, cp->st, &injected)) {
    hkm_why("%s from a state that allows it, agent %d holds %s", hkm_op_name((int)h->op), a,
            hkm_state_name(cp->st));
    return 0;
  }

  // Unused fields
  check_field(rule, "src", (unsigned)a, h->src);
  check_field(rule, "dst", 0, h->dst);
  check_field(rule, "htid", 0, h->htid);
  check_field(rule, "fwd_id", 0, h->fwd_id);
  check_field(rule, "fwd_txn", 0, h->fwd_txn);
  check_field(rule, "state", 0, h->state);
  check_field(rule, "beat", 0, h->beat);
  check_field(rule, "poison", 0, h->poison);
  check_field(rule, "err", 0, h->err);
  check_field(rule, "cls", 0, h->cls);
  if (h->op == OP_ATOMIC) {
    if (h->atom_op > ATOM_UMAX) check_field(rule, "atom_op", ATOM_UMAX, h->atom_op);
  } else {
    check_field(rule, "atom_op", 0, h->atom_op);
    check_field(rule, "addr[5:0]", 0, h->addr & 0x3f);
    if (!data_zero(e->data)) check_field(rule, "data", 0, 1);
  }

  memset(r, 0, sizeof *r);
  r->status = AR_SENT;
  r->op = (int)h->op;
  r->line = line;
  r->addr = h->addr;
  r->injected = injected;
  r->qos = (int)h->qos;
  r->cls = -1;
  cp->txn = (int16_t)h->txn;
  ag->outstanding++;
  if (h->op == OP_WRITE_BACK || h->op == OP_EVICT) {
    cp->ret = cp->st;
    cp->st = ST_I;
  }
  hkm_msg_sent(a, e->dst, h, line, e->data);
  hkm_trace("agent %d sends %s line=%llx txn=%u%s", a, hkm_op_name((int)h->op),
            (unsigned long long)(h->addr >> 6), h->txn, injected ? " (owner error)" : "");
  return 1;
}

// An opcode that is no request or answer: an error stimulus. The home may
// answer it with Comp err or drop it, because the channel is not reported.
static int agent_bad_opcode(hkm_event *e) {
  if (e->dst != hkm.home) {
    hkm_why("a bad opcode sent to the home only");
    return 0;
  }
  hkm_msg_sent(e->src, e->dst, &e->h, hkm_line_get(e->h.addr >> 6), e->data);
  hkm_trace("agent %d sends bad opcode %u txn=%u", e->src, e->h.op, e->h.txn);
  return 1;
}

// ---- Answers ---------------------------------------------------------------------------

static int answer_uses_txn(int op) {
  return op == OP_COMP_ACK || op == OP_WRITE_DATA || op == OP_FWD_DATA;
}

static int answer_uses_state(int op) {
  return op == OP_SNP_RESP || op == OP_SNP_RESP_DATA || op == OP_WRITE_DATA || op == OP_FWD_DATA;
}

static int agent_answer(hkm_event *e) {
  int a = e->src;
  hkm_hdr *h = &e->h;
  hkm_agent *ag = &hkm.agents[a];
  int nb = hkm_nbeats((int)h->op);
  int line;
  int found = -1;
  int m;
  hkm_owe o;
  hkm_msg *p;
  char rule[48];

  // Second beat of a data message already under way
  if (nb == 2) {
    m = hkm_msg_find(a, e->dst, h, (int)h->beat, 0, NULL);
    if (m >= 0 && hkm.msgs[m].sent) {
      p = &hkm.msgs[m];
      p->sent |= 1u << h->beat;
      memcpy(p->data[h->beat], e->data, sizeof p->data[0]);
      if (p->has_exp && memcmp(p->exp[h->beat], e->data, sizeof e->data) != 0) {
        char ex[80];
        char se[80];
        hkm_beat_str(p->exp[h->beat], ex, sizeof ex);
        hkm_beat_str(e->data, se, sizeof se);
        snprintf(rule, sizeof rule, "%s data beat %u", hkm_op_name((int)h->op), h->beat);
        hkm_error(rule, ex, se);
      }
      return 1;
    }
  }

  line = hkm_line_get(h->addr >> 6);
  for (int i = 0; i < ag->n_owe; i++) {
    hkm_owe *c = &ag->owe[i];
    if (c->op != (int)h->op || c->dst != e->dst || c->line != line) continue;
    if (c->htid != (int)h->htid) continue;
    if (answer_uses_txn(c->op) && c->txn != (int)h->txn) continue;
    found = i;
    break;
  }
  if (found < 0) {
    owe_list(a, hkm.why, sizeof hkm.why);
    return 0;
  }
  o = ag->owe[found];
  owe_remove(a, found);

  // Fields
  snprintf(rule, sizeof rule, "agent %s", hkm_op_name(o.op));
  check_field(rule, "src", (unsigned)a, h->src);
  check_field(rule, "dst", o.op == OP_FWD_DATA ? (unsigned)o.dst : 0, h->dst);
  if (!answer_uses_txn(o.op)) check_field(rule, "txn", 0, h->txn);
  check_field(rule, "addr", hkm_line_addr(line) << 6, h->addr);
  check_field(rule, "fwd_id", 0, h->fwd_id);
  check_field(rule, "fwd_txn", 0, h->fwd_txn);
  check_field(rule, "state", answer_uses_state(o.op) ? (unsigned)o.state : 0, h->state);
  check_field(rule, "atom_op", 0, h->atom_op);
  check_field(rule, "credit", 0, h->credit);
  check_field(rule, "qos", 0, h->qos);
  check_field(rule, "cls", 0, h->cls);
  check_field(rule, "err", 0, h->err);
  check_field(rule, "poison", o.has_data ? (unsigned)o.poison : 0, h->poison);
  if (!o.has_data && !data_zero(e->data)) check_field(rule, "data", 0, 1);

  m = hkm_msg_sent(a, e->dst, h, line, e->data);
  p = &hkm.msgs[m];
  if (o.has_data) {
    p->has_exp = 1;
    memcpy(p->exp, o.val.w, sizeof p->exp);
    if (!hkm_beat_eq(&o.val, (int)h->beat, e->data)) {
      char ex[80];
      char se[80];
      hkm_beat_str(&o.val.w[h->beat * 4], ex, sizeof ex);
      hkm_beat_str(e->data, se, sizeof se);
      snprintf(rule, sizeof rule, "%s data beat %u", hkm_op_name(o.op), h->beat);
      hkm_error(rule, ex, se);
    }
  }
  if (o.done_txn >= 0) req_complete(a, o.done_txn);
  hkm_trace("agent %d sends %s to node%d line=%llx htid=%u", a, hkm_op_name(o.op), e->dst,
            (unsigned long long)hkm_line_addr(line), h->htid);
  return 1;
}

// ---- Stash answers ----------------------------------------------------------------------
// A StashAck answers a StashData the agent took. Accepting keeps the line in
// E, and is allowed only with the line in I, no request outstanding and no
// Evict or WriteBack pending. Declining is always allowed.
static int agent_stash_ack(hkm_event *e) {
  int a = e->src;
  hkm_hdr *h = &e->h;
  hkm_agent *ag = &hkm.agents[a];
  const char *rule = "agent StashAck";
  int line = hkm_line_get(h->addr >> 6);
  hkm_copy *cp = hkm_copy_of(a, line);
  int found = -1;
  hkm_owe o;
  char seen[160];

  if (e->dst != hkm.home) {
    hkm_why("StashAck to the home");
    return 0;
  }
  for (int i = 0; i < ag->n_owe; i++) {
    if (ag->owe[i].op == OP_STASH_ACK && ag->owe[i].line == line && ag->owe[i].htid == (int)h->htid) {
      found = i;
      break;
    }
  }
  if (found < 0) {
    owe_list(a, hkm.why, sizeof hkm.why);
    return 0;
  }
  o = ag->owe[found];
  owe_remove(a, found);

  check_field(rule, "src", (unsigned)a, h->src);
  check_field(rule, "dst", 0, h->dst);
  check_field(rule, "txn", 0, h->txn);
  check_field(rule, "addr", hkm_line_addr(line) << 6, h->addr);
  check_field(rule, "fwd_id", 0, h->fwd_id);
  check_field(rule, "fwd_txn", 0, h->fwd_txn);
  check_field(rule, "atom_op", 0, h->atom_op);
  check_field(rule, "beat", 0, h->beat);
  check_field(rule, "poison", 0, h->poison);
  check_field(rule, "credit", 0, h->credit);
  check_field(rule, "qos", 0, h->qos);
  check_field(rule, "cls", 0, h->cls);
  check_field(rule, "err", 0, h->err);
  if (!data_zero(e->data)) check_field(rule, "data", 0, 1);

  if (h->state == ST_E) {
    if (cp->st != ST_I || cp->ret != ST_I || cp->txn >= 0) {
      snprintf(seen, sizeof seen, "agent %d accepts line %llx holding %s%s%s", a,
               (unsigned long long)hkm_line_addr(line), hkm_state_name(cp->st),
               cp->ret != ST_I ? " with a drop pending" : "", cp->txn >= 0 ? " with a request outstanding" : "");
      hkm_error(rule, "acceptance only in I with nothing outstanding", seen);
    }
    cp->st = ST_E;
    cp->ret = ST_I;
    cp->val = o.val;
    cp->poison = 0;
    hkm_check_swmr(line, "StashAck");
  }
  hkm_msg_sent(a, e->dst, h, line, e->data);
  hkm_trace("agent %d %s the stash of line=%llx htid=%u", a, h->state == ST_E ? "accepts" : "declines",
            (unsigned long long)hkm_line_addr(line), h->htid);
  return 1;
}

int hkm_agent_send(hkm_event *e) {
  switch (e->h.op) {
    case OP_READ_SHARED:
    case OP_READ_UNIQUE:
    case OP_CLEAN_UNIQUE:
    case OP_WRITE_BACK:
    case OP_EVICT:
    case OP_ATOMIC:
      return agent_request(e);
    case OP_SNP_RESP:
    case OP_FWD_ACK:
    case OP_COMP_ACK:
    case OP_SNP_RESP_DATA:
    case OP_FWD_ACK_DATA:
    case OP_WRITE_DATA:
    case OP_FWD_DATA:
      return agent_answer(e);
    case OP_STASH_ACK:
      return agent_stash_ack(e);
    case OP_STASH_DATA:
      hkm_why("no home message sent by agent %d", e->src);
      return 0;
    case OP_COMP:
    case OP_COMP_DBID:
    case OP_RETRY:
    case OP_CREDIT_GRANT:
    case OP_SNP_INV:
    case OP_SNP_FWD_SHARED:
    case OP_SNP_FWD_UNIQUE:
    case OP_SNP_COPY:
    case OP_COMP_DATA:
    case OP_ATOMIC_RESULT:
      hkm_why("no home message sent by agent %d", e->src);
      return 0;
    default:
      return agent_bad_opcode(e);
  }
}

static int fault_announced(int a, long long cycle) {
  for (int f = 0; f < hkm.n_faults; f++) {
    if (hkm.faults[f].agent == a && hkm.faults[f].cycle == cycle) {
      hkm.faults[f] = hkm.faults[--hkm.n_faults];
      return 1;
    }
  }
  return 0;
}

// A credited request that rule 7 does not allow, sent where the testbench
// announced a fault: a retried request resent in another class than its
// Retry's (its own class's grant is given up), or a new request sent with
// credit set. The home decides from its own grant counts.
static int credit_fault(hkm_event *e) {
  int a = e->src;
  hkm_hdr *h = &e->h;
  hkm_agent *ag = &hkm.agents[a];
  hkm_areq *r = &ag->req[h->txn];
  int line = hkm_line_get(h->addr >> 6);
  hkm_copy *cp = hkm_copy_of(a, line);
  int resend = cp->txn == (int)h->txn && r->status == AR_RETRIED && r->line == line;
  if (!resend && (r->status != AR_FREE || cp->txn >= 0 || ag->outstanding >= HKM_MAX_AGENT_REQ)) return 0;
  if (!fault_announced(a, e->cycle)) return 0;
  if (resend) {
    if (r->cls >= 0 && ag->unspent[r->cls] > 0) ag->unspent[r->cls]--;
  } else {
    memset(r, 0, sizeof *r);
    r->op = (int)h->op;
    r->line = line;
    r->addr = h->addr;
    r->qos = (int)h->qos;
    cp->txn = (int16_t)h->txn;
    ag->outstanding++;
  }
  r->status = AR_SENT;
  r->credit = 1;
  r->cls = (int)h->cls;
  hkm_msg_sent(a, hkm.home, h, line, e->data);
  hkm_trace("agent %d sends %s txn=%u credited in class %u against rule 7", a, hkm_op_name((int)h->op),
            h->txn, h->cls);
  return 1;
}

// A response or data message to the home that no rule explains, sent where
// the testbench announced a fault. The agent's state does not change.
int hkm_agent_fault(hkm_event *e) {
  int a = e->src;
  int f;
  int m;
  if (e->dst != hkm.home) return 0;
  if (e->h.credit && e->h.op >= OP_READ_SHARED && e->h.op <= OP_ATOMIC) return credit_fault(e);
  switch (e->h.op) {
    case OP_SNP_RESP:
    case OP_FWD_ACK:
    case OP_COMP_ACK:
    case OP_SNP_RESP_DATA:
    case OP_FWD_ACK_DATA:
    case OP_WRITE_DATA:
    case OP_STASH_ACK:
      break;
    default:
      return 0;
  }
  for (f = 0; f < hkm.n_faults; f++) {
    if (hkm.faults[f].agent == a && hkm.faults[f].cycle == e->cycle) break;
  }
  if (f == hkm.n_faults) return 0;
  hkm.faults[f] = hkm.faults[--hkm.n_faults];
  m = hkm_msg_sent(a, hkm.home, &e->h, hkm_line_get(e->h.addr >> 6), e->data);
  hkm.msgs[m].fault = 1;
  hkm_trace("agent %d sends stray %s htid=%u txn=%u line=%llx", a, hkm_op_name((int)e->h.op),
            e->h.htid, e->h.txn, (unsigned long long)(e->h.addr >> 6));
  return 1;
}

// ---- Receiving ---------------------------------------------------------------------------

static void owe_compack(int a, int line, int txn, int htid) {
  hkm_owe *o = owe_add(a, OP_COMP_ACK, hkm.home, line);
  o->txn = txn;
  o->htid = htid;
  o->done_txn = txn;
}

static int held_state(const hkm_copy *cp) {
  return cp->st != ST_I ? cp->st : cp->ret;
}

static void set_held_state(hkm_copy *cp, int st) {
  if (cp->st != ST_I) {
    cp->st = (uint8_t)st;
  } else {
    cp->ret = (uint8_t)st;
  }
}

static void deliver_snoop(int a, int line, const hkm_hdr *h) {
  hkm_copy *cp = hkm_copy_of(a, line);
  int held = held_state(cp);
  int dropping = cp->st == ST_I && cp->ret != ST_I;
  hkm_owe *o;
  char seen[96];

  switch (h->op) {
    case OP_SNP_INV:
      if (held == ST_M) {
        o = owe_add(a, OP_SNP_RESP_DATA, hkm.home, line);
        o->has_data = 1;
        o->val = cp->val;
        o->poison = cp->poison;
      } else {
        o = owe_add(a, OP_SNP_RESP, hkm.home, line);
      }
      o->htid = (int)h->htid;
      o->state = ST_I;
      cp->st = ST_I;
      cp->ret = ST_I;
      if (dropping) hkm.stat[HKM_STAT_INV_TO_PENDING_DROP]++;
      break;

    case OP_SNP_FWD_SHARED:
    case OP_SNP_FWD_UNIQUE:
      if (held != ST_E && held != ST_M) {
        snprintf(seen, sizeof seen, "agent %d holds %s on line %llx", a, hkm_state_name(held),
                 (unsigned long long)hkm_line_addr(line));
        hkm_error("agent forward", "E or M at the forwarded owner", seen);
        o = owe_add(a, OP_FWD_ACK, hkm.home, line);
        o->htid = (int)h->htid;
        break;
      }
      if (h->fwd_id >= (unsigned)hkm.num_agents) {
        snprintf(seen, sizeof seen, "fwd_id=%u", h->fwd_id);
        hkm_error("agent forward", "an agent as fwd_id", seen);
        break;
      }
      o = owe_add(a, OP_FWD_DATA, (int)h->fwd_id, line);
      o->txn = (int)h->fwd_txn;
      o->htid = (int)h->htid;
      o->has_data = 1;
      o->val = cp->val;
      o->poison = cp->poison;
      if (h->op == OP_SNP_FWD_SHARED) {
        o->state = ST_S;
        o = owe_add(a, held == ST_M ? OP_FWD_ACK_DATA : OP_FWD_ACK, hkm.home, line);
        o->htid = (int)h->htid;
        if (held == ST_M) {
          o->has_data = 1;
          o->val = cp->val;
          o->poison = cp->poison;
        }
        set_held_state(cp, ST_S);
      } else {
        o->state = held;
        o = owe_add(a, OP_FWD_ACK, hkm.home, line);
        o->htid = (int)h->htid;
        cp->st = ST_I;
        cp->ret = ST_I;
      }
      if (dropping) hkm.stat[HKM_STAT_FWD_TO_PENDING_DROP]++;
      break;

    default:
      // SnpCopy: answered by the table although no I/O transaction exists yet
      if (held == ST_E || held == ST_M) {
        o = owe_add(a, OP_SNP_RESP_DATA, hkm.home, line);
        o->has_data = 1;
        o->val = cp->val;
        o->poison = cp->poison;
        o->state = held;
      } else {
        o = owe_add(a, OP_SNP_RESP, hkm.home, line);
        o->state = ST_I;
      }
      o->htid = (int)h->htid;
      break;
  }
  hkm_check_swmr(line, "snoop");
}

static hkm_areq *deliver_req(int a, const hkm_hdr *h, const char *rule) {
  hkm_areq *r = &hkm.agents[a].req[h->txn];
  char seen[96];
  if (r->status != AR_SENT) {
    snprintf(seen, sizeof seen, "%s to agent %d txn=%u with no request waiting", hkm_op_name((int)h->op),
             a, h->txn);
    hkm_error(rule, "a request waiting for it", seen);
    return NULL;
  }
  return r;
}

int hkm_agent_deliver(hkm_event *e) {
  int a = e->dst;
  hkm_hdr h = e->h;
  hkm_agent *ag = &hkm.agents[a];
  int m = hkm_msg_find(e->src, a, &e->h, (int)e->h.beat, 1, e->data);
  int line;
  hkm_msg *p;
  hkm_val val;
  hkm_areq *r;
  hkm_copy *cp;
  char seen[128];

  if (m < 0) {
    hkm_why("%s from node%d to agent %d in flight", hkm_op_name((int)e->h.op), e->src, a);
    return 0;
  }
  p = &hkm.msgs[m];
  p->deliv |= 1u << e->h.beat;
  if (p->deliv != (1u << p->nbeats) - 1) return 1;
  line = p->line;
  memcpy(&val.w[0], p->data[0], sizeof p->data[0]);
  memcpy(&val.w[4], p->data[1], sizeof p->data[1]);
  hkm_msg_free(m);
  cp = hkm_copy_of(a, line);

  switch (h.op) {
    case OP_RETRY:
      r = deliver_req(a, &h, "agent Retry");
      if (!r) break;
      r->status = AR_RETRIED;
      r->retry_seq = ag->retry_seq++;
      r->cls = (int)h.cls;
      break;

    case OP_CREDIT_GRANT:
      if (oldest_retried(a, (int)h.cls) < 0) hkm.stat[HKM_STAT_GRANT_BEFORE_RETRY]++;
      ag->unspent[h.cls]++;
      break;

    case OP_COMP:
      r = &ag->req[h.txn];
      if (h.err) {
        // A bad opcode has no request at the agent.
        if (r->status == AR_SENT) req_complete(a, (int)h.txn);
        break;
      }
      r = deliver_req(a, &h, "agent Comp");
      if (!r) break;
      if (r->op == OP_EVICT) {
        cp->ret = ST_I;
        req_complete(a, (int)h.txn);
      } else if (r->op == OP_CLEAN_UNIQUE) {
        if (cp->st != ST_S) {
          snprintf(seen, sizeof seen, "agent %d holds %s on line %llx", a, hkm_state_name(cp->st),
                   (unsigned long long)hkm_line_addr(line));
          hkm_error("agent Comp of CleanUnique", "an S copy to upgrade", seen);
          cp->val = hkm.lines[line].cur;
        }
        cp->st = ST_E;
        owe_compack(a, line, (int)h.txn, (int)h.htid);
        hkm_check_swmr(line, "Comp of CleanUnique");
      } else {
        snprintf(seen, sizeof seen, "Comp for %s txn=%u", hkm_op_name(r->op), h.txn);
        hkm_error("agent Comp", "Comp only for Evict or CleanUnique", seen);
      }
      break;

    case OP_COMP_DBID:
      r = deliver_req(a, &h, "agent CompDBID");
      if (!r) break;
      if (r->op != OP_WRITE_BACK) {
        snprintf(seen, sizeof seen, "CompDBID for %s txn=%u", hkm_op_name(r->op), h.txn);
        hkm_error("agent CompDBID", "CompDBID only for WriteBack", seen);
        break;
      }
      {
        hkm_owe *o = owe_add(a, OP_WRITE_DATA, hkm.home, line);
        o->txn = (int)h.txn;
        o->htid = (int)h.htid;
        o->state = cp->ret;
        o->has_data = 1;
        o->val = cp->val;
        o->poison = cp->poison;
        o->done_txn = (int)h.txn;
        cp->ret = ST_I;
        r->status = AR_ANSWERED;
      }
      break;

    case OP_COMP_DATA:
    case OP_FWD_DATA:
      r = deliver_req(a, &h, h.op == OP_COMP_DATA ? "agent CompData" : "agent FwdData");
      if (!r) break;
      if (r->op != OP_READ_SHARED && r->op != OP_READ_UNIQUE && r->op != OP_CLEAN_UNIQUE) {
        snprintf(seen, sizeof seen, "%s for %s txn=%u", hkm_op_name((int)h.op), hkm_op_name(r->op), h.txn);
        hkm_error("agent data", "data only for ReadShared, ReadUnique or CleanUnique", seen);
        break;
      }
      cp->st = (uint8_t)h.state;
      cp->val = val;
      cp->poison = (uint8_t)h.poison;
      r->status = AR_ANSWERED;
      owe_compack(a, line, (int)h.txn, (int)h.htid);
      hkm_check_swmr(line, hkm_op_name((int)h.op));
      break;

    case OP_ATOMIC_RESULT:
      r = deliver_req(a, &h, "agent AtomicResult");
      if (!r) break;
      if (r->op != OP_ATOMIC) {
        snprintf(seen, sizeof seen, "AtomicResult for %s txn=%u", hkm_op_name(r->op), h.txn);
        hkm_error("agent AtomicResult", "AtomicResult only for Atomic", seen);
        break;
      }
      req_complete(a, (int)h.txn);
      break;

    case OP_SNP_INV:
    case OP_SNP_FWD_SHARED:
    case OP_SNP_FWD_UNIQUE:
    case OP_SNP_COPY:
      deliver_snoop(a, line, &h);
      break;

    case OP_STASH_DATA: {
      hkm_owe *o = owe_add(a, OP_STASH_ACK, hkm.home, line);
      o->htid = (int)h.htid;
      o->val = val;
      break;
    }

    default:
      snprintf(seen, sizeof seen, "%s delivered to agent %d", hkm_op_name((int)h.op), a);
      hkm_error("agent receive", "a message for an agent", seen);
      break;
  }
  return 1;
}

// ---- Core stores --------------------------------------------------------------------------

int hkm_agent_store(hkm_event *e) {
  int line;
  hkm_copy *cp;
  if (e->agent < 0 || e->agent >= hkm.num_agents) {
    hkm_why("an agent number below %d", hkm.num_agents);
    return 0;
  }
  line = hkm_line_get(e->line);
  cp = hkm_copy_of(e->agent, line);
  if (cp->st != ST_E && cp->st != ST_M) {
    hkm_why("store by an E or M holder, agent %d holds %s", e->agent, hkm_state_name(cp->st));
    return 0;
  }
  cp->st = ST_M;
  cp->val = e->val;
  hkm.lines[line].cur = e->val;
  hkm.lines[line].cur_known = 1;
  hkm.stat[HKM_STAT_STORES]++;
  hkm_trace("agent %d stores line=%llx", e->agent, (unsigned long long)e->line);
  return 1;
}

// ---- End of test ----------------------------------------------------------------------------

void hkm_agent_final(void) {
  char seen[160];
  for (int a = 0; a < hkm.num_agents; a++) {
    hkm_agent *ag = &hkm.agents[a];
    for (int x = 0; x < HKM_NUM_TXN; x++) {
      hkm_areq *r = &ag->req[x];
      if (r->status == AR_FREE) continue;
      snprintf(seen, sizeof seen, "agent %d %s txn=%d line=%llx %s", a, hkm_op_name(r->op), x,
               (unsigned long long)hkm_line_addr(r->line),
               r->status == AR_RETRIED ? "retried, never resent" : "not complete");
      hkm_error("final agent", "no request outstanding", seen);
    }
    for (int i = 0; i < ag->n_owe; i++) {
      hkm_owe *o = &ag->owe[i];
      snprintf(seen, sizeof seen, "agent %d owes %s line=%llx htid=%d", a, hkm_op_name(o->op),
               (unsigned long long)hkm_line_addr(o->line), o->htid);
      hkm_error("final agent", "nothing owed", seen);
    }
    for (int c = 0; c < HKM_NUM_CLS; c++) {
      if (ag->unspent[c] == 0) continue;
      snprintf(seen, sizeof seen, "agent %d holds %d unspent grants of class %d", a, ag->unspent[c], c);
      hkm_error("final agent", "no unspent CreditGrant", seen);
    }
  }
}
