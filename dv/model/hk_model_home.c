// ============================================================================
// hk_model_home.c  Home rules and decision table of the reference model
// ============================================================================

#define HKM_INTERNAL
#include "hk_model.h"

#include <stdlib.h>
#include <string.h>

// ---- Small helpers -----------------------------------------------------------------

static uint64_t bit(int a) {
  return UINT64_C(1) << a;
}

static int lp64(void) {
  return hkm.num_agents > 32;
}

int hkm_set_of(int line) {
  return (int)((hkm_line_addr(line) >> 4) & (HKM_NUM_SETS - 1));
}

void hkm_field(const char *rule, const char *name, unsigned long long want,
               unsigned long long seen) {
  char e[64];
  char s[64];
  char r[96];
  if (want == seen) return;
  snprintf(e, sizeof e, "%s=%llx", name, want);
  snprintf(s, sizeof s, "%s=%llx", name, seen);
  snprintf(r, sizeof r, "%s field", rule);
  hkm_error(r, e, s);
}

static int zero4(const uint64_t *d) {
  return (d[0] | d[1] | d[2] | d[3]) == 0;
}

static void touch_set(int set) {
  for (int i = 0; i < hkm.n_touched_sets; i++) {
    if (hkm.touched_sets[i] == set) return;
  }
  if (hkm.n_touched_sets < (int)(sizeof hkm.touched_sets / sizeof hkm.touched_sets[0])) {
    hkm.touched_sets[hkm.n_touched_sets++] = set;
  }
}

// ---- Transactions -------------------------------------------------------------------

static int tx_new(void) {
  int t;
  if (hkm.free_tx < 0) {
    int cap = hkm.cap_tx ? hkm.cap_tx * 2 : 256;
    hkm.tx = (hkm_htxn *)realloc(hkm.tx, (size_t)cap * sizeof *hkm.tx);
    for (int i = cap - 1; i >= hkm.cap_tx; i--) {
      hkm.tx[i].state = H_FREE;
      hkm.tx[i].qnext = hkm.free_tx;
      hkm.tx[i].kind = -1;
      hkm.free_tx = i;
    }
    hkm.cap_tx = cap;
  }
  t = hkm.free_tx;
  hkm.free_tx = hkm.tx[t].qnext;
  memset(&hkm.tx[t], 0, sizeof hkm.tx[t]);
  hkm.tx[t].tid = -1;
  hkm.tx[t].qprev = -1;
  hkm.tx[t].qnext = -1;
  hkm.tx[t].fwd_owner = -1;
  hkm.tx[t].retry_cause = -1;
  hkm.tx[t].cls = -1;
  return t;
}

static void tx_free(int t) {
  hkm.tx[t].state = H_FREE;
  hkm.tx[t].kind = -1;
  hkm.tx[t].qnext = hkm.free_tx;
  hkm.free_tx = t;
}

static void q_append(int line, int t) {
  hkm_line *ln = &hkm.lines[line];
  hkm.tx[t].qprev = ln->qtail;
  hkm.tx[t].qnext = -1;
  if (ln->qtail >= 0) {
    hkm.tx[ln->qtail].qnext = t;
  } else {
    ln->qhead = t;
  }
  ln->qtail = t;
}

static void q_remove(int line, int t) {
  hkm_line *ln = &hkm.lines[line];
  hkm_htxn *x = &hkm.tx[t];
  if (x->qprev >= 0) {
    hkm.tx[x->qprev].qnext = x->qnext;
  } else {
    ln->qhead = x->qnext;
  }
  if (x->qnext >= 0) {
    hkm.tx[x->qnext].qprev = x->qprev;
  } else {
    ln->qtail = x->qprev;
  }
  x->qprev = -1;
  x->qnext = -1;
}

static int waiting(const hkm_htxn *t) {
  return t->state == H_PENDING || t->state == H_MUSTRETRY;
}

// ---- Directory entries ---------------------------------------------------------------

static uint64_t group_mask(int a) {
  int size = hkm.num_agents / 8;
  return ((UINT64_C(1) << size) - 1) << ((a / size) * size);
}

static uint64_t groups_of(uint64_t sh) {
  uint64_t r = 0;
  for (int a = 0; a < hkm.num_agents; a++) {
    if ((sh >> a) & 1u) r |= group_mask(a);
  }
  return r;
}

static uint64_t holders(const hkm_entry *e) {
  if (e->st == DIR_E) return bit(e->owner);
  if (e->st == DIR_S) return e->sh;
  return 0;
}

static int records(const hkm_entry *e, int a) {
  return (int)((holders(e) >> a) & 1u);
}

static void entry_clear(hkm_entry *e) {
  memset(e, 0, sizeof *e);
}

static void entry_owner(hkm_entry *e, int a) {
  entry_clear(e);
  e->st = DIR_E;
  e->owner = a;
}

// A new LP64 sharer takes the lowest free slot. With every slot in use the
// entry turns coarse, with the groups of the recorded agents and the new one.
static void sharer_add(hkm_entry *e, int a) {
  e->st = DIR_S;
  e->owner = 0;
  if (e->coarse) {
    e->sh |= group_mask(a);
    return;
  }
  if ((e->sh >> a) & 1u) return;
  if (!lp64()) {
    e->sh |= bit(a);
    return;
  }
  for (int k = 0; k < HKM_SLOTS; k++) {
    if (e->slot[k] == 0) {
      e->slot[k] = (uint8_t)(a + 1);
      e->sh |= bit(a);
      return;
    }
  }
  e->sh = groups_of(e->sh | bit(a));
  e->coarse = 1;
  memset(e->slot, 0, sizeof e->slot);
}

// A coarse entry cannot drop one agent, so it stays as it is. Other slots
// keep their places.
static void sharer_remove(hkm_entry *e, int a) {
  if (e->coarse) return;
  e->sh &= ~bit(a);
  for (int k = 0; k < HKM_SLOTS; k++) {
    if (e->slot[k] == a + 1) e->slot[k] = 0;
  }
  if (e->sh == 0) entry_clear(e);
}

static int entry_eq(const hkm_entry *a, const hkm_entry *b) {
  if (a->st != b->st) return 0;
  if (a->st == DIR_S)
    return a->sh == b->sh && a->coarse == b->coarse && memcmp(a->slot, b->slot, sizeof a->slot) == 0;
  if (a->st == DIR_E) return a->owner == b->owner;
  return 1;
}

static void entry_str(const hkm_entry *e, char *buf, size_t len) {
  if (e->st == DIR_E) {
    snprintf(buf, len, "E owner=%d", e->owner);
  } else if (e->st == DIR_S && lp64() && !e->coarse) {
    snprintf(buf, len, "S slots=%d,%d,%d,%d", e->slot[0] - 1, e->slot[1] - 1, e->slot[2] - 1,
             e->slot[3] - 1);
  } else if (e->st == DIR_S) {
    snprintf(buf, len, "S %s=%llx", e->coarse ? "coarse agents" : "sharers", (unsigned long long)e->sh);
  } else {
    snprintf(buf, len, "I");
  }
}

static void entry_set(int line, const hkm_entry *e) {
  hkm_line *ln = &hkm.lines[line];
  int set = hkm_set_of(line);
  if (ln->dir.st == DIR_I && e->st != DIR_I) hkm.set_count[set]++;
  if (ln->dir.st != DIR_I && e->st == DIR_I) {
    hkm.set_count[set]--;
    hkm_maint_left(line);
  }
  ln->dir = *e;
  if (e->st == DIR_I) entry_clear(&ln->dir);
  touch_set(set);
}

// ---- Decision table -------------------------------------------------------------------

static void dec_read_miss(hkm_dec *d, int fenced, int op, int r) {
  if (fenced) {
    d->dec = op == OP_ATOMIC ? D_FENCED_ATOMIC : D_FENCED_READ;
    d->resp_op = op == OP_ATOMIC ? OP_ATOMIC_RESULT : OP_COMP_DATA;
    d->resp_state = ST_I;
    d->compack = op != OP_ATOMIC;
    return;
  }
  d->dec = op == OP_READ_SHARED ? D_RS_MISS : D_RU_MISS;
  entry_owner(&d->entry, r);
  d->needs_way = 1;
  d->resp_op = OP_COMP_DATA;
  d->resp_state = ST_E;
  d->compack = 1;
}

static void decide_on(const hkm_htxn *t, const hkm_entry *e, hkm_dec *d) {
  int r = t->agent;
  int fenced = hkm.fenced[hkm_set_of(t->line)] > 0;

  memset(d, 0, sizeof *d);
  d->entry = *e;

  switch (t->op) {
    case OP_READ_SHARED:
      if (e->st == DIR_I) {
        dec_read_miss(d, fenced, t->op, r);
      } else if (e->st == DIR_S) {
        d->dec = D_RS_SHARED;
        sharer_add(&d->entry, r);
        d->resp_op = OP_COMP_DATA;
        d->resp_state = ST_S;
        d->compack = 1;
      } else if (e->owner == r) {
        d->dec = D_OWNER_ERR;
      } else {
        d->dec = D_RS_FWD;
        entry_clear(&d->entry);
        sharer_add(&d->entry, e->owner);
        sharer_add(&d->entry, r);
        d->snp_op = OP_SNP_FWD_SHARED;
        d->snp_to = bit(e->owner);
        d->compack = 1;
      }
      break;

    case OP_READ_UNIQUE:
    case OP_CLEAN_UNIQUE:
      // Only a pointer-mode entry proves the requester still holds its copy.
      if (t->op == OP_CLEAN_UNIQUE && e->st == DIR_S && !e->coarse && records(e, r)) {
        d->dec = D_CU_HIT;
        entry_owner(&d->entry, r);
        d->snp_op = OP_SNP_INV;
        d->snp_to = e->sh & ~bit(r);
        d->resp_op = OP_COMP;
        d->resp_after_acks = 1;
        d->compack = 1;
        break;
      }
      d->cu_as_ru = t->op == OP_CLEAN_UNIQUE;
      if (e->st == DIR_I) {
        dec_read_miss(d, fenced, t->op, r);
      } else if (e->st == DIR_S) {
        d->dec = D_RU_SHARED;
        entry_owner(&d->entry, r);
        d->snp_op = OP_SNP_INV;
        d->snp_to = e->sh & ~bit(r);
        d->resp_op = OP_COMP_DATA;
        d->resp_state = ST_E;
        d->resp_after_acks = 1;
        d->compack = 1;
      } else if (e->owner == r) {
        d->dec = D_OWNER_ERR;
        d->cu_as_ru = 0;
      } else {
        d->dec = D_RU_FWD;
        entry_owner(&d->entry, r);
        d->snp_op = OP_SNP_FWD_UNIQUE;
        d->snp_to = bit(e->owner);
        d->compack = 1;
      }
      break;

    case OP_WRITE_BACK:
      d->resp_op = OP_COMP_DBID;
      d->wdata = 1;
      if (e->st == DIR_E && e->owner == r) {
        d->dec = D_WB_OWNER;
        entry_clear(&d->entry);
      } else if (e->st == DIR_S && records(e, r)) {
        d->dec = D_WB_SHARER;
        sharer_remove(&d->entry, r);
      } else {
        d->dec = D_WB_STALE;
      }
      break;

    case OP_EVICT:
      d->resp_op = OP_COMP;
      if (e->st == DIR_E && e->owner == r) {
        d->dec = D_EV_HOLDER;
        entry_clear(&d->entry);
      } else if (e->st == DIR_S && records(e, r)) {
        d->dec = D_EV_HOLDER;
        sharer_remove(&d->entry, r);
      } else {
        d->dec = D_EV_STALE;
      }
      break;

    case OP_ATOMIC:
      if (e->st == DIR_I) {
        if (fenced) {
          dec_read_miss(d, fenced, t->op, r);
        } else {
          d->dec = D_AT_MISS;
          d->resp_op = OP_ATOMIC_RESULT;
        }
      } else {
        d->dec = D_AT_HIT;
        entry_clear(&d->entry);
        d->snp_op = OP_SNP_INV;
        d->snp_to = holders(e);
        d->resp_op = OP_ATOMIC_RESULT;
        d->resp_after_acks = 1;
      }
      break;

    default:
      d->dec = D_NONE;
      break;
  }

  if (d->dec == D_OWNER_ERR) {
    d->entry = *e;
    d->resp_op = OP_COMP;
    d->resp_err = 1;
  }
  d->changed = !entry_eq(&d->entry, e);
}

