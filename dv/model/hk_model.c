// ============================================================================
// hk_model.c  Model state, event queue and per-cycle rule selection
// ============================================================================

#define HKM_INTERNAL
#include "hk_model.h"

#include <limits.h>
#include <stdarg.h>
#include <stdlib.h>
#include <string.h>

hkm_model hkm;

#define HKM_PRINT_LIMIT 200

static const char *const stat_names[HKM_STAT_COUNT] = {
  "commits",
  "duplicate_commits",
  "silent_lookups",
  "victims",
  "retries",
  "grants",
  "credited_requests",
  "grant_before_retry",
  "max_retry_wait",
  "max_grant_queue",
  "readshared_miss",
  "readshared_shared",
  "readshared_forward",
  "readunique_miss",
  "readunique_shared",
  "readunique_forward",
  "cleanunique_hit",
  "cleanunique_as_readunique",
  "writeback_owner",
  "writeback_owner_dirty",
  "writeback_sharer",
  "writeback_stale",
  "evict",
  "evict_stale",
  "atomic",
  "owner_error",
  "bad_request",
  "fenced_miss",
  "forward_to_pending_drop",
  "snpinv_to_pending_drop",
  "compack_before_fwdack",
  "acks_before_response",
  "dirty_snoop_data",
  "poisoned_responses",
  "memory_read_errors",
  "memory_writes",
  "coalesced_writes",
  "stores",
  "dropped_strays",
  "flits",
  "max_rules_per_cycle",
  "max_in_flight",
  "coarse_conversions",
  "pointer_returns",
  "coarse_invalidations",
  "coarse_atomics",
  "coarse_recalls",
  "cleanunique_coarse",
  "evict_coarse",
  "writeback_coarse",
  "coarse_acks_before_data",
  "max_acks",
  "errors"
};

// ---- Reporting ------------------------------------------------------------------

void hkm_error(const char *rule, const char *expected, const char *seen) {
  hkm.errors++;
  hkm.stat[HKM_STAT_ERRORS]++;
  if (hkm.errors <= HKM_PRINT_LIMIT) {
    printf("MODEL ERROR cycle=%lld %s: expected %s seen %s\n", hkm.cycle, rule, expected, seen);
  } else if (hkm.errors == HKM_PRINT_LIMIT + 1) {
    printf("MODEL ERROR cycle=%lld model: expected at most %d printed errors seen more\n",
           hkm.cycle, HKM_PRINT_LIMIT);
  }
  fflush(stdout);
}

void hkm_trace(const char *fmt, ...) {
  va_list ap;
  if (hkm.verbose <= 0) return;
  printf("MODEL cycle=%lld ", hkm.cycle);
  va_start(ap, fmt);
  vprintf(fmt, ap);
  va_end(ap);
  printf("\n");
}

void hkm_why(const char *fmt, ...) {
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(hkm.why, sizeof hkm.why, fmt, ap);
  va_end(ap);
}

const char *hkm_op_name(int op) {
  switch (op) {
    case OP_READ_SHARED:    return "ReadShared";
    case OP_READ_UNIQUE:    return "ReadUnique";
    case OP_CLEAN_UNIQUE:   return "CleanUnique";
    case OP_WRITE_BACK:     return "WriteBack";
    case OP_EVICT:          return "Evict";
    case OP_ATOMIC:         return "Atomic";
    case OP_SNP_RESP:       return "SnpResp";
    case OP_FWD_ACK:        return "FwdAck";
    case OP_COMP_ACK:       return "CompAck";
    case OP_STASH_ACK:      return "StashAck";
    case OP_SNP_RESP_DATA:  return "SnpRespData";
    case OP_FWD_ACK_DATA:   return "FwdAckData";
    case OP_WRITE_DATA:     return "WriteData";
    case OP_COMP:           return "Comp";
    case OP_COMP_DBID:      return "CompDBID";
    case OP_RETRY:          return "Retry";
    case OP_CREDIT_GRANT:   return "CreditGrant";
    case OP_SNP_INV:        return "SnpInv";
    case OP_SNP_FWD_SHARED: return "SnpFwdShared";
    case OP_SNP_FWD_UNIQUE: return "SnpFwdUnique";
    case OP_SNP_COPY:       return "SnpCopy";
    case OP_COMP_DATA:      return "CompData";
    case OP_ATOMIC_RESULT:  return "AtomicResult";
    case OP_STASH_DATA:     return "StashData";
    case OP_FWD_DATA:       return "FwdData";
    default:                return "opcode?";
  }
}