static void decide(const hkm_htxn *t, hkm_dec *d) {
  decide_on(t, &hkm.lines[t->line].dir, d);
}

static const char *dec_name(int dec) {
  static const char *const names[] = {
    "none", "ReadShared miss", "ReadShared on S", "ReadShared forward", "ReadUnique miss",
    "ReadUnique on S", "ReadUnique forward", "CleanUnique hit", "WriteBack from owner",
    "WriteBack from sharer", "stale WriteBack", "Evict", "stale Evict", "Atomic miss",
    "Atomic hit", "owner protocol error", "fenced miss", "fenced Atomic", "recall"
  };
  return (dec >= 0 && dec <= D_RECALL) ? names[dec] : "?";
}

static void count_dec(const hkm_dec *d) {
  static const int stat_of[] = {
    -1, HKM_STAT_RS_MISS, HKM_STAT_RS_SHARED, HKM_STAT_RS_FORWARD, HKM_STAT_RU_MISS,
    HKM_STAT_RU_SHARED, HKM_STAT_RU_FORWARD, HKM_STAT_CU_HIT, HKM_STAT_WB_OWNER,
    HKM_STAT_WB_SHARER, HKM_STAT_WB_STALE, HKM_STAT_EVICT, HKM_STAT_EVICT_STALE,
    HKM_STAT_ATOMIC, HKM_STAT_ATOMIC, HKM_STAT_OWNER_ERROR, HKM_STAT_FENCED_MISS,
    HKM_STAT_FENCED_MISS, HKM_STAT_VICTIMS
  };
  if (d->dec > 0 && d->dec <= D_RECALL && stat_of[d->dec] >= 0) hkm.stat[stat_of[d->dec]]++;
  if (d->cu_as_ru) hkm.stat[HKM_STAT_CU_AS_RU]++;
}

// LP64 mode changes and the requests that meet a coarse entry
static void count_coarse(const hkm_entry *pre, const hkm_dec *d) {
  int acks = hkm_popcount(d->snp_to);
  if (acks > hkm.stat[HKM_STAT_MAX_ACKS]) hkm.stat[HKM_STAT_MAX_ACKS] = acks;
  if (!pre->coarse && d->entry.coarse) hkm.stat[HKM_STAT_COARSE_CONVERSIONS]++;
  if (!pre->coarse) return;
  if (!d->entry.coarse) hkm.stat[HKM_STAT_POINTER_RETURNS]++;
  if (d->snp_op == OP_SNP_INV) hkm.stat[HKM_STAT_COARSE_INVALIDATIONS]++;
  if (d->dec == D_AT_HIT) hkm.stat[HKM_STAT_COARSE_ATOMICS]++;
  if (d->dec == D_RECALL) hkm.stat[HKM_STAT_COARSE_RECALLS]++;
  if (d->cu_as_ru) hkm.stat[HKM_STAT_CU_COARSE]++;
  if (d->dec == D_EV_HOLDER) hkm.stat[HKM_STAT_EVICT_COARSE]++;
  if (d->dec == D_WB_SHARER) hkm.stat[HKM_STAT_WB_COARSE]++;
}

// ---- Memory writes --------------------------------------------------------------------

static void mem_post(int line, const hkm_val *v, int poison, int known) {
  hkm_line *ln = &hkm.lines[line];
  hkm_pw *w;
  if (ln->n_pw == ln->cap_pw) {
    ln->cap_pw = ln->cap_pw ? ln->cap_pw * 2 : 4;
    ln->pw = (hkm_pw *)realloc(ln->pw, (size_t)ln->cap_pw * sizeof *ln->pw);
  }
  w = &ln->pw[ln->n_pw++];
  w->val = *v;
  w->poison = poison;
  w->known = known;
  ln->mem = *v;
  ln->mem_poison = poison;
  ln->mem_known = known;
  hkm_maint_posted(line);
}

// ---- Transaction progress -----------------------------------------------------------------

static void qos_released(hkm_htxn *t);

static void try_release(int ti) {
  hkm_htxn *t = &hkm.tx[ti];
  hkm_line *ln;
  if (t->state != H_ACTIVE) return;
  if (t->snp_todo || t->ack_wait || t->compack_wait || t->wdata_wait) return;
  if (t->d.resp_op != OP_NONE && (!t->resp_sent || t->resp_beats > 0)) return;
  if (t->kind == K_IO && !hkm_io_may_release(ti)) return;
  if (t->kind == K_IO && hkm_stash_hold(ti)) return;
  ln = &hkm.lines[t->line];
  if (ln->active == ti) ln->active = -1;
  if (t->tid >= 0 && hkm.tid_map[t->tid] == ti) hkm.tid_map[t->tid] = -1;
  if (t->kind == K_RECALL) hkm_maint_recall_released(t->line);
  if (t->kind == K_REQ) {
    q_remove(t->line, ti);
    if (hkm.home_req[t->agent][t->txn] == ti) hkm.home_req[t->agent][t->txn] = -1;
  }
  if (t->kind == K_IO) hkm_io_released(ti);
  qos_released(t);
  hkm_trace("home releases %s line=%llx tid=%d", dec_name(t->d.dec),
            (unsigned long long)ln->addr, t->tid);
  tx_free(ti);
}

static void claim_tid(int ti, int tid) {
  char seen[96];
  int old;
  if (tid < 0) return;
  if (tid >= HKM_NUM_TRK) {
    snprintf(seen, sizeof seen, "tid=%d", tid);
    hkm_error("tracker index", "tid below 64", seen);
    return;
  }
  old = hkm.tid_map[tid];
  if (old >= 0 && old != ti) {
    snprintf(seen, sizeof seen, "tid=%d still held by %s line=%llx", tid, dec_name(hkm.tx[old].d.dec),
             (unsigned long long)hkm_line_addr(hkm.tx[old].line));
    hkm_error("tracker index", "a free tracker", seen);
  }
  hkm.tx[ti].tid = tid;
  hkm.tid_map[tid] = ti;
}

// Every earlier request still waiting on the line must have been retried,
// because a looked-up transaction is released only after its messages left.
static int lookup_ready(int ti) {
  hkm_htxn *t = &hkm.tx[ti];
  hkm_line *ln = &hkm.lines[t->line];
  if (ln->active >= 0) {
    hkm_why("line %llx idle, tid %d (%s) still active", (unsigned long long)ln->addr,
            hkm.tx[ln->active].tid, dec_name(hkm.tx[ln->active].d.dec));
    return 0;
  }
  for (int c = ln->qhead; c >= 0 && c != ti; c = hkm.tx[c].qnext) {
    if (waiting(&hkm.tx[c]) && hkm.tx[c].credit) {
      hkm_why("credited %s from agent %d txn %d looked up first", hkm_op_name(hkm.tx[c].op),
              hkm.tx[c].agent, hkm.tx[c].txn);
      return 0;
    }
  }
  for (int c = ln->qhead; c >= 0 && c != ti; c = hkm.tx[c].qnext) {
    if (hkm.tx[c].state == H_PENDING) {
      hkm.tx[c].state = H_MUSTRETRY;
      hkm.tx[c].retry_cause = t->seq;
    }
  }
  return 1;
}

static void lookup(int ti, const hkm_dec *d, int tid, int silent) {
  hkm_htxn *t = &hkm.tx[ti];
  hkm_line *ln = &hkm.lines[t->line];
  hkm_areq *ar = &hkm.agents[t->agent].req[t->txn];
  char e[64];

  t->d = *d;
  t->pre = ln->dir;
  t->looked_cycle = hkm.cycle;
  t->state = H_ACTIVE;
  claim_tid(ti, tid);
  ln->active = ti;
  hkm.qos.held_dirty = 1;

  // Completions this request waited behind after its first Retry
  if (ar->status != AR_FREE && ar->line == t->line && ar->retried_once) {
    int wait = ln->lookups - ar->first_retry_lookups;
    if (wait > hkm.stat[HKM_STAT_MAX_RETRY_WAIT]) hkm.stat[HKM_STAT_MAX_RETRY_WAIT] = wait;
  }
  ln->lookups++;

  if (d->changed) entry_set(t->line, &d->entry);
  t->snp_todo = d->snp_to;
  t->ack_wait = 0;
  t->resp_sent = 0;
  t->resp_beats = 0;
  t->compack_wait = d->compack;
  t->wdata_wait = d->wdata;
  t->fwd_owner = -1;
  if (d->snp_op == OP_SNP_FWD_SHARED || d->snp_op == OP_SNP_FWD_UNIQUE) {
    for (int a = 0; a < hkm.num_agents; a++) {
      if ((d->snp_to >> a) & 1u) t->fwd_owner = a;
    }
  }
  count_dec(d);
  count_coarse(&t->pre, d);
  if (silent) {
    hkm.stat[HKM_STAT_SILENT_LOOKUPS]++;
  } else {
    hkm.stat[HKM_STAT_COMMITS]++;
  }
  entry_str(&ln->dir, e, sizeof e);
  hkm_trace("home looks up %s from agent %d txn=%d line=%llx: %s, entry %s, tid=%d", hkm_op_name(t->op),
            t->agent, t->txn, (unsigned long long)ln->addr, dec_name(d->dec), e, tid);
  hkm_check_cover(t->line, "commit");
  try_release(ti);
}

static void atomic_compute_from(const hkm_htxn *t, const hkm_val *base, hkm_val *out, uint64_t *old);

// ---- Rebinding a lookup ------------------------------------------------------------------
// Two waiting requests can commit the same entry, and the port shows which
// one looked up only later (its Retry, its response, a forward's fwd_id or an
// Atomic's memory write). The lookup is moved while nothing sent so far tells
// the two apart.

static int rebind_ok(int ta, int tw, hkm_dec *d2) {
  hkm_htxn *a = &hkm.tx[ta];
  hkm_htxn *w = &hkm.tx[tw];
  uint64_t sent = a->d.snp_to & ~a->snp_todo;
  if (a->kind != K_REQ || a->state != H_ACTIVE || w->kind != K_REQ || !waiting(w)) return 0;
  if (a->line != w->line || w->seq < a->seq || a->resp_sent) return 0;
  if (a->applied) {
    // An Atomic already applied fits only if the other one gives the same line.
    hkm_val va;
    hkm_val vw;
    uint64_t old;
    if (w->op != OP_ATOMIC) return 0;
    atomic_compute_from(a, &a->at_base, &va, &old);
    atomic_compute_from(w, &a->at_base, &vw, &old);
    if (!hkm_val_eq(&va, &vw)) return 0;
  }
  decide_on(w, &a->pre, d2);
  if (d2->changed != a->d.changed || !entry_eq(&d2->entry, &a->d.entry)) return 0;

  // Snoops already sent must be the other decision's too; a forward names its requester.
  if (sent) {
    if (a->d.snp_op != OP_SNP_INV || d2->snp_op != OP_SNP_INV || (sent & ~d2->snp_to)) return 0;
  }
  for (int c = a->qnext; c >= 0 && c != tw; c = hkm.tx[c].qnext) {
    if (waiting(&hkm.tx[c]) && hkm.tx[c].credit) return 0;
  }
  return 1;
}