const char *hkm_state_name(int st) {
  static const char *const names[4] = {"I", "S", "E", "M"};
  return (st >= 0 && st < 4) ? names[st] : "?";
}

// ---- Values ------------------------------------------------------------------------

void hkm_val_initial(uint64_t addr_line, hkm_val *v) {
  for (int w = 0; w < 8; w++) {
    v->w[w] = (addr_line * 8u + (uint64_t)w) * UINT64_C(0x9E3779B97F4A7C15);
  }
}

int hkm_val_eq(const hkm_val *a, const hkm_val *b) {
  return memcmp(a->w, b->w, sizeof a->w) == 0;
}

int hkm_beat_eq(const hkm_val *v, int beat, const uint64_t *data) {
  return memcmp(&v->w[beat * 4], data, 4 * sizeof(uint64_t)) == 0;
}

void hkm_beat_str(const uint64_t *data, char *buf, size_t len) {
  snprintf(buf, len, "%016llx_%016llx_%016llx_%016llx", (unsigned long long)data[3],
           (unsigned long long)data[2], (unsigned long long)data[1], (unsigned long long)data[0]);
}

void hkm_val_str(const hkm_val *v, char *buf, size_t len) {
  char b0[80];
  char b1[80];
  hkm_beat_str(&v->w[0], b0, sizeof b0);
  hkm_beat_str(&v->w[4], b1, sizeof b1);
  snprintf(buf, len, "%s_%s", b1, b0);
}

int hkm_nbeats(int op) {
  switch (op) {
    case OP_SNP_RESP_DATA:
    case OP_FWD_ACK_DATA:
    case OP_WRITE_DATA:
    case OP_COMP_DATA:
    case OP_FWD_DATA:
    case OP_STASH_DATA:
      return 2;
    default:
      return 1;
  }
}

uint64_t hkm_all_agents(void) {
  return hkm.num_agents >= 64 ? ~UINT64_C(0) : ((UINT64_C(1) << hkm.num_agents) - 1);
}

int hkm_popcount(uint64_t x) {
  int n = 0;
  while (x) {
    x &= x - 1;
    n++;
  }
  return n;
}

// ---- Bit vectors from the simulator ---------------------------------------------------

static uint64_t vec_bits(const svBitVecVal *v, int lo, int width) {
  uint64_t r = 0;
  for (int i = 0; i < width; i++) {
    int b = lo + i;
    if ((v[b >> 5] >> (b & 31)) & 1u) r |= UINT64_C(1) << i;
  }
  return r;
}

static void vec_words(const svBitVecVal *v, uint64_t *out, int n64) {
  for (int i = 0; i < n64; i++) {
    out[i] = (uint64_t)v[2 * i] | ((uint64_t)v[2 * i + 1] << 32);
  }
}

// Field positions follow flit_hdr_t, least significant field first.
static void hdr_decode(const svBitVecVal *v, hkm_hdr *h) {
  int aw = hkm.agent_w;
  int pos = 0;
  h->err     = (unsigned)vec_bits(v, pos, 1);  pos += 1;
  h->credit  = (unsigned)vec_bits(v, pos, 1);  pos += 1;
  h->poison  = (unsigned)vec_bits(v, pos, 1);  pos += 1;
  h->beat    = (unsigned)vec_bits(v, pos, 1);  pos += 1;
  h->cls     = (unsigned)vec_bits(v, pos, 2);  pos += 2;
  h->qos     = (unsigned)vec_bits(v, pos, 4);  pos += 4;
  h->atom_op = (unsigned)vec_bits(v, pos, 3);  pos += 3;
  h->state   = (unsigned)vec_bits(v, pos, 2);  pos += 2;
  h->fwd_txn = (unsigned)vec_bits(v, pos, 8);  pos += 8;
  h->fwd_id  = (unsigned)vec_bits(v, pos, aw); pos += aw;
  h->addr    = vec_bits(v, pos, 48);           pos += 48;
  h->htid    = (unsigned)vec_bits(v, pos, 6);  pos += 6;
  h->txn     = (unsigned)vec_bits(v, pos, 8);  pos += 8;
  h->dst     = (unsigned)vec_bits(v, pos, aw); pos += aw;
  h->src     = (unsigned)vec_bits(v, pos, aw); pos += aw;
  h->op      = (unsigned)vec_bits(v, pos, 5);
}