static void rebind(int ta, int tw, const hkm_dec *d2) {
  hkm_htxn *a = &hkm.tx[ta];
  hkm_htxn *w = &hkm.tx[tw];
  hkm_line *ln = &hkm.lines[a->line];
  w->state = H_ACTIVE;
  w->d = *d2;
  w->pre = a->pre;
  w->tid = a->tid;
  w->snp_todo = d2->snp_to & ~(a->d.snp_to & ~a->snp_todo);
  w->ack_wait = a->ack_wait;
  w->fwd_owner = -1;
  if (d2->snp_op == OP_SNP_FWD_SHARED || d2->snp_op == OP_SNP_FWD_UNIQUE) {
    for (int x = 0; x < hkm.num_agents; x++) {
      if ((d2->snp_to >> x) & 1u) w->fwd_owner = x;
    }
  }
  w->dirty = a->dirty;
  w->dirty_poison = a->dirty_poison;
  w->dirty_val = a->dirty_val;
  w->applied = a->applied;
  w->at_base = a->at_base;
  w->at_old = a->at_old;
  if (a->applied) {
    hkm_val v;
    atomic_compute_from(w, &a->at_base, &v, &w->at_old);
  }
  w->at_poison = a->at_poison;
  w->at_known = a->at_known;
  w->mem_read_seen = a->mem_read_seen;
  w->resp_sent = 0;
  w->resp_beats = 0;
  w->compack_wait = d2->compack;
  w->wdata_wait = d2->wdata;
  if (a->tid >= 0 && hkm.tid_map[a->tid] == ta) hkm.tid_map[a->tid] = tw;
  ln->active = tw;
  a->state = H_MUSTRETRY;
  a->tid = -1;
  a->snp_todo = 0;
  a->ack_wait = 0;
  a->dirty = 0;
  a->applied = 0;
  for (int c = a->qnext; c >= 0 && c != tw; c = hkm.tx[c].qnext) {
    if (hkm.tx[c].state == H_PENDING) {
      hkm.tx[c].state = H_MUSTRETRY;
      hkm.tx[c].retry_cause = w->seq;
    }
  }
  hkm_trace("home moves the lookup on line %llx from agent %d txn %d to agent %d txn %d",
            (unsigned long long)ln->addr, a->agent, a->txn, w->agent, w->txn);
}

// The active lookup belongs to another waiting request: find one that fits.
static int rebind_away(int ta) {
  hkm_dec d2;
  for (int c = hkm.tx[ta].qnext; c >= 0; c = hkm.tx[c].qnext) {
    if (rebind_ok(ta, c, &d2)) {
      rebind(ta, c, &d2);
      return 1;
    }
  }
  return 0;
}

// Waiting request tw shows it looked up: take the active lookup if it fits.
static int rebind_to(int tw) {
  hkm_line *ln = &hkm.lines[hkm.tx[tw].line];
  hkm_dec d2;
  if (ln->active < 0 || !rebind_ok(ln->active, tw, &d2)) return 0;
  rebind(ln->active, tw, &d2);
  return 1;
}

// ---- Requests and answers accepted --------------------------------------------------------

static void credited_request(int ti, int a, int c);

static void home_request(int a, const hkm_hdr *h, const uint64_t *data, int line) {
  int ti = tx_new();
  hkm_htxn *t = &hkm.tx[ti];
  char seen[96];

  t->kind = K_REQ;
  t->state = H_PENDING;
  t->line = line;
  t->op = (int)h->op;
  t->agent = a;
  t->txn = (int)h->txn;
  t->credit = (int)h->credit;
  t->addr = h->addr;
  t->atom_op = h->atom_op;
  t->opnd[0] = data[0];
  t->opnd[1] = data[1];
  t->accept_cycle = hkm.cycle;
  // Agent requests are numbered from 1, because every I/O entry carries 0
  t->seq = ++hkm.accept_seq;

  if (h->op < OP_READ_SHARED || h->op > OP_ATOMIC) {
    t->kind = K_BAD;
    t->lenient = 1;
  } else if (hkm.slice >= 0 && (int)((h->addr >> 6) & 0xf) != hkm.slice) {
    t->kind = K_BAD;
  }
  if (t->kind == K_BAD) hkm.stat[HKM_STAT_BAD_REQUEST]++;

  t->qos = (int)h->qos;
  if (h->credit) credited_request(ti, a, (int)h->cls);
  // The agent may reuse a txn once it sent CompAck or WriteData, before the
  // home has them, because the network keeps no order.
  if (hkm.home_req[a][t->txn] >= 0) {
    hkm_htxn *old = &hkm.tx[hkm.home_req[a][t->txn]];
    int answered = old->state == H_ACTIVE && (old->resp_sent || old->d.resp_op == OP_NONE);
    if (!answered) {
      snprintf(seen, sizeof seen, "agent %d txn %d accepted again", a, t->txn);
      hkm_error("home request", "a txn not in use", seen);
    }
  }
  hkm.home_req[a][t->txn] = ti;
  if (t->kind == K_REQ) q_append(line, ti);
  hkm_trace("home accepts %s from agent %d txn=%d line=%llx%s", hkm_op_name(t->op), a, t->txn,
            (unsigned long long)hkm_line_addr(line), h->credit ? " credited" : "");
}

// A tracker named on another line has been given again, so the transaction
// the model binds to it was released. An agent request that has sent no
// response cannot have been, so an I/O write on its line took its lookup.
static void tid_given_again(int tid, uint64_t line_addr) {
  hkm_htxn *t;
  if (tid < 0 || tid >= HKM_NUM_TRK || hkm.tid_map[tid] < 0) return;
  t = &hkm.tx[hkm.tid_map[tid]];
  if (t->kind != K_REQ || t->state != H_ACTIVE || t->resp_sent || t->applied || t->d.needs_way) return;
  if (hkm.lines[t->line].addr == line_addr || t->looked_cycle == hkm.cycle) return;
  hkm_io_tid_reused(hkm.tid_map[tid]);
}

static int live_tx(int htid, int line) {
  int ti;
  if (htid >= HKM_NUM_TRK) return -1;
  ti = hkm.tid_map[htid];
  if (ti < 0 || hkm.tx[ti].line != line || hkm.tx[ti].state != H_ACTIVE) {
    // A lookup whose tracker is not known yet takes it from its first message.
    ti = hkm.lines[line].active;
    if (ti < 0 || hkm.tx[ti].tid >= 0 || hkm.tid_map[htid] >= 0) return -1;
    claim_tid(ti, htid);
  }
  return ti;
}

static void unexpected(const char *rule, int a, const hkm_hdr *h) {
  char seen[128];
  snprintf(seen, sizeof seen, "%s from agent %d htid=%u txn=%u addr=%llx", hkm_op_name((int)h->op), a,
           h->htid, h->txn, (unsigned long long)h->addr);
  hkm_error(rule, "a tracker waiting for it", seen);
}

static void home_snoop_answer(int a, const hkm_hdr *h, const hkm_val *v, int line) {
  int ti = live_tx((int)h->htid, line);
  hkm_htxn *t;
  if (ti < 0 || !((hkm.tx[ti].ack_wait >> a) & 1u) || hkm.tx[ti].fwd_owner >= 0) {
    unexpected("home snoop answer", a, h);
    return;
  }
  t = &hkm.tx[ti];
  t->ack_wait &= ~bit(a);
  if (!t->ack_wait && !t->snp_todo && t->pre.coarse && t->d.resp_op == OP_COMP_DATA &&
      !t->mem_read_seen)
    hkm.stat[HKM_STAT_COARSE_ACKS_BEFORE_DATA]++;
  if (h->op == OP_SNP_RESP_DATA) {
    hkm.stat[HKM_STAT_DIRTY_SNOOP_DATA]++;
    if (t->kind == K_RECALL) {
      mem_post(line, v, (int)h->poison, 1);
    } else {
      // Atomic: dirty data replaces the memory data
      t->dirty = 1;
      t->dirty_val = *v;
      t->dirty_poison = (int)h->poison;
    }
  }
  try_release(ti);
}

static void home_fwd_ack(int a, const hkm_hdr *h, const hkm_val *v, int line) {
  int ti = live_tx((int)h->htid, line);
  hkm_htxn *t;
  if (ti < 0 || hkm.tx[ti].fwd_owner != a || !((hkm.tx[ti].ack_wait >> a) & 1u) ||
      (h->op == OP_FWD_ACK_DATA && hkm.tx[ti].d.snp_op != OP_SNP_FWD_SHARED)) {
    unexpected("home forward ack", a, h);
    return;
  }
  t = &hkm.tx[ti];
  t->ack_wait &= ~bit(a);
  if (!t->compack_wait) hkm.stat[HKM_STAT_COMPACK_BEFORE_FWDACK]++;
  if (hkm.agents[t->agent].req[t->txn].status == AR_SENT) hkm.stat[HKM_STAT_ACKS_BEFORE_RESP]++;
  if (h->op == OP_FWD_ACK_DATA) mem_post(line, v, (int)h->poison, 1);
  try_release(ti);
}

static void home_comp_ack(int a, const hkm_hdr *h, int line) {
  int ti = live_tx((int)h->htid, line);
  hkm_htxn *t;
  if (ti < 0 || hkm.tx[ti].agent != a || hkm.tx[ti].txn != (int)h->txn || !hkm.tx[ti].compack_wait) {
    unexpected("home CompAck", a, h);
    return;
  }
  t = &hkm.tx[ti];
  if (t->d.resp_op != OP_NONE && !t->resp_sent) {
    unexpected("home CompAck before the response", a, h);
    return;
  }
  t->compack_wait = 0;
  try_release(ti);
}

static void home_write_data(int a, const hkm_hdr *h, const hkm_val *v, int line) {
  int ti = live_tx((int)h->htid, line);
  hkm_htxn *t;
  if (ti < 0 || hkm.tx[ti].agent != a || hkm.tx[ti].txn != (int)h->txn || !hkm.tx[ti].wdata_wait ||
      !hkm.tx[ti].resp_sent) {
    unexpected("home WriteData", a, h);
    return;
  }
  t = &hkm.tx[ti];
  t->wdata_wait = 0;
  if (h->state == ST_M) {
    int fenced = hkm.fenced[hkm_set_of(line)] > 0;
    if (t->d.dec == D_WB_OWNER || (t->d.dec == D_WB_STALE && fenced)) {
      mem_post(line, v, (int)h->poison, 1);
      hkm.stat[HKM_STAT_WB_OWNER_DIRTY]++;
    }
  }
  try_release(ti);
}

// A tracker that would take this message as its own
static int tracker_expects(int a, const hkm_hdr *h, int line) {
  int ti = h->htid < HKM_NUM_TRK ? hkm.tid_map[h->htid] : -1;
  hkm_htxn *t;
  if (ti < 0) {
    ti = hkm.lines[line].active;
    if (ti < 0 || hkm.tx[ti].tid >= 0) return 0;
  }
  t = &hkm.tx[ti];
  if (t->line != line || t->state != H_ACTIVE) return 0;
  switch (h->op) {
    case OP_SNP_RESP:
    case OP_SNP_RESP_DATA:
      return ((t->ack_wait >> a) & 1u) && t->fwd_owner < 0;
    case OP_FWD_ACK:
    case OP_FWD_ACK_DATA:
      return t->fwd_owner == a && ((t->ack_wait >> a) & 1u);
    case OP_COMP_ACK:
      return t->agent == a && t->txn == (int)h->txn && t->compack_wait;
    case OP_WRITE_DATA:
      return t->agent == a && t->txn == (int)h->txn && t->wdata_wait;
    case OP_STASH_ACK:
      return hkm_stash_expects(a, h, line);
    default:
      return 0;
  }
}

// A stray message is dropped: nothing at the home changes, so any later
// message it caused finds no rule.
static void home_stray(int a, const hkm_hdr *h, int line) {
  char seen[128];
  if (tracker_expects(a, h, line)) {
    snprintf(seen, sizeof seen, "%s from agent %d htid=%u txn=%u is expected by a live tracker",
             hkm_op_name((int)h->op), a, h->htid, h->txn);
    hkm_error("agent fault", "a message no tracker expects", seen);
    return;
  }
  hkm.stat[HKM_STAT_DROPPED_STRAYS]++;
  hkm_trace("home drops stray %s from agent %d htid=%u line=%llx", hkm_op_name((int)h->op), a,
            h->htid, (unsigned long long)hkm_line_addr(line));
}

int hkm_home_accept(hkm_event *e) {
  int a = e->src;
  int m = hkm_msg_find(a, hkm.home, &e->h, (int)e->h.beat, 1, e->data);
  hkm_msg *p;
  hkm_hdr h;
  hkm_val v;
  int line;
  int fault;

  if (m < 0) {
    hkm_why("%s from agent %d in flight", hkm_op_name((int)e->h.op), a);
    return 0;
  }
  p = &hkm.msgs[m];
  p->deliv |= 1u << e->h.beat;
  if (p->deliv != (1u << p->nbeats) - 1) return 1;
  h = p->h;
  line = p->line;
  memcpy(&v.w[0], p->data[0], sizeof p->data[0]);
  memcpy(&v.w[4], p->data[1], sizeof p->data[1]);
  fault = p->fault;
  hkm_msg_free(m);
  if (fault) {
    home_stray(a, &h, line);
    return 1;
  }

  switch (h.op) {
    case OP_SNP_RESP:
    case OP_SNP_RESP_DATA:
      home_snoop_answer(a, &h, &v, line);
      break;
    case OP_FWD_ACK:
    case OP_FWD_ACK_DATA:
      home_fwd_ack(a, &h, &v, line);
      break;
    case OP_COMP_ACK:
      home_comp_ack(a, &h, line);
      break;
    case OP_WRITE_DATA:
      home_write_data(a, &h, &v, line);
      break;
    case OP_STASH_ACK:
      hkm_stash_ack(a, &h, line);
      break;
    default:
      home_request(a, &h, v.w, line);
      break;
  }
  return 1;
}

// ---- Retry and grants -----------------------------------------------------------------------

static void grant_order_check(int c, const hkm_gq_entry *head);
static void ub_update(long long now);
static int  ring(long long n);

static void gq_push(int c, int a, int txn, long long accept) {
  hkm_qos_model *q = &hkm.qos;
  hkm_gq_entry *g;
  char seen[64];
  int total = 0;
  if (q->gq_len[c] == q->gq_cap) {
    snprintf(seen, sizeof seen, "%d entries in class %d", q->gq_len[c] + 1, c);
    hkm_error("grant queue", "at most one entry per agent request", seen);
    return;
  }
  g = &q->gq[c][(q->gq_head[c] + q->gq_len[c]) % q->gq_cap];
  g->agent = a;
  g->txn = txn;
  g->cycle = hkm.cycle;
  g->seq = ++q->retry_seq;
  g->accept = accept;
  q->gq_len[c]++;
  for (int d = 0; d < HKM_NUM_CLS; d++) total += q->gq_len[d];
  if (total > hkm.stat[HKM_STAT_MAX_GRANT_QUEUE]) hkm.stat[HKM_STAT_MAX_GRANT_QUEUE] = total;
}
static void check_plain(const char *rule, const hkm_hdr *h, const uint64_t *data) {
  hkm_field(rule, "src", 0, h->src);
  hkm_field(rule, "fwd_id", 0, h->fwd_id);
  hkm_field(rule, "fwd_txn", 0, h->fwd_txn);
  hkm_field(rule, "atom_op", 0, h->atom_op);
  hkm_field(rule, "beat", 0, h->beat);
  hkm_field(rule, "credit", 0, h->credit);
  hkm_field(rule, "qos", 0, h->qos);
  if (data && !zero4(data)) hkm_field(rule, "data", 0, 1);
}

static int home_retry(hkm_event *e) {
  int a = e->dst;
  hkm_hdr *h = &e->h;
  int ti = hkm.home_req[a][h->txn];
  hkm_htxn *t;
  hkm_areq *ar;
  const char *rule = "home Retry";
  int allowed;

  if (ti >= 0 && hkm.tx[ti].kind == K_REQ && hkm.tx[ti].state == H_ACTIVE && !rebind_away(ti))
    hkm_io_take_lookup(ti);
  if (ti < 0 || hkm.tx[ti].kind != K_REQ || !waiting(&hkm.tx[ti])) {
    hkm_why("a request from agent %d txn %u waiting for a tracker", a, h->txn);
    return 0;
  }
  t = &hkm.tx[ti];
  if (t->credit) {
    char seen[96];
    snprintf(seen, sizeof seen, "Retry to agent %d txn %d sent with a credit", a, t->txn);
    hkm_error(rule, "a tracker for every credited request", seen);
  }
  check_plain(rule, h, e->data);
  hkm_field(rule, "dst", (unsigned)a, h->dst);
  hkm_field(rule, "htid", 0, h->htid);
  hkm_field(rule, "state", 0, h->state);
  hkm_field(rule, "poison", 0, h->poison);
  hkm_field(rule, "err", 0, h->err);
  if (h->addr != t->addr) hkm_field(rule, "addr", hkm_line_addr(t->line) << 6, h->addr);

  // The class is the map's at acceptance, or a later map's
  allowed = hkm_qos_class_set(t->qos, t->accept_cycle);
  if (!((allowed >> h->cls) & 1)) {
    char want[64];
    char seen[96];
    snprintf(want, sizeof want, "cls in mask %x (qos %d)", allowed, t->qos);
    snprintf(seen, sizeof seen, "cls=%u to agent %d txn %d", h->cls, a, t->txn);
    hkm_error("home Retry class", want, seen);
  }

  ar = &hkm.agents[a].req[t->txn];
  if (ar->status != AR_FREE && !ar->retried_once) {
    ar->retried_once = 1;
    ar->first_retry_lookups = hkm.lines[t->line].lookups;
    ar->first_retry_cycle = hkm.cycle;
  }
  gq_push((int)h->cls, a, t->txn, t->accept_cycle);
  q_remove(t->line, ti);
  hkm.home_req[a][t->txn] = -1;
  tx_free(ti);
  hkm.stat[HKM_STAT_RETRIES]++;
  hkm.qos.stat[HKM_QS_RETRIES + (int)h->cls]++;
  hkm_qos_retry_counted((int)h->cls);
  hkm_msg_sent(hkm.home, a, h, hkm_line_get(h->addr >> 6), e->data);
  hkm_trace("home retries agent %d txn=%u class %u", a, h->txn, h->cls);
  return 1;
}

static int home_grant(hkm_event *e) {
  int a = e->dst;
  hkm_hdr *h = &e->h;
  hkm_qos_model *q = &hkm.qos;
  const char *rule = "home CreditGrant";
  int c = (int)h->cls;
  hkm_gq_entry head;
  int k;
  if (q->gq_len[c] == 0) {
    hkm_why("a grant of class %d owed before CreditGrant to agent %d", c, a);
    return 0;
  }
  head = q->gq[c][q->gq_head[c]];
  if (head.agent != a) {
    hkm_why("CreditGrant of class %d to agent %d at the head of its queue", c, head.agent);
    return 0;
  }
  grant_order_check(c, &head);
  if (q->part_set) {
    ub_update(hkm.cycle);
    q->gsent[c][ring(hkm.cycle)]++;
  }
  q->gq_head[c] = (q->gq_head[c] + 1) % q->gq_cap;
  q->gq_len[c]--;

  // Promised to the agent until a credited request of this class spends it
  k = (q->grant_head[a][c] + q->unspent[a][c]) % 16;
  q->grant_cycle[a][c][k] = hkm.cycle;
  q->grant_accept[a][c][k] = head.accept;
  q->unspent[a][c]++;
  q->held_dirty = 1;
  hkm.stat[HKM_STAT_GRANTS]++;
  q->stat[HKM_QS_GRANTS + c]++;
  check_plain(rule, h, e->data);
  hkm_field(rule, "dst", (unsigned)a, h->dst);
  hkm_field(rule, "txn", 0, h->txn);
  hkm_field(rule, "htid", 0, h->htid);
  hkm_field(rule, "addr", 0, h->addr);
  hkm_field(rule, "state", 0, h->state);
  hkm_field(rule, "poison", 0, h->poison);
  hkm_field(rule, "err", 0, h->err);
  hkm_msg_sent(hkm.home, a, h, hkm_line_get(h->addr >> 6), e->data);
  hkm_trace("home grants agent %d class %d", a, c);
  return 1;
}

// ---- QoS partition -------------------------------------------------------------------------------

static void stat_max(int id, long long v) {
  if (v > hkm.qos.stat[id]) hkm.qos.stat[id] = v;
}

// The oldest grant of agent a in class c is spent; its acquisition bound
// and port cycle are returned
static long long grant_spend(int a, int c, long long *accept) {
  hkm_qos_model *q = &hkm.qos;
  int k = q->grant_head[a][c];
  long long cyc = q->grant_cycle[a][c][k];
  *accept = q->grant_accept[a][c][k];
  q->grant_head[a][c] = (k + 1) % 16;
  q->unspent[a][c]--;
  q->held_dirty = 1;
  return cyc;
}

// A credited request spends an unspent grant of its class. Without one it is
// a protocol error answered with Comp err, and the agent's lowest class with
// an unspent grant loses one, so that tracker is free again.
static void credited_request(int ti, int a, int c) {
  hkm_qos_model *q = &hkm.qos;
  hkm_htxn *t = &hkm.tx[ti];
  hkm_areq *ar = &hkm.agents[a].req[t->txn];
  long long accept;
  long long sent;
  if (t->kind != K_REQ) return;
  if (q->unspent[a][c] > 0) {
    sent = grant_spend(a, c, &accept);
    t->cls = c;
    t->acq_lb = accept;
    stat_max(HKM_QS_G2R + c, hkm.cycle - sent);
    stat_max(HKM_QS_MAX_G2R, hkm.cycle - sent);
    if (ar->status != AR_FREE && ar->retried_once) stat_max(HKM_QS_WAIT + c, hkm.cycle - ar->first_retry_cycle);
    return;
  }
  t->kind = K_BAD;
  t->credit_err = 1;
  q->stat[HKM_QS_CREDIT_ERR]++;
  hkm.stat[HKM_STAT_BAD_REQUEST]++;
  for (int d = 0; d < HKM_NUM_CLS; d++) {
    if (q->unspent[a][d] == 0) continue;
    grant_spend(a, d, &accept);
    q->stat[HKM_QS_CREDIT_PAID]++;
    hkm_trace("home: credited request of class %d from agent %d spends a class %d grant", c, a, d);
    break;
  }
  hkm_trace("home: credited request of class %d from agent %d txn %d without a grant", c, a, t->txn);
}

// Classes a request may belong to. Map writes registered after the first
// look all ended in or after its acceptance cycle, so they only add.
static int tx_cls_mask(hkm_htxn *t) {
  const hkm_qos_model *q = &hkm.qos;
  if (t->kind != K_REQ) return 0;
  if (t->cls >= 0) return 1 << t->cls;
  if (t->cls_regs == 0) {
    t->cls_mask = hkm_qos_class_set(t->qos, t->accept_cycle);
  } else {
    for (int i = t->cls_regs; i < q->n_regs; i++) {
      t->cls_mask |= 1 << ((q->regs[i].map >> (2 * (t->qos & 0xf))) & 3u);
    }
  }
  t->cls_regs = q->n_regs;
  return t->cls_mask;
}

// Releases stay in the upper bound for a slack, because the tracker is
// freed some cycles after the last message; a write waits for the buffer.
#define QOS_REL_SLACK       64
#define QOS_REL_SLACK_WRITE 4096