// ---- Lines ---------------------------------------------------------------------------

static uint64_t hash64(uint64_t x) {
  x ^= x >> 33;
  x *= UINT64_C(0xff51afd7ed558ccd);
  x ^= x >> 33;
  return x;
}

static void hash_grow(void) {
  int cap = hkm.hash_cap ? hkm.hash_cap * 2 : 1024;
  int *h = (int *)malloc((size_t)cap * sizeof *h);
  for (int i = 0; i < cap; i++) h[i] = -1;
  for (int l = 0; l < hkm.n_lines; l++) {
    uint64_t k = hash64(hkm.lines[l].addr) & (uint64_t)(cap - 1);
    while (h[k] >= 0) k = (k + 1) & (uint64_t)(cap - 1);
    h[k] = l;
  }
  free(hkm.hash);
  hkm.hash = h;
  hkm.hash_cap = cap;
}

int hkm_line_get(uint64_t addr_line) {
  uint64_t k;
  hkm_line *ln;
  if (hkm.n_lines * 2 >= hkm.hash_cap) hash_grow();
  k = hash64(addr_line) & (uint64_t)(hkm.hash_cap - 1);
  while (hkm.hash[k] >= 0) {
    if (hkm.lines[hkm.hash[k]].addr == addr_line) return hkm.hash[k];
    k = (k + 1) & (uint64_t)(hkm.hash_cap - 1);
  }
  if (hkm.n_lines == hkm.cap_lines) {
    hkm.cap_lines = hkm.cap_lines ? hkm.cap_lines * 2 : 256;
    hkm.lines = (hkm_line *)realloc(hkm.lines, (size_t)hkm.cap_lines * sizeof *hkm.lines);
  }
  ln = &hkm.lines[hkm.n_lines];
  memset(ln, 0, sizeof *ln);
  ln->addr = addr_line;
  hkm_val_initial(addr_line, &ln->mem);
  ln->mem_known = 1;
  ln->phys = ln->mem;
  ln->cur = ln->mem;
  ln->cur_known = 1;
  ln->qhead = -1;
  ln->qtail = -1;
  ln->active = -1;
  ln->mhead = -1;
  ln->cp = (hkm_copy *)calloc((size_t)hkm.num_agents, sizeof *ln->cp);
  for (int a = 0; a < hkm.num_agents; a++) ln->cp[a].txn = -1;
  hkm.hash[k] = hkm.n_lines;
  return hkm.n_lines++;
}

hkm_copy *hkm_copy_of(int agent, int line) {
  return &hkm.lines[line].cp[agent];
}

uint64_t hkm_line_addr(int line) {
  return hkm.lines[line].addr;
}

// ---- Messages in flight ----------------------------------------------------------------

int hkm_msg_new(int src, int dst, const hkm_hdr *h, int line) {
  int m;
  hkm_msg *p;
  hkm_line *ln = &hkm.lines[line];
  if (hkm.free_msg >= 0) {
    m = hkm.free_msg;
    hkm.free_msg = hkm.msgs[m].next;
  } else {
    if (hkm.n_msgs == hkm.cap_msgs) {
      hkm.cap_msgs = hkm.cap_msgs ? hkm.cap_msgs * 2 : 256;
      hkm.msgs = (hkm_msg *)realloc(hkm.msgs, (size_t)hkm.cap_msgs * sizeof *hkm.msgs);
    }
    m = hkm.n_msgs++;
  }
  p = &hkm.msgs[m];
  memset(p, 0, sizeof *p);
  p->used = 1;
  p->src = src;
  p->dst = dst;
  p->h = *h;
  p->h.beat = 0;
  p->nbeats = hkm_nbeats((int)h->op);
  p->line = line;
  p->tx = -1;
  p->cycle = hkm.cycle;
  p->prev = -1;
  p->next = ln->mhead;
  if (ln->mhead >= 0) hkm.msgs[ln->mhead].prev = m;
  ln->mhead = m;
  hkm.in_flight++;
  if (hkm.in_flight > hkm.stat[HKM_STAT_MAX_IN_FLIGHT]) {
    hkm.stat[HKM_STAT_MAX_IN_FLIGHT] = hkm.in_flight;
  }
  return m;
}