static void qos_released(hkm_htxn *t) {
  hkm_qos_model *q = &hkm.qos;
  int mask;
  if (t->kind == K_REQ || t->kind == K_IO || t->kind == K_RECALL) {
    hkm_qos_released(t->line, t->qos, t->accept_cycle);
  }
  if (t->kind != K_REQ) return;
  if (t->cls >= 0) {
    stat_max(HKM_QS_LIFE + t->cls, hkm.cycle - t->accept_cycle);
  } else {
    mask = tx_cls_mask(t);
    for (int c = 0; c < HKM_NUM_CLS; c++) {
      if (mask == (1 << c)) stat_max(HKM_QS_LIFE + c, hkm.cycle - t->accept_cycle);
    }
  }
  stat_max(HKM_QS_MAX_LIFE, hkm.cycle - t->accept_cycle);
  if (!q->part_set) return;
  mask = tx_cls_mask(t);
  for (int c = 0; c < HKM_NUM_CLS; c++) {
    if (!((mask >> c) & 1)) continue;
    if (q->rel_n[c] == q->rel_cap[c]) {
      q->rel_cap[c] = q->rel_cap[c] ? 2 * q->rel_cap[c] : 64;
      q->rel[c] = (long long *)realloc(q->rel[c], (size_t)q->rel_cap[c] * sizeof *q->rel[c]);
    }
    q->rel[c][q->rel_n[c]++] =
        hkm.cycle + (t->op == OP_WRITE_BACK || t->op == OP_ATOMIC ? QOS_REL_SLACK_WRITE : QOS_REL_SLACK);
  }
  q->held_dirty = 1;
}

static int ring(long long n) {
  return (int)(((n % HKM_UB_RING) + HKM_UB_RING) % HKM_UB_RING);
}

// Upper bound of the trackers held by each class's agent requests: every
// request accepted and not retried, the grants not spent, and releases inside
// their slack. Kept per cycle for the grant order check.
static void ub_update(long long now) {
  hkm_qos_model *q = &hkm.qos;
  int ub[HKM_NUM_CLS] = {0, 0, 0, 0};
  long long from;
  for (int c = 0; c < HKM_NUM_CLS; c++) {
    int n = 0;
    for (int i = 0; i < q->rel_n[c]; i++) {
      if (q->rel[c][i] >= now) q->rel[c][n++] = q->rel[c][i];
    }
    q->rel_n[c] = n;
    ub[c] = n;
    for (int a = 0; a < hkm.num_agents; a++) ub[c] += q->unspent[a][c];
  }
  for (int i = 0; i < hkm.cap_tx; i++) {
    int mask;
    if (hkm.tx[i].state == H_FREE || hkm.tx[i].kind != K_REQ) continue;
    mask = tx_cls_mask(&hkm.tx[i]);
    for (int c = 0; c < HKM_NUM_CLS; c++) ub[c] += (mask >> c) & 1;
  }
  if (now == q->ub_cycle) {
    for (int c = 0; c < HKM_NUM_CLS; c++) q->ub[c][ring(now)] = ub[c];
    return;
  }
  from = q->ub_cycle < 0 || now - q->ub_cycle > HKM_UB_RING ? now - HKM_UB_RING + 1 : q->ub_cycle + 1;
  for (long long n = from; n < now; n++) {
    for (int c = 0; c < HKM_NUM_CLS; c++) {
      q->ub[c][ring(n)] = q->ub_cycle >= 0 ? q->ub[c][ring(q->ub_cycle)] : ub[c];
      q->gsent[c][ring(n)] = 0;
    }
  }
  for (int c = 0; c < HKM_NUM_CLS; c++) {
    q->ub[c][ring(now)] = ub[c];
    q->gsent[c][ring(now)] = 0;
  }
  q->ub_cycle = now;
}

// Register values a decision in a cycle from from to to may have used: those
// of writes that ended two cycles before from, or later
static void part_range(int c, long long from, long long to, int *min_reserve, int *max_limit) {
  const hkm_qos_model *q = &hkm.qos;
  int r = q->regs[0].reserve[c];
  int l = q->regs[0].limit[c];
  *min_reserve = 1 << 20;
  *max_limit = 0;
  for (int i = 0; i < q->n_regs; i++) {
    if (q->regs[i].cycle <= from - 2) {
      r = q->regs[i].reserve[c];
      l = q->regs[i].limit[c];
    } else if (q->regs[i].cycle < to) {
      if (q->regs[i].reserve[c] < *min_reserve) *min_reserve = q->regs[i].reserve[c];
      if (q->regs[i].limit[c] > *max_limit) *max_limit = q->regs[i].limit[c];
    }
  }
  if (r < *min_reserve) *min_reserve = r;
  if (l > *max_limit) *max_limit = l;
}

// A grant to class c while class d has an older queue head is an error when
// d kept a tracker for certain in every cycle the grant may have been
// decided in: d's reserve was above every upper bound of what d's agent
// requests held. Grants of d that reached the port after such a cycle may
// have been promised before it, so they count in its bound. Eligibility
// through shared trackers needs the free count, which the ports do not
// show, so it is not checked.
static void grant_order_check(int c, const hkm_gq_entry *head) {
  hkm_qos_model *q = &hkm.qos;
  long long from = head->accept + 1;
  long long to = hkm.cycle;
  if (!q->part_set || to - from >= HKM_UB_RING) return;
  ub_update(to);
  for (int d = 0; d < HKM_NUM_CLS; d++) {
    int min_reserve;
    int max_limit;
    int kept = 1;
    const hkm_gq_entry *dh;
    if (d == c || q->gq_len[d] == 0) continue;
    dh = &q->gq[d][q->gq_head[d]];
    if (dh->seq > head->seq) continue;
    part_range(d, from, to, &min_reserve, &max_limit);
    for (long long n = to, later = 0; n >= from && kept; n--) {
      if (q->ub[d][ring(n)] + later >= min_reserve) kept = 0;
      later += q->gsent[d][ring(n)];
    }
    if (kept) {
      char seen[160];
      snprintf(seen, sizeof seen,
               "class %d grant to agent %d while class %d (reserve %d) kept a tracker for its older head "
               "agent %d", c, head->agent, d, min_reserve, dh->agent);
      hkm_error("home CreditGrant order", "the oldest head among the eligible classes", seen);
    }
  }
}

// Lower bound of the trackers each class's agent requests hold: grants not
// spent, credited requests not released and uncredited ones whose response
// has gone. After the latest of these was taken every one was held, and it
// was taken under a limit in effect since the earliest cycle it can have
// been taken in.
static void held_check(void) {
  hkm_qos_model *q = &hkm.qos;
  int lb[HKM_NUM_CLS] = {0, 0, 0, 0};
  long long acq[HKM_NUM_CLS] = {0, 0, 0, 0};
  for (int c = 0; c < HKM_NUM_CLS; c++) acq[c] = -(1LL << 40);
  for (int a = 0; a < hkm.num_agents; a++) {
    for (int c = 0; c < HKM_NUM_CLS; c++) {
      for (int k = 0; k < q->unspent[a][c]; k++) {
        long long x = q->grant_accept[a][c][(q->grant_head[a][c] + k) % 16];
        lb[c]++;
        if (x > acq[c]) acq[c] = x;
      }
    }
  }
  for (int i = 0; i < hkm.cap_tx; i++) {
    hkm_htxn *t = &hkm.tx[i];
    int c;
    if (t->state == H_FREE || t->kind != K_REQ) continue;
    if (t->credit && t->cls >= 0) {
      c = t->cls;
      if (t->acq_lb > acq[c]) acq[c] = t->acq_lb;
    } else if (!t->credit && t->state == H_ACTIVE && t->resp_sent) {
      int mask = tx_cls_mask(t);
      if (mask & (mask - 1)) continue;
      c = __builtin_ctz((unsigned)mask);
      if (t->accept_cycle > acq[c]) acq[c] = t->accept_cycle;
    } else {
      continue;
    }
    lb[c]++;
  }
  for (int c = 0; c < HKM_NUM_CLS; c++) {
    int min_reserve;
    int max_limit;
    if (lb[c] == 0) continue;
    part_range(c, acq[c], hkm.cycle, &min_reserve, &max_limit);
    if (lb[c] <= max_limit) {
      q->over_limit[c] = 0;
    } else if (!q->over_limit[c]) {
      char seen[128];
      q->over_limit[c] = 1;
      char want[64];
      snprintf(want, sizeof want, "class %d holding at most its limit %d", c, max_limit);
      snprintf(seen, sizeof seen, "at least %d trackers held by class %d agent requests", lb[c], c);
      hkm_error("partition limit", want, seen);
    }
  }
}

static void qos_end_cycle(void) {
  hkm_qos_model *q = &hkm.qos;
  if (!q->part_set) {
    const hkm_qos_regs *r = hkm_qos_now();
    for (int c = 0; c < HKM_NUM_CLS; c++) {
      if (r->reserve[c] != 0 || r->limit[c] != HKM_GEN_TRK) q->part_set = 1;
    }
    if (!q->part_set) return;
  }
  ub_update(hkm.cycle);
  if (q->held_dirty) held_check();
  q->held_dirty = 0;
}
// ---- Atomics -------------------------------------------------------------------------------

static uint64_t atomic_op(unsigned op, uint64_t old, uint64_t operand, uint64_t swap) {
  switch (op) {
    case ATOM_ADD:  return old + operand;
    case ATOM_SWAP: return operand;
    case ATOM_CAS:  return old == operand ? swap : old;
    case ATOM_SMIN: return (int64_t)operand < (int64_t)old ? operand : old;
    case ATOM_SMAX: return (int64_t)operand > (int64_t)old ? operand : old;
    case ATOM_UMIN: return operand < old ? operand : old;
    case ATOM_UMAX: return operand > old ? operand : old;
    default:        return old;
  }
}

// Apply the operation once every holder has answered. observed is the poison
// of the event that shows the result (AtomicResult or the memory write).
static void atomic_compute_from(const hkm_htxn *t, const hkm_val *base, hkm_val *out, uint64_t *old) {
  int word = (int)((t->addr >> 3) & 7);
  *out = *base;
  *old = out->w[word];
  out->w[word] = atomic_op(t->atom_op, out->w[word], t->opnd[0], t->opnd[1]);
}

static void atomic_compute(const hkm_htxn *t, hkm_val *out, uint64_t *old) {
  atomic_compute_from(t, t->dirty ? &t->dirty_val : &hkm.lines[t->line].cur, out, old);
}

static void atomic_apply(int ti, int observed) {
  hkm_htxn *t = &hkm.tx[ti];
  hkm_line *ln = &hkm.lines[t->line];
  int poison = t->dirty ? t->dirty_poison : ln->mem_poison;
  int known = t->dirty ? 1 : ln->cur_known;
  hkm_val base;
  char seen[96];

  if (observed && !poison) {
    if (ln->rd_err_credit > 0) {
      ln->rd_err_credit--;
      poison = 1;
      known = 0;
    } else {
      snprintf(seen, sizeof seen, "poisoned Atomic result on line %llx", (unsigned long long)ln->addr);
      hkm_error("home Atomic poison", "poison only after a memory read error", seen);
    }
  } else if (!observed && poison) {
    snprintf(seen, sizeof seen, "unpoisoned Atomic result on line %llx", (unsigned long long)ln->addr);
    hkm_error("home Atomic poison", "poison from the line", seen);
  }
  t->at_base = t->dirty ? t->dirty_val : ln->cur;
  atomic_compute(t, &base, &t->at_old);
  t->applied = 1;
  t->at_poison = poison;
  t->at_known = known;
  ln->cur = base;
  ln->cur_known = known;
  mem_post(t->line, &base, poison, known);
  hkm_trace("home applies Atomic op=%u line=%llx word=%d old=%llx", t->atom_op,
            (unsigned long long)ln->addr, (int)((t->addr >> 3) & 7), (unsigned long long)t->at_old);
}

// ---- Responses ------------------------------------------------------------------------------

static void data_check(const char *rule, const hkm_val *want, int beat, const uint64_t *data) {
  char e[80];
  char s[80];
  if (hkm_beat_eq(want, beat, data)) return;
  hkm_beat_str(&want->w[beat * 4], e, sizeof e);
  hkm_beat_str(data, s, sizeof s);
  hkm_error(rule, e, s);
}