int hkm_msg_sent(int src, int dst, const hkm_hdr *h, int line, const uint64_t *data) {
  int m = hkm_msg_new(src, dst, h, line);
  hkm_msg *p = &hkm.msgs[m];
  p->sent = 1u << h->beat;
  memcpy(p->data[h->beat], data, sizeof p->data[0]);
  return m;
}

void hkm_msg_free(int m) {
  hkm_msg *p = &hkm.msgs[m];
  hkm_line *ln = &hkm.lines[p->line];
  if (p->prev >= 0) {
    hkm.msgs[p->prev].next = p->next;
  } else {
    ln->mhead = p->next;
  }
  if (p->next >= 0) hkm.msgs[p->next].prev = p->prev;
  p->used = 0;
  p->next = hkm.free_msg;
  hkm.free_msg = m;
  hkm.in_flight--;
}

static int hdr_same(const hkm_hdr *a, const hkm_hdr *b) {
  return a->op == b->op && a->src == b->src && a->dst == b->dst && a->txn == b->txn &&
         a->htid == b->htid && a->addr == b->addr && a->fwd_id == b->fwd_id &&
         a->fwd_txn == b->fwd_txn && a->state == b->state && a->atom_op == b->atom_op &&
         a->qos == b->qos && a->cls == b->cls && a->poison == b->poison && a->credit == b->credit &&
         a->err == b->err;
}

// want_sent = 0: a message still missing this beat at the sender.
// want_sent = 1: a message whose beat was sent and not yet delivered, with this data.
int hkm_msg_find(int src, int dst, const hkm_hdr *h, int beat, int want_sent,
                 const uint64_t *data) {
  uint64_t addr_line = h->addr >> 6;
  int line = hkm_line_get(addr_line);
  unsigned bit = 1u << beat;
  for (int m = hkm.lines[line].mhead; m >= 0; m = hkm.msgs[m].next) {
    hkm_msg *p = &hkm.msgs[m];
    if (p->src != src || p->dst != dst || !hdr_same(&p->h, h)) continue;
    if (beat >= p->nbeats) continue;
    if (!want_sent) {
      if (!(p->sent & bit)) return m;
    } else if ((p->sent & bit) && !(p->deliv & bit) &&
               memcmp(p->data[beat], data, sizeof p->data[beat]) == 0) {
      return m;
    }
  }
  return -1;
}

// ---- Invariants -------------------------------------------------------------------------

void hkm_check_swmr(int line, const char *rule) {
  hkm_line *ln = &hkm.lines[line];
  int owners = 0;
  int sharers = 0;
  char seen[160];
  for (int a = 0; a < hkm.num_agents; a++) {
    int st = ln->cp[a].st;
    if (st == ST_E || st == ST_M) owners++;
    if (st == ST_S) sharers++;
  }
  if (owners > 1 || (owners == 1 && sharers > 0)) {
    snprintf(seen, sizeof seen, "line=%llx with %d E/M and %d S copies (%s)",
             (unsigned long long)ln->addr, owners, sharers, rule);
    hkm_error("invariant single owner", "at most one E/M copy and none beside S", seen);
  }
}

static int entry_has(const hkm_entry *e, int a) {
  if (e->st == DIR_E) return e->owner == a;
  if (e->st == DIR_S) return (int)((e->sh >> a) & 1u);
  return 0;
}

// Every usable copy is recorded in the entry, or is being invalidated by a live
// transaction on the line.
void hkm_check_cover(int line, const char *rule) {
  hkm_line *ln = &hkm.lines[line];
  uint64_t covered = 0;
  char seen[200];
  if (ln->lost) return;
  if (ln->active >= 0) {
    hkm_htxn *t = &hkm.tx[ln->active];
    covered |= t->snp_todo | t->ack_wait;
  }
  for (int a = 0; a < hkm.num_agents; a++) {
    if (ln->cp[a].st == ST_I) continue;
    if (entry_has(&ln->dir, a) || ((covered >> a) & 1u)) continue;
    snprintf(seen, sizeof seen, "line=%llx agent=%d holds %s, entry state=%d sharers=%llx owner=%d (%s)",
             (unsigned long long)ln->addr, a, hkm_state_name(ln->cp[a].st), ln->dir.st,
             (unsigned long long)ln->dir.sh, ln->dir.owner, rule);
    hkm_error("invariant filter covers copies", "every usable copy recorded", seen);
  }
}

// ---- Events ---------------------------------------------------------------------------------

static const char *ev_name(int kind) {
  static const char *const names[EV_KINDS] = {
    "fence", "store", "deliver", "agent send", "home accept",
    "home send", "commit", "victim", "memory read", "memory write",
    "I/O request", "I/O response", "memory QoS"
  };
  return names[kind];
}

static int ev_apply(hkm_event *e) {
  hkm.cycle = e->cycle;
  hkm.why[0] = 0;
  if (e->cycle > hkm.last_event) hkm.last_event = e->cycle;
  switch (e->kind) {
    case EV_FENCE:      return hkm_home_fence(e);
    case EV_STORE:      return hkm_agent_store(e);
    case EV_DELIVER:    return hkm_agent_deliver(e);
    case EV_AGENT_SEND: return hkm_agent_send(e);
    case EV_ACCEPT:     return hkm_home_accept(e);
    case EV_HOME_SEND:  return hkm_home_send(e);
    case EV_COMMIT:     return hkm_home_commit(e);
    case EV_VICTIM:     return hkm_home_victim(e);
    case EV_MEM_READ:   return hkm_home_mem_read(e);
    case EV_MEM_WRITE:  return hkm_home_mem_write(e);
    case EV_IO_IN:
    case EV_IO_OUT:     return hkm_io_event(e);
    case EV_MEM_QOS:    return hkm_qos_mem_check(e);
    default:            return 1;
  }
}

static void ev_describe(const hkm_event *e, char *buf, size_t len) {
  switch (e->kind) {
    case EV_DELIVER:
    case EV_AGENT_SEND:
    case EV_ACCEPT:
    case EV_HOME_SEND:
      snprintf(buf, len, "%s %s node%d->node%d txn=%u htid=%u addr=%llx state=%u beat=%u poison=%u err=%u",
               ev_name(e->kind), hkm_op_name((int)e->h.op), e->src, e->dst, e->h.txn, e->h.htid,
               (unsigned long long)e->h.addr, e->h.state, e->h.beat, e->h.poison, e->h.err);
      break;
    case EV_COMMIT:
      snprintf(buf, len, "commit line=%llx state=%d sharers=%llx owner=%d tid=%d",
               (unsigned long long)e->line, e->state, (unsigned long long)e->sh, e->owner, e->tid);
      break;
    default:
      snprintf(buf, len, "%s line=%llx agent=%d tid=%d", ev_name(e->kind),
               (unsigned long long)e->line, e->agent, e->tid);
      break;
  }
}