static int data_poison_ok(const char *rule, hkm_line *ln, int want, int seen_poison) {
  char seen[96];
  if (seen_poison && !want) {
    if (ln->rd_err_credit > 0) {
      ln->rd_err_credit--;
      return 1;
    }
    snprintf(seen, sizeof seen, "poison=1 on line %llx", (unsigned long long)ln->addr);
    hkm_error(rule, "poison only from the line or a memory read error", seen);
  } else if (!seen_poison && want) {
    snprintf(seen, sizeof seen, "poison=0 on poisoned line %llx", (unsigned long long)ln->addr);
    hkm_error(rule, "poison=1", seen);
  }
  return seen_poison;
}

static int home_response(hkm_event *e) {
  int a = e->dst;
  hkm_hdr *h = &e->h;
  int ti = hkm.home_req[a][h->txn];
  hkm_htxn *t;
  hkm_line *ln;
  hkm_msg *p;
  int m;
  char rule[64];
  char seen[128];

  if (ti < 0) {
    hkm_why("a request from agent %d txn %u at the home", a, h->txn);
    return 0;
  }
  t = &hkm.tx[ti];
  snprintf(rule, sizeof rule, "home %s", hkm_op_name((int)h->op));

  // Error stimuli without a tracker
  if (t->kind == K_BAD) {
    if (h->op != OP_COMP || !h->err) {
      snprintf(seen, sizeof seen, "%s err=%u to agent %d txn %u", hkm_op_name((int)h->op), h->err, a, h->txn);
      hkm_error(rule, "Comp err=1 for a bad request", seen);
    }
    check_plain(rule, h, e->data);
    hkm_field(rule, "dst", (unsigned)a, h->dst);
    hkm_field(rule, "state", 0, h->state);
    hkm_field(rule, "poison", 0, h->poison);
    hkm_field(rule, "cls", 0, h->cls);
    if (t->credit_err && h->addr != t->addr) hkm_field(rule, "addr", t->addr, h->addr);
    hkm.home_req[a][h->txn] = -1;
    tx_free(ti);
    hkm_msg_sent(hkm.home, a, h, hkm_line_get(h->addr >> 6), e->data);
    return 1;
  }

  // A response from a tracker other than the one bound to this request shows
  // that the bound lookup was an I/O operation's, whose memory write may
  // still be held at the memory port.
  if (t->kind == K_REQ && t->state == H_ACTIVE && !t->resp_sent && t->tid >= 0 &&
      t->tid != (int)h->htid && hkm_io_take_lookup(ti))
    t = &hkm.tx[ti];

  // A lookup that changed nothing shows first in its response.
  if (waiting(t) && rebind_to(ti)) t = &hkm.tx[ti];
  if (waiting(t)) {
    hkm_dec d;
    if (!lookup_ready(ti)) return 0;
    decide(t, &d);
    if (d.changed) {
      char want[64];
      entry_str(&d.entry, want, sizeof want);
      hkm_why("commit of %s for %s before its response", want, dec_name(d.dec));
      return 0;
    }
    if (t->state == H_MUSTRETRY) {
      snprintf(seen, sizeof seen, "%s to agent %d txn %d after a later request on its line committed",
               hkm_op_name((int)h->op), a, t->txn);
      hkm_error(rule, "Retry", seen);
    }
    lookup(ti, &d, (int)h->htid, 1);
    if (hkm.tx[ti].state != H_ACTIVE || hkm.home_req[a][h->txn] != ti) {
      hkm_why("internal: released at lookup");
      return 0;
    }
  }
  if (t->state != H_ACTIVE) {
    hkm_why("an active transaction for agent %d txn %u", a, h->txn);
    return 0;
  }
  if (t->resp_sent) {
    snprintf(seen, sizeof seen, "second %s to agent %d txn %d", hkm_op_name((int)h->op), a, t->txn);
    hkm_error(rule, "one response per request", seen);
    return 1;
  }
  if (t->d.resp_after_acks && (t->snp_todo || t->ack_wait)) {
    hkm_why("every snoop answered before %s (waiting for agents %llx)", hkm_op_name((int)h->op),
            (unsigned long long)(t->snp_todo | t->ack_wait));
    return 0;
  }
  if ((int)h->op != t->d.resp_op) {
    snprintf(seen, sizeof seen, "%s for %s (%s)", hkm_op_name((int)h->op), hkm_op_name(t->op),
             dec_name(t->d.dec));
    hkm_error(rule, t->d.resp_op ? hkm_op_name(t->d.resp_op) : "no response", seen);
  }
  if (t->tid < 0) claim_tid(ti, (int)h->htid);
  ln = &hkm.lines[t->line];
  if (h->op == OP_COMP_DATA && ln->cur_known && !hkm_beat_eq(&ln->cur, (int)h->beat, e->data))
    hkm_io_explain(t->line, (int)h->beat, e->data);
  if (h->op == OP_ATOMIC_RESULT && t->d.dec != D_FENCED_ATOMIC && !t->applied && !t->dirty && !h->poison) {
    hkm_val v;
    uint64_t old;
    atomic_compute(t, &v, &old);
    if (e->data[0] != old) hkm_io_explain_word(t->line, (int)((t->addr >> 3) & 7), e->data[0]);
  }

  // Header
  hkm_field(rule, "src", 0, h->src);
  hkm_field(rule, "dst", (unsigned)a, h->dst);
  hkm_field(rule, "htid", (unsigned)t->tid, h->htid);
  if (h->addr != t->addr) hkm_field(rule, "addr", hkm_line_addr(t->line) << 6, h->addr);
  hkm_field(rule, "fwd_id", 0, h->fwd_id);
  hkm_field(rule, "fwd_txn", 0, h->fwd_txn);
  hkm_field(rule, "atom_op", 0, h->atom_op);
  hkm_field(rule, "credit", 0, h->credit);
  hkm_field(rule, "qos", 0, h->qos);
  hkm_field(rule, "cls", 0, h->cls);
  hkm_field(rule, "err", (unsigned)t->d.resp_err, h->err);
  hkm_field(rule, "state", h->op == OP_COMP_DATA ? (unsigned)t->d.resp_state : 0, h->state);

  m = hkm_msg_sent(hkm.home, a, h, t->line, e->data);
  p = &hkm.msgs[m];
  p->tx = ti;
  t->resp_sent = 1;
  t->resp_beats = hkm_nbeats((int)h->op) - 1;

  switch (h->op) {
    case OP_COMP_DATA: {
      int fenced_read = t->d.dec == D_FENCED_READ;
      int poison = data_poison_ok(rule, ln, fenced_read || ln->mem_poison, (int)h->poison);
      p->has_exp = 1;
      p->exp_any = poison || !ln->cur_known;
      memcpy(p->exp, ln->cur.w, sizeof p->exp);
      if (!p->exp_any) {
        snprintf(rule, sizeof rule, "home CompData data beat %u", h->beat);
        data_check(rule, &ln->cur, (int)h->beat, e->data);
      }
      if (poison) hkm.stat[HKM_STAT_POISONED_RESP]++;
      break;
    }
    case OP_ATOMIC_RESULT:
      if (t->d.dec == D_FENCED_ATOMIC) {
        hkm_field(rule, "poison", 1, h->poison);
        if (!zero4(e->data)) hkm_field(rule, "data", 0, 1);
      } else {
        if (!t->applied) atomic_apply(ti, (int)h->poison);
        hkm_field(rule, "poison", (unsigned)t->at_poison, h->poison);
        if (!h->poison && e->data[0] != t->at_old) hkm_field(rule, "old word", t->at_old, e->data[0]);
        if (e->data[1] | e->data[2] | e->data[3]) hkm_field(rule, "data[255:64]", 0, 1);
      }
      if (h->poison) hkm.stat[HKM_STAT_POISONED_RESP]++;
      break;
    default:
      hkm_field(rule, "poison", 0, h->poison);
      if (!zero4(e->data)) hkm_field(rule, "data", 0, 1);
      hkm_field(rule, "beat", 0, h->beat);
      break;
  }
  hkm_trace("home sends %s to agent %d txn=%u tid=%d", hkm_op_name((int)h->op), a, h->txn, t->tid);
  try_release(ti);
  return 1;
}

// ---- Snoops -------------------------------------------------------------------------------

static int home_snoop(hkm_event *e) {
  int a = e->dst;
  hkm_hdr *h = &e->h;
  int line = hkm_line_get(h->addr >> 6);
  int ti = live_tx((int)h->htid, line);
  hkm_htxn *t;
  char rule[64];

  if (ti >= 0 && !((hkm.tx[ti].snp_todo >> a) & 1u) && hkm.tx[ti].kind == K_REQ) {
    // The snoop may show that another waiting request looked up.
    for (int c = hkm.tx[ti].qnext; c >= 0; c = hkm.tx[c].qnext) {
      hkm_dec d2;
      if (rebind_ok(ti, c, &d2) && (int)h->op == d2.snp_op && ((d2.snp_to >> a) & 1u) &&
          (d2.snp_op == OP_SNP_INV || (hkm.tx[c].agent == (int)h->fwd_id && hkm.tx[c].txn == (int)h->fwd_txn))) {
        rebind(ti, c, &d2);
        ti = c;
        break;
      }
    }
  }
  if (ti < 0 || !((hkm.tx[ti].snp_todo >> a) & 1u) || (int)h->op != hkm.tx[ti].d.snp_op) {
    int io = hkm_io_snoop_bind(line, a, h);
    if (io >= 0) ti = io;
  }
  if (ti < 0 || !((hkm.tx[ti].snp_todo >> a) & 1u)) {
    if (hkm_maint_snoop_fix(e)) return home_snoop(e);
    hkm_why("a transaction with tid %u on line %llx that snoops agent %d", h->htid,
            (unsigned long long)(h->addr >> 6), a);
    return 0;
  }
  if ((h->op == OP_SNP_FWD_SHARED || h->op == OP_SNP_FWD_UNIQUE) &&
      (hkm.tx[ti].agent != (int)h->fwd_id || hkm.tx[ti].txn != (int)h->fwd_txn) &&
      h->fwd_id < (unsigned)hkm.num_agents && h->fwd_txn < HKM_NUM_TXN) {
    int tw = hkm.home_req[h->fwd_id][h->fwd_txn];
    if (tw >= 0 && hkm.tx[tw].line == line && rebind_to(tw)) ti = tw;
  }
  t = &hkm.tx[ti];
  snprintf(rule, sizeof rule, "home %s", hkm_op_name((int)h->op));
  if ((int)h->op != t->d.snp_op) {
    char seen[96];
    snprintf(seen, sizeof seen, "%s to agent %d for %s", hkm_op_name((int)h->op), a, dec_name(t->d.dec));
    hkm_error(rule, hkm_op_name(t->d.snp_op), seen);
  }
  hkm_field(rule, "src", 0, h->src);
  hkm_field(rule, "dst", (unsigned)a, h->dst);
  hkm_field(rule, "txn", 0, h->txn);
  hkm_field(rule, "addr", hkm_line_addr(line) << 6, h->addr);
  if (h->op == OP_SNP_FWD_SHARED || h->op == OP_SNP_FWD_UNIQUE) {
    hkm_field(rule, "fwd_id", (unsigned)t->agent, h->fwd_id);
    hkm_field(rule, "fwd_txn", (unsigned)t->txn, h->fwd_txn);
  } else {
    hkm_field(rule, "fwd_id", 0, h->fwd_id);
    hkm_field(rule, "fwd_txn", 0, h->fwd_txn);
  }
  hkm_field(rule, "state", 0, h->state);
  hkm_field(rule, "atom_op", 0, h->atom_op);
  hkm_field(rule, "beat", 0, h->beat);
  hkm_field(rule, "poison", 0, h->poison);
  hkm_field(rule, "credit", 0, h->credit);
  hkm_field(rule, "qos", 0, h->qos);
  hkm_field(rule, "cls", 0, h->cls);
  hkm_field(rule, "err", 0, h->err);
  if (!zero4(e->data)) hkm_field(rule, "data", 0, 1);

  t->snp_todo &= ~bit(a);
  t->ack_wait |= bit(a);
  hkm_msg_sent(hkm.home, a, h, line, e->data);
  hkm_trace("home sends %s to agent %d line=%llx tid=%u", hkm_op_name((int)h->op), a,
            (unsigned long long)hkm_line_addr(line), h->htid);
  return 1;
}