// Fire the rules that explain the events of one cycle. Each pass applies the
// first enabled event in rule-class order and starts again, so deliveries come
// before the answers they cause and commits before the messages they allow.
static void ev_run_cycle(long long cycle) {
  int fired = 0;
  for (;;) {
    int done = -1;
    int left = 0;
    for (int kind = 0; kind < EV_KINDS && done < 0; kind++) {
      for (int i = 0; i < hkm.n_ev; i++) {
        if (hkm.ev[i].cycle != cycle) continue;
        left++;
        if (hkm.ev[i].kind != kind) continue;
        if (ev_apply(&hkm.ev[i])) {
          done = i;
          break;
        }
      }
    }
    if (done >= 0) {
      memmove(&hkm.ev[done], &hkm.ev[done + 1], (size_t)(hkm.n_ev - done - 1) * sizeof *hkm.ev);
      hkm.n_ev--;
      fired++;
      continue;
    }
    if (left == 0) break;

    // Nothing enabled: an agent send that no rule explains may be a fault the
    // testbench announced. Only then is it taken as one, so a message that a
    // rule explains later in the cycle is never mistaken for a fault.
    for (int i = 0; i < hkm.n_ev && done < 0; i++) {
      if (hkm.ev[i].cycle != cycle || hkm.ev[i].kind != EV_AGENT_SEND) continue;
      hkm.cycle = cycle;
      if (hkm_agent_fault(&hkm.ev[i])) done = i;
    }
    if (done >= 0) {
      memmove(&hkm.ev[done], &hkm.ev[done + 1], (size_t)(hkm.n_ev - done - 1) * sizeof *hkm.ev);
      hkm.n_ev--;
      fired++;
      continue;
    }

    // Every remaining event of the cycle is unexplained.
    for (int i = 0; i < hkm.n_ev;) {
      char seen[512];
      char rule[64];
      if (hkm.ev[i].cycle != cycle) {
        i++;
        continue;
      }
      hkm.why[0] = 0;
      ev_apply(&hkm.ev[i]);
      ev_describe(&hkm.ev[i], seen, sizeof seen);
      snprintf(rule, sizeof rule, "no rule explains %s", ev_name(hkm.ev[i].kind));
      hkm_error(rule, hkm.why[0] ? hkm.why : "an enabled rule", seen);
      memmove(&hkm.ev[i], &hkm.ev[i + 1], (size_t)(hkm.n_ev - i - 1) * sizeof *hkm.ev);
      hkm.n_ev--;
    }
    break;
  }
  if (fired > hkm.stat[HKM_STAT_MAX_RULES_PER_CYCLE]) hkm.stat[HKM_STAT_MAX_RULES_PER_CYCLE] = fired;
  hkm_home_end_cycle();
}

// Cycles up to bound, oldest first
static void ev_run(long long bound) {
  for (;;) {
    long long first = bound + 1;
    for (int i = 0; i < hkm.n_ev; i++) {
      if (hkm.ev[i].cycle < first) first = hkm.ev[i].cycle;
    }
    if (first > bound) break;
    ev_run_cycle(first);
  }
}

static hkm_event *ev_push(int kind, int cycle) {
  hkm_event *e;
  if (hkm.n_ev == hkm.cap_ev) {
    hkm.cap_ev = hkm.cap_ev ? hkm.cap_ev * 2 : 64;
    hkm.ev = (hkm_event *)realloc(hkm.ev, (size_t)hkm.cap_ev * sizeof *hkm.ev);
  }
  e = &hkm.ev[hkm.n_ev++];
  memset(e, 0, sizeof *e);
  e->kind = kind;
  e->cycle = cycle;
  return e;
}

hkm_event *hkm_event_add(int kind, int cycle) {
  return ev_push(kind, cycle);
}

// ---- Testbench calls -------------------------------------------------------------------------

static void model_free(void) {
  for (int l = 0; l < hkm.n_lines; l++) {
    free(hkm.lines[l].cp);
    free(hkm.lines[l].pw);
  }
  if (hkm.agents) {
    for (int a = 0; a < hkm.num_agents; a++) free(hkm.agents[a].owe);
  }
  free(hkm.lines);
  free(hkm.hash);
  free(hkm.agents);
  free(hkm.msgs);
  free(hkm.tx);
  for (int c = 0; c < HKM_NUM_CLS; c++) {
    free(hkm.qos.gq[c]);
    free(hkm.qos.rel[c]);
  }
  free(hkm.qos.regs);
  free(hkm.ev);
  memset(&hkm, 0, sizeof hkm);
}

void hkm_init(int num_agents, int seed, int verbose) {
  model_free();
  if (num_agents < 1) num_agents = 1;
  if (num_agents > HKM_MAX_AGENTS) num_agents = HKM_MAX_AGENTS;
  hkm.num_agents = num_agents;
  hkm.agent_w = num_agents > 32 ? 6 : 5;
  hkm.home = num_agents;
  hkm.seed = seed;
  hkm.verbose = verbose;
  hkm.slice = -1;
  hkm.free_msg = -1;
  hkm.free_tx = -1;
  hkm.agents = (hkm_agent *)calloc((size_t)num_agents, sizeof *hkm.agents);
  for (int t = 0; t < HKM_NUM_TRK; t++) hkm.tid_map[t] = -1;
  for (int a = 0; a < HKM_MAX_AGENTS; a++) {
    for (int x = 0; x < HKM_NUM_TXN; x++) hkm.home_req[a][x] = -1;
  }
  hash_grow();
  hkm_qos_init();
  hkm_maint_reset();
  hkm_io_init();
  hkm_stash_init();
}