// ---- Home sends ------------------------------------------------------------------------------

int hkm_home_send(hkm_event *e) {
  hkm_hdr *h = &e->h;
  int a = e->dst;
  char seen[96];

  // Second beat of a home data message
  if (hkm_nbeats((int)h->op) == 2) {
    int m = hkm_msg_find(hkm.home, a, h, (int)h->beat, 0, NULL);
    if (m >= 0 && hkm.msgs[m].sent) {
      hkm_msg *p = &hkm.msgs[m];
      char rule[48];
      p->sent |= 1u << h->beat;
      memcpy(p->data[h->beat], e->data, sizeof p->data[0]);
      if (p->has_exp && !p->exp_any && memcmp(p->exp[h->beat], e->data, sizeof e->data) != 0 &&
          h->op == OP_COMP_DATA && hkm_io_explain(p->line, (int)h->beat, e->data) &&
          hkm_beat_eq(&hkm.lines[p->line].cur, 1 - (int)h->beat, p->data[1 - h->beat])) {
        memcpy(p->exp, hkm.lines[p->line].cur.w, sizeof p->exp);
      }
      if (p->has_exp && !p->exp_any && memcmp(p->exp[h->beat], e->data, sizeof e->data) != 0) {
        hkm_val want;
        memcpy(want.w, p->exp, sizeof want.w);
        snprintf(rule, sizeof rule, "home %s data beat %u", hkm_op_name((int)h->op), h->beat);
        data_check(rule, &want, (int)h->beat, e->data);
      }
      if (p->tx >= 0 && hkm.tx[p->tx].state == H_ACTIVE) {
        hkm.tx[p->tx].resp_beats--;
        try_release(p->tx);
      }
      return 1;
    }
  }

  // Every other message but an error Comp names the tracker that sends it
  if (h->op != OP_RETRY && h->op != OP_CREDIT_GRANT && !h->err)
    tid_given_again((int)h->htid, h->addr >> 6);

  switch (h->op) {
    case OP_RETRY:
      return home_retry(e);
    case OP_CREDIT_GRANT:
      return home_grant(e);
    case OP_COMP:
    case OP_COMP_DBID:
    case OP_COMP_DATA:
    case OP_ATOMIC_RESULT:
      return home_response(e);
    case OP_SNP_INV:
    case OP_SNP_FWD_SHARED:
    case OP_SNP_FWD_UNIQUE:
    case OP_SNP_COPY:
      return home_snoop(e);
    case OP_STASH_DATA:
      return hkm_stash_data(e);
    default:
      snprintf(seen, sizeof seen, "%s (opcode %u) to agent %d", hkm_op_name((int)h->op), h->op, a);
      hkm_error("home message", "a message the home may send", seen);
      return 1;
  }
}

// ---- Commits and victims ----------------------------------------------------------------------

// ---- LP64 sharer field ------------------------------------------------------------
// Pointer mode: mode bit 0, slot k's agent in bits 7k+5:7k and its valid bit
// at 7k+6. Coarse mode: mode bit 1, group g in bit g, agents 8g to 8g+7.
enum {
  LP_FIELD_W  = 29,
  LP_MODE     = 28,
  LP_SLOT_W   = 7,
  LP_VALID    = 6,
  LP_GROUPS   = 8
};

static void field_error(int report, const char *expected, uint64_t raw, int state) {
  char seen[96];
  if (!report) return;
  snprintf(seen, sizeof seen, "state=%d sharers=%llx", state, (unsigned long long)raw);
  hkm_error("commit sharer field", expected, seen);
}

// The entry a commit shows. FM32 gives the sharer vector itself. Field errors
// are reported once, when the commit is seen.
static void entry_decode(const hkm_event *ev, hkm_entry *e, int report) {
  uint64_t raw = ev->sh;
  memset(e, 0, sizeof *e);
  e->st = ev->state;
  e->owner = ev->owner;
  if (!lp64()) {
    e->sh = raw & hkm_all_agents();
    return;
  }
  if (raw >> LP_FIELD_W) field_error(report, "a 29-bit field", raw, ev->state);
  if (ev->state == DIR_I && (raw || ev->owner)) field_error(report, "an I entry zero throughout", raw, ev->state);
  if (ev->state == DIR_E && raw) field_error(report, "a zero sharer field in an E entry", raw, ev->state);
  if (ev->state == DIR_S && ev->owner) field_error(report, "a zero owner in an S entry", raw, ev->state);
  if (ev->state != DIR_S) return;
  if ((raw >> LP_MODE) & 1u) {
    e->coarse = 1;
    for (int g = 0; g < LP_GROUPS; g++) {
      if ((raw >> g) & 1u) e->sh |= UINT64_C(0xff) << (8 * g);
    }
    if (raw & ~(UINT64_C(1) << LP_MODE) & ~UINT64_C(0xff))
      field_error(report, "bits 27:8 zero in coarse mode", raw, ev->state);
    return;
  }
  for (int k = 0; k < HKM_SLOTS; k++) {
    uint64_t word = (raw >> (LP_SLOT_W * k)) & ((UINT64_C(1) << LP_SLOT_W) - 1);
    int agent = (int)(word & 0x3f);
    if (!((word >> LP_VALID) & 1u)) {
      if (word) field_error(report, "an invalid slot all zero", raw, ev->state);
      continue;
    }
    if ((e->sh >> agent) & 1u) field_error(report, "each agent in one slot", raw, ev->state);
    e->sh |= bit(agent);
    e->slot[k] = (uint8_t)(agent + 1);
  }
}

void hkm_commit_check(const hkm_event *ev) {
  hkm_entry e;
  entry_decode(ev, &e, 1);
}

int hkm_home_commit(hkm_event *e) {
  int line = hkm_line_get(e->line);
  hkm_line *ln = &hkm.lines[line];
  hkm_entry seen_e;
  hkm_dec d;
  int found = -1;
  char want[64];
  char seen[64];

  if (hkm.slice < 0) hkm.slice = (int)(e->line & 0xf);
  if (e->state < DIR_I || e->state > DIR_E) {
    snprintf(seen, sizeof seen, "state=%d", e->state);
    hkm_error("commit entry", "state I, S or E", seen);
    return 1;
  }
  entry_decode(e, &seen_e, 0);
  tid_given_again(e->tid, ln->addr);

  // The same entry again counts once. A lookup that changed nothing is
  // recognized by its response instead.
  if (entry_eq(&seen_e, &ln->dir)) {
    hkm.stat[HKM_STAT_DUP_COMMITS]++;
    return 1;
  }
  if (hkm_stash_commit(line, &seen_e, e->tid)) return 1;
  if (ln->active >= 0) {
    hkm_why("line %llx idle, tid %d (%s) still active", (unsigned long long)ln->addr,
            hkm.tx[ln->active].tid, dec_name(hkm.tx[ln->active].d.dec));
    return 0;
  }

  // A request accepted too recently to have looked up is tried only after
  // the walk, I/O and stash commits, which an equal entry may also be.
  for (int pass = 0; pass < 2 && found < 0; pass++) {
    for (int c = ln->qhead; c >= 0; c = hkm.tx[c].qnext) {
      hkm_dec dc;
      if (!waiting(&hkm.tx[c])) continue;
      if (pass == 0 && hkm.cycle - hkm.tx[c].accept_cycle < HKM_COMMIT_MIN) continue;
      decide(&hkm.tx[c], &dc);
      if (dc.changed && entry_eq(&dc.entry, &seen_e) && !hkm_maint_atomic_or_walk(&hkm.tx[c])) {
        found = c;
        d = dc;
        break;
      }
      if (hkm.tx[c].credit) break;
    }
    if (pass > 0 || found >= 0) continue;
    if (hkm_maint_walk_commit(e)) return 1;
    if (hkm_io_commit_bind(line, &seen_e, e->tid)) return 1;
    if (hkm_io_stash_commit_bind(line, &seen_e, e->tid)) {
      if (seen_e.st == DIR_E && ln->active >= 0 && hkm.tx[ln->active].pre.st == DIR_I) {
        hkm.installs[hkm_set_of(line)]++;
        touch_set(hkm_set_of(line));
      }
      return 1;
    }
  }
  if (found < 0) {
    int c = ln->qhead;
    while (c >= 0 && !waiting(&hkm.tx[c])) c = hkm.tx[c].qnext;
    entry_str(&seen_e, seen, sizeof seen);
    if (c < 0) {
      hkm_why("an accepted request on line %llx to commit %s", (unsigned long long)ln->addr, seen);
    } else {
      decide(&hkm.tx[c], &d);
      entry_str(&d.entry, want, sizeof want);
      hkm_why("entry %s for %s from agent %d txn %d (%s)", want, hkm_op_name(hkm.tx[c].op),
              hkm.tx[c].agent, hkm.tx[c].txn, dec_name(d.dec));
    }
    return 0;
  }
  if (!lookup_ready(found)) return 0;
  if (hkm.tx[found].state == H_MUSTRETRY) {
    char s2[96];
    snprintf(s2, sizeof s2, "%s from agent %d txn %d committed after a later request on its line",
             hkm_op_name(hkm.tx[found].op), hkm.tx[found].agent, hkm.tx[found].txn);
    hkm_error("commit order", "commits in acceptance order", s2);
  }
  lookup(found, &d, e->tid, 0);
  if (d.needs_way) {
    int set = hkm_set_of(line);
    hkm.installs[set]++;
    touch_set(set);
  }
  return 1;
}

int hkm_home_victim(hkm_event *e) {
  int line = hkm_line_get(e->line);
  hkm_line *ln = &hkm.lines[line];
  int set = hkm_set_of(line);
  int ti;
  hkm_htxn *t;
  hkm_entry empty;

  tid_given_again(e->tid, ln->addr);
  if (ln->dir.st == DIR_I) {
    hkm_why("a valid entry for victim line %llx", (unsigned long long)ln->addr);
    return 0;
  }
  if (ln->active >= 0) {
    hkm_why("victim line %llx idle, tid %d still active", (unsigned long long)ln->addr,
            hkm.tx[ln->active].tid);
    return 0;
  }
  if (hkm.installs[set] > 0) {
    hkm.installs[set]--;
  } else if (hkm_maint_recall_allowed(line)) {
    hkm_maint_recall_taken(line);
  } else {
    hkm_why("a line installed in set %d in the same write", set);
    return 0;
  }

  // An install pass run by the recall may show the recall tracker on both
  // lines: the request then takes its tracker from its first message.
  if (e->tid >= 0 && e->tid < HKM_NUM_TRK && hkm.tid_map[e->tid] >= 0) {
    int other = hkm.tid_map[e->tid];
    if (hkm.tx[other].state == H_ACTIVE && hkm.tx[other].kind == K_REQ && hkm.tx[other].d.needs_way &&
        hkm.tx[other].looked_cycle == hkm.cycle && hkm_set_of(hkm.tx[other].line) == set) {
      hkm.tx[other].tid = -1;
      hkm.tid_map[e->tid] = -1;
    }
  }

  ti = tx_new();
  t = &hkm.tx[ti];
  t->kind = K_RECALL;
  t->state = H_ACTIVE;
  t->line = line;
  t->agent = 0;
  t->qos = -1;
  t->accept_cycle = hkm.cycle;
  t->d.dec = D_RECALL;
  t->d.snp_op = OP_SNP_INV;
  t->d.snp_to = holders(&ln->dir);
  t->snp_todo = t->d.snp_to;
  t->pre = ln->dir;
  t->d.entry.st = DIR_I;
  count_coarse(&t->pre, &t->d);
  claim_tid(ti, e->tid);
  ln->active = ti;
  entry_clear(&empty);
  entry_set(line, &empty);
  hkm.stat[HKM_STAT_VICTIMS]++;
  hkm_trace("home recalls victim line=%llx tid=%d holders=%llx", (unsigned long long)ln->addr, e->tid,
            (unsigned long long)t->snp_todo);
  hkm_check_cover(line, "victim");
  try_release(ti);
  return 1;
}