void hkm_slice(int slice_id) {
  hkm.slice = slice_id & 0xf;
}

int hkm_flit(int cycle, int where, int src_node, int dst_node, const svBitVecVal *hdr,
             const svBitVecVal *data) {
  long long before = hkm.errors;
  hkm_event *e;
  int kind;
  int from_home = src_node == hkm.home;
  int to_home = dst_node == hkm.home;
  if (where == 0) {
    kind = from_home ? EV_HOME_SEND : EV_AGENT_SEND;
  } else {
    kind = to_home ? EV_ACCEPT : EV_DELIVER;
  }
  e = ev_push(kind, cycle);
  e->where = where;
  e->src = src_node;
  e->dst = dst_node;
  hdr_decode(hdr, &e->h);
  vec_words(data, e->data, 4);
  hkm.stat[HKM_STAT_FLITS]++;
  if (src_node < 0 || src_node > hkm.home || dst_node < 0 || dst_node > hkm.home ||
      src_node == dst_node || (from_home && to_home)) {
    char seen[80];
    hkm.cycle = cycle;
    snprintf(seen, sizeof seen, "src_node=%d dst_node=%d", src_node, dst_node);
    hkm_error("flit nodes", "agents 0..N-1 and home N", seen);
    hkm.n_ev--;
  }
  return (int)(hkm.errors - before);
}

int hkm_store(int cycle, int agent, long long line, const svBitVecVal *value) {
  hkm_event *e = ev_push(EV_STORE, cycle);
  e->agent = agent;
  e->line = (uint64_t)line;
  vec_words(value, e->val.w, 8);
  return 0;
}

int hkm_commit(int cycle, long long line, int state, const svBitVecVal *sharers, int owner,
               int tid) {
  long long before = hkm.errors;
  hkm_event *e = ev_push(EV_COMMIT, cycle);
  e->line = (uint64_t)line;
  e->state = state;
  vec_words(sharers, &e->sh, 1);
  e->owner = owner;
  e->tid = tid;
  hkm.cycle = cycle;
  hkm_commit_check(e);
  return (int)(hkm.errors - before);
}

int hkm_victim(int cycle, long long line, int tid) {
  hkm_event *e = ev_push(EV_VICTIM, cycle);
  e->line = (uint64_t)line;
  e->tid = tid;
  return 0;
}

int hkm_mem_read(int cycle, long long line, const svBitVecVal *value, int poison) {
  hkm_event *e = ev_push(EV_MEM_READ, cycle);
  e->line = (uint64_t)line;
  vec_words(value, e->val.w, 8);
  e->poison = poison != 0;
  return 0;
}

int hkm_mem_write(int cycle, long long line, const svBitVecVal *value, int poison) {
  hkm_event *e = ev_push(EV_MEM_WRITE, cycle);
  e->line = (uint64_t)line;
  vec_words(value, e->val.w, 8);
  e->poison = poison != 0;
  return 0;
}

int hkm_fence(int cycle, long long line) {
  hkm_event *e = ev_push(EV_FENCE, cycle);
  e->line = (uint64_t)line;
  return 0;
}

int hkm_expect_agent_fault(int cycle, int agent) {
  char seen[64];
  if (hkm.n_faults == HKM_MAX_FAULTS || agent < 0 || agent >= hkm.num_agents) {
    hkm.cycle = cycle;
    snprintf(seen, sizeof seen, "agent %d, %d faults announced", agent, hkm.n_faults + 1);
    hkm_error("agent fault", "an agent and at most 64 faults announced at once", seen);
    return 1;
  }
  hkm.faults[hkm.n_faults].cycle = cycle;
  hkm.faults[hkm.n_faults].agent = agent;
  hkm.n_faults++;
  return 0;
}