// ---- Memory --------------------------------------------------------------------------------

int hkm_home_mem_read(hkm_event *e) {
  int line = hkm_line_get(e->line);
  hkm_line *ln = &hkm.lines[line];
  if (ln->active >= 0) hkm.tx[ln->active].mem_read_seen = 1;
  if (e->poison && !ln->mem_poison) {
    ln->rd_err_credit++;
    hkm.stat[HKM_STAT_MEM_READ_ERRORS]++;
  }
  return 1;
}

static int pw_fits(const hkm_pw *w, const hkm_val *val, int poison) {
  return w->poison == poison && (!w->known || hkm_val_eq(&w->val, val));
}

static int pw_match(hkm_line *ln, const hkm_event *e) {
  for (int i = 0; i < ln->n_pw; i++) {
    if (pw_fits(&ln->pw[i], &e->val, e->poison)) return i;
  }
  return -1;
}

static void pw_drop(hkm_line *ln, int upto) {
  memmove(&ln->pw[0], &ln->pw[upto + 1], (size_t)(ln->n_pw - upto - 1) * sizeof *ln->pw);
  ln->n_pw -= upto + 1;
}

// A memory write is matched with the oldest queued write it fits, and the
// writes before that one were replaced in the write buffer. When it fits a
// younger queued write as well (two poisoned writes, or two equal values),
// the buffer may have replaced the older one by the younger before issue, so
// the younger never reaches memory on its own. Queued writes left at the end
// are therefore taken as replaced when the last one fits the line's last
// memory write and was queued before that write was seen.
static void pw_settle(hkm_line *ln) {
  int last = -1;
  if (!ln->phys_written) return;
  for (int i = 0; i < ln->n_pw && i < ln->phys_cover; i++) {
    if (pw_fits(&ln->pw[i], &ln->phys, ln->phys_poison)) last = i;
  }
  if (last != ln->n_pw - 1) return;
  hkm.stat[HKM_STAT_COALESCED_WRITES] += ln->n_pw;
  pw_drop(ln, last);
  ln->phys_cover = 0;
}

int hkm_home_mem_write(hkm_event *e) {
  int line = hkm_line_get(e->line);
  hkm_line *ln = &hkm.lines[line];
  int i = pw_match(ln, e);

  if (i < 0 && hkm_io_mem_write_bind(line, e)) i = pw_match(ln, e);

  // An Atomic's write can leave before its AtomicResult.
  if (i < 0) {
    int ti = ln->active;
    if (ti < 0) {
      for (int c = ln->qhead; c >= 0; c = hkm.tx[c].qnext) {
        hkm_dec d;
        if (!waiting(&hkm.tx[c]) || hkm.tx[c].op != OP_ATOMIC) continue;
        decide(&hkm.tx[c], &d);
        if (d.dec == D_AT_MISS && lookup_ready(c)) {
          lookup(c, &d, -1, 1);
          ti = c;
        }
        break;
      }
    }
    if (ti >= 0 && hkm.tx[ti].op == OP_ATOMIC && hkm.tx[ti].kind == K_REQ &&
        (hkm.tx[ti].d.dec == D_AT_MISS || hkm.tx[ti].d.dec == D_AT_HIT) && !hkm.tx[ti].applied &&
        !hkm.tx[ti].snp_todo && !hkm.tx[ti].ack_wait) {
      hkm_val v;
      uint64_t old;
      atomic_compute(&hkm.tx[ti], &v, &old);
      if (!e->poison && !hkm_val_eq(&v, &e->val)) {
        // The write may show that another waiting Atomic looked up.
        for (int c = hkm.tx[ti].qnext; c >= 0; c = hkm.tx[c].qnext) {
          hkm_dec d2;
          if (hkm.tx[c].op != OP_ATOMIC || !rebind_ok(ti, c, &d2)) continue;
          hkm.tx[c].dirty = hkm.tx[ti].dirty;
          hkm.tx[c].dirty_val = hkm.tx[ti].dirty_val;
          atomic_compute(&hkm.tx[c], &v, &old);
          hkm.tx[c].dirty = 0;
          if (hkm_val_eq(&v, &e->val)) {
            rebind(ti, c, &d2);
            ti = c;
            break;
          }
        }
      }
      atomic_apply(ti, e->poison);
      i = pw_match(ln, e);
    }
  }
  if (i < 0) {
    char want[300];
    if (ln->n_pw > 0) {
      hkm_val_str(&ln->pw[ln->n_pw - 1].val, want, sizeof want);
      hkm_why("write of line %llx with poison=%d value %s", (unsigned long long)ln->addr,
              ln->pw[ln->n_pw - 1].poison, want);
    } else {
      hkm_why("a memory write of line %llx queued by a transaction", (unsigned long long)ln->addr);
    }
    return 0;
  }

  // Older queued writes to the line were replaced in the write buffer.
  hkm.stat[HKM_STAT_COALESCED_WRITES] += i;
  hkm_maint_written(line, i + 1);
  ln->phys = e->val;
  ln->phys_poison = e->poison;
  ln->phys_written = 1;
  pw_drop(ln, i);
  ln->phys_cover = ln->n_pw;
  hkm.stat[HKM_STAT_MEM_WRITES]++;
  hkm_trace("memory write line=%llx poison=%d", (unsigned long long)ln->addr, e->poison);
  return 1;
}

// ---- Fences -----------------------------------------------------------------------------------

int hkm_home_fence(hkm_event *e) {
  int line = hkm_line_get(e->line);
  hkm_line *ln = &hkm.lines[line];
  int set = hkm_set_of(line);
  hkm.fenced[set]++;
  hkm_maint_fenced(line);
  hkm_stash_fenced(line);
  if (ln->dir.st != DIR_I) {
    hkm_entry empty;
    entry_clear(&empty);
    ln->lost = 1;
    entry_set(line, &empty);
  }
  hkm_trace("filter way fenced in set %d (line %llx%s)", set, (unsigned long long)ln->addr,
            ln->lost ? " lost" : "");
  return 1;
}

// ---- Cycle end and test end ---------------------------------------------------------------------

static void qos_end_cycle(void);

void hkm_home_end_cycle(void) {
  char seen[96];
  for (int i = 0; i < hkm.n_touched_sets; i++) {
    int set = hkm.touched_sets[i];
    int ways = HKM_WAYS - hkm.fenced[set];
    if (hkm.set_count[set] > ways) {
      snprintf(seen, sizeof seen, "%d entries in set %d", hkm.set_count[set], set);
      snprintf(seen + strlen(seen), sizeof seen - strlen(seen), " with %d usable ways", ways);
      hkm_error("filter capacity", "a victim for every install into a full set", seen);
    }
    hkm.installs[set] = 0;
  }
  hkm.n_touched_sets = 0;
  hkm_io_end_cycle();
  qos_end_cycle();
}

void hkm_home_final(void) {
  char seen[256];
  for (int ti = 0; ti < hkm.cap_tx; ti++) {
    hkm_htxn *t = &hkm.tx[ti];
    if (t->state == H_FREE || t->kind == K_IO) continue;
    if (t->kind == K_BAD) {
      if (t->lenient) continue;
      snprintf(seen, sizeof seen, "bad request from agent %d txn %d never answered", t->agent, t->txn);
      hkm_error("final home", "Comp err=1", seen);
      continue;
    }
    if (t->kind == K_RECALL) {
      snprintf(seen, sizeof seen, "recall of line=%llx tid=%d (snoops %llx, acks %llx)",
               (unsigned long long)hkm_line_addr(t->line), t->tid, (unsigned long long)t->snp_todo,
               (unsigned long long)t->ack_wait);
      hkm_error("final home", "every transaction released", seen);
      continue;
    }
    snprintf(seen, sizeof seen,
             "%s from agent %d txn %d line=%llx tid=%d %s (snoops %llx, acks %llx, compack %d, "
             "writedata %d, response %s)",
             hkm_op_name(t->op), t->agent, t->txn, (unsigned long long)hkm_line_addr(t->line), t->tid,
             t->state == H_PENDING    ? "never answered"
             : t->state == H_MUSTRETRY ? "never retried"
                                       : dec_name(t->d.dec),
             (unsigned long long)t->snp_todo, (unsigned long long)t->ack_wait, t->compack_wait,
             t->wdata_wait, t->resp_sent ? "sent" : "not sent");
    hkm_error("final home", "every transaction released", seen);
  }
  for (int l = 0; l < hkm.n_lines; l++) {
    hkm_line *ln = &hkm.lines[l];
    pw_settle(ln);
    if (ln->n_pw > 0) {
      snprintf(seen, sizeof seen, "%d writes of line %llx never reached memory", ln->n_pw,
               (unsigned long long)ln->addr);
      hkm_error("final memory", "every write in memory", seen);
    } else if (ln->mem_known && (!hkm_val_eq(&ln->mem, &ln->phys) || ln->mem_poison != ln->phys_poison)) {
      char want[300];
      hkm_val_str(&ln->mem, want, sizeof want);
      snprintf(seen, sizeof seen, "line %llx differs (poison %d, want %d)", (unsigned long long)ln->addr,
               ln->phys_poison, ln->mem_poison);
      hkm_error("final memory", want, seen);
    }
  }
  for (int c = 0; c < HKM_NUM_CLS; c++) {
    if (hkm.qos.gq_len[c] == 0) continue;
    snprintf(seen, sizeof seen, "%d grants of class %d owed, head agent %d", hkm.qos.gq_len[c], c,
             hkm.qos.gq[c][hkm.qos.gq_head[c]].agent);
    hkm_error("final grants", "no grant owed", seen);
  }
}

// ---- Entry points for the I/O rules -----------------------------------------------------------

// I/O entries carry sequence number 0, below that of every agent request, so
// an I/O lookup is never taken for the request that made a Retry mark
int hkm_tx_new(void) {
  int ti = tx_new();
  hkm.tx[ti].seq = 0;
  return ti;
}

long long hkm_lookup_seq(long long line) {
  int ti = hkm.lines[hkm_line_get((uint64_t)line)].active;
  return ti < 0 ? -1 : hkm.tx[ti].seq;
}

void hkm_tx_claim(int ti, int tid) {
  claim_tid(ti, tid);
}

void hkm_tx_release(int ti) {
  try_release(ti);
}

int hkm_tx_waiting(int ti) {
  return waiting(&hkm.tx[ti]);
}

// The lookup bound to ti belonged to an I/O operation, which is not ordered
// with agent requests, so the requests ahead of ti that the binding marked
// for Retry wait again.
void hkm_tx_unbind(int ti) {
  hkm_line *ln = &hkm.lines[hkm.tx[ti].line];
  long long seq = hkm.tx[ti].seq;
  for (int c = ln->qhead; c >= 0 && c != ti; c = hkm.tx[c].qnext) {
    if (hkm.tx[c].state == H_MUSTRETRY && hkm.tx[c].retry_cause == seq) {
      hkm.tx[c].state = H_PENDING;
      hkm.tx[c].retry_cause = -1;
    }
  }
}

uint64_t hkm_entry_holders(const hkm_entry *e) {
  return holders(e);
}

void hkm_entry_write(int line, const hkm_entry *e) {
  entry_set(line, e);
}

void hkm_entry_text(const hkm_entry *e, char *buf, size_t len) {
  entry_str(e, buf, len);
}

void hkm_post_write(int line, const hkm_val *v, int poison, int known) {
  mem_post(line, v, poison, known);
}