// Announced faults whose cycle has passed without the message
static void faults_unsent(long long bound) {
  char seen[96];
  for (int i = 0; i < hkm.n_faults;) {
    if (hkm.faults[i].cycle > bound) {
      i++;
      continue;
    }
    snprintf(seen, sizeof seen, "none from agent %d in cycle %lld", hkm.faults[i].agent,
             hkm.faults[i].cycle);
    hkm_error("agent fault", "the announced stray message", seen);
    hkm.faults[i] = hkm.faults[--hkm.n_faults];
  }
}

int hkm_cycle(int cycle) {
  long long before = hkm.errors;
  ev_run(cycle);
  hkm.cycle = cycle;
  faults_unsent(cycle);
  return (int)(hkm.errors - before);
}

int hkm_final(int cycle) {
  long long before = hkm.errors;
  char seen[200];
  ev_run(LLONG_MAX - 1);
  hkm.cycle = cycle;
  faults_unsent(LLONG_MAX);
  for (int l = 0; l < hkm.n_lines; l++) {
    hkm_line *ln = &hkm.lines[l];
    for (int m = ln->mhead; m >= 0; m = hkm.msgs[m].next) {
      hkm_msg *p = &hkm.msgs[m];
      snprintf(seen, sizeof seen, "%s node%d->node%d txn=%u htid=%u addr=%llx sent in cycle %lld",
               hkm_op_name((int)p->h.op), p->src, p->dst, p->h.txn, p->h.htid,
               (unsigned long long)p->h.addr, p->cycle);
      hkm_error("final network", "no message in flight", seen);
    }
    hkm_check_swmr(l, "final");
  }
  hkm_home_final();
  hkm_agent_final();
  hkm_io_final();
  hkm_stash_final();
  return (int)(hkm.errors - before);
}

// ---- Statistics ----------------------------------------------------------------------------

// Statistic ids run through the home's, then the I/O rules', then the stash
// rules', then the QoS rules' own lists.
static int io_stat_count(void) {
  int n = 0;
  while (hkm_io_stat_name(n)[0]) n++;
  return n;
}

static int stash_stat_count(void) {
  int n = 0;
  while (hkm_stash_stat_name(n)[0]) n++;
  return n;
}

long long hkm_stat(int id) {
  int io = HKM_STAT_COUNT + io_stat_count();
  int stash = io + stash_stat_count();
  if (id >= stash) return hkm_qos_stat(id - stash);
  if (id >= io) return hkm_stash_stat(id - io);
  if (id >= HKM_STAT_COUNT) return hkm_io_stat(id - HKM_STAT_COUNT);
  return id >= 0 ? hkm.stat[id] : 0;
}

const char *hkm_stat_name(int id) {
  int io = HKM_STAT_COUNT + io_stat_count();
  int stash = io + stash_stat_count();
  if (id >= stash) return hkm_qos_stat_name(id - stash);
  if (id >= io) return hkm_stash_stat_name(id - io);
  if (id >= HKM_STAT_COUNT) return hkm_io_stat_name(id - HKM_STAT_COUNT);
  return id >= 0 ? stat_names[id] : "";
}

int hkm_max_retry_wait(void) {
  return (int)hkm.stat[HKM_STAT_MAX_RETRY_WAIT];
}

void hkm_report(void) {
  for (int i = 0; i < HKM_STAT_COUNT; i++) {
    if (hkm.stat[i] != 0) printf("MODEL STAT %-28s %lld\n", stat_names[i], hkm.stat[i]);
  }
  for (int i = 0; hkm_io_stat_name(i)[0]; i++) {
    if (hkm_io_stat(i) != 0) printf("MODEL STAT %-28s %lld\n", hkm_io_stat_name(i), hkm_io_stat(i));
  }
  for (int i = 0; hkm_stash_stat_name(i)[0]; i++) {
    if (hkm_stash_stat(i) != 0)
      printf("MODEL STAT %-28s %lld\n", hkm_stash_stat_name(i), hkm_stash_stat(i));
  }
  for (int i = 0; hkm_qos_stat_name(i)[0]; i++) {
    if (hkm_qos_stat(i) != 0) printf("MODEL STAT %-28s %lld\n", hkm_qos_stat_name(i), hkm_qos_stat(i));
  }
  fflush(stdout);
}
