// ============================================================================
// hk_model_stash.c  Stash rules of the reference model
// ============================================================================

#define HKM_INTERNAL
#include "hk_model.h"

#include <limits.h>
#include <stdlib.h>
#include <string.h>

// ---- Registers -------------------------------------------------------------------
#define R_STASH_CTRL     0x050
#define R_STASH_ACCEPTED 0x054
#define R_STASH_DECLINED 0x058
#define R_STASH_DROPPED  0x05C
#define STASH_ENABLE     0x1u
#define STASH_CLEAR      0x2u
#define STASH_COUNT_MAX  0xFFFF

// The counts move a few cycles after the port shows an outcome, and a drop
// may be counted long before the port shows it. A read is checked against
// every outcome that may have been counted between the last clear and the
// read, with this margin on each port cycle.
#define STASH_SLACK 32

// ---- State -----------------------------------------------------------------------
// One record per stash request: its outcome, the AW handshake cycle, and the
// last cycle by which the block must have counted it.
typedef struct {
  int       outcome;
  long long earliest;
  long long latest;
} stash_rec;

typedef struct {
  long long cycle;
  int       enable;
} stash_ctrl;

enum {
  STASH_STAT_REQUESTS,
  STASH_STAT_DATA,
  STASH_STAT_ACCEPTED,
  STASH_STAT_DECLINED,
  STASH_STAT_DROPPED,
  STASH_STAT_RELEASES,
  STASH_STAT_COUNT_READS,
  STASH_STAT_COUNT
};

static const char *const stash_stat_names[STASH_STAT_COUNT] = {
  "stash_requests",
  "stash_data",
  "stash_accepted",
  "stash_declined",
  "stash_dropped",
  "stash_releases",
  "stash_count_reads"
};

static stash_rec  *recs;
static int         n_recs;
static int         cap_recs;
static stash_ctrl *ctrl;
static int         n_ctrl;
static int         cap_ctrl;
static long long   clear_cycle;
static long long   stats[STASH_STAT_COUNT];

// ---- Helpers ---------------------------------------------------------------------

void hkm_stash_init(void) {
  free(recs);
  free(ctrl);
  recs = NULL;
  ctrl = NULL;
  n_recs = 0;
  cap_recs = 0;
  n_ctrl = 0;
  cap_ctrl = 0;
  clear_cycle = LLONG_MIN / 2;
  memset(stats, 0, sizeof stats);
}

long long hkm_stash_stat(int id) {
  return (id >= 0 && id < STASH_STAT_COUNT) ? stats[id] : 0;
}

const char *hkm_stash_stat_name(int id) {
  return (id >= 0 && id < STASH_STAT_COUNT) ? stash_stat_names[id] : "";
}

// ---- Enable and outcomes -----------------------------------------------------------

// ENABLE as a write whose AW handshake is in this cycle samples it: set by
// APB writes that completed in an earlier cycle
int hkm_stash_enabled_at(long long cycle) {
  int enable = 0;
  for (int i = 0; i < n_ctrl && ctrl[i].cycle < cycle; i++) enable = ctrl[i].enable;
  return enable;
}

int hkm_stash_open(long long aw_cycle) {
  if (n_recs == cap_recs) {
    cap_recs = cap_recs ? cap_recs * 2 : 256;
    recs = (stash_rec *)realloc(recs, (size_t)cap_recs * sizeof *recs);
  }
  recs[n_recs].outcome = SO_OPEN;
  recs[n_recs].earliest = aw_cycle;
  recs[n_recs].latest = LLONG_MAX / 2;
  stats[STASH_STAT_REQUESTS]++;
  return n_recs++;
}

void hkm_stash_resolve(int rec, int outcome) {
  if (rec < 0 || rec >= n_recs || recs[rec].outcome != SO_OPEN) return;
  recs[rec].outcome = outcome;
  recs[rec].latest = hkm.cycle + STASH_SLACK;
  if (outcome == SO_ACCEPTED) stats[STASH_STAT_ACCEPTED]++;
  if (outcome == SO_DECLINED) stats[STASH_STAT_DECLINED]++;
  if (outcome == SO_DROPPED) stats[STASH_STAT_DROPPED]++;
  hkm_trace("stash request %d %s", rec,
            outcome == SO_ACCEPTED ? "accepted" : outcome == SO_DECLINED ? "declined" : "dropped");
}

// ---- Stashing transaction ---------------------------------------------------------------

// The tracker of a stashing write stays with its line from visibility to the
// answer and, after a decline or for a poisoned line, to its release pass.
int hkm_stash_hold(int ti) {
  int phase = hkm.tx[ti].stash_phase;
  return phase != SP_NONE && phase != SP_DONE;
}

static int stash_tx(int line) {
  int ti = hkm.lines[line].active;
  if (ti < 0 || hkm.tx[ti].kind != K_IO || hkm.tx[ti].stash_phase == SP_NONE) return -1;
  return ti;
}

int hkm_stash_data(hkm_event *e) {
  hkm_hdr *h = &e->h;
  int a = e->dst;
  int line = hkm_line_get(h->addr >> 6);
  hkm_line *ln = &hkm.lines[line];
  const char *rule = "home StashData";
  hkm_htxn *t;
  hkm_msg *p;
  int ti;
  int m;
  char seen[160];

  if (ln->active >= 0 && hkm.tx[ln->active].kind == K_REQ) hkm_io_stash_take(line, a, (int)h->htid);
  ti = stash_tx(line);
  if (ti < 0) {
    hkm_why("a stashing write on line %llx for agent %d", (unsigned long long)ln->addr, a);
    return 0;
  }
  t = &hkm.tx[ti];
  if (t->stash_phase == SP_LOOKED) {
    hkm_why("every invalidation ack and the line in the write buffer before StashData on line %llx",
            (unsigned long long)ln->addr);
    return 0;
  }
  if (t->stash_phase != SP_DATA) {
    snprintf(seen, sizeof seen, "StashData to agent %d for line %llx %s", a, (unsigned long long)ln->addr,
             t->stash_phase == SP_RELEASE ? "that is poisoned or declined" : "a second time");
    hkm_error(rule, "one StashData per stashing write and none for a poisoned line", seen);
    return 1;
  }
  if (t->tid < 0) hkm_tx_claim(ti, (int)h->htid);
  hkm_field(rule, "dst", (unsigned)t->stash_target, (unsigned)a);
  hkm_field(rule, "src", 0, h->src);
  hkm_field(rule, "txn", 0, h->txn);
  hkm_field(rule, "htid", (unsigned)t->tid, h->htid);
  hkm_field(rule, "addr", hkm_line_addr(line) << 6, h->addr);
  hkm_field(rule, "fwd_id", 0, h->fwd_id);
  hkm_field(rule, "fwd_txn", 0, h->fwd_txn);
  hkm_field(rule, "state", ST_E, h->state);
  hkm_field(rule, "atom_op", 0, h->atom_op);
  hkm_field(rule, "qos", 0, h->qos);
  hkm_field(rule, "cls", 0, h->cls);
  hkm_field(rule, "poison", 0, h->poison);
  hkm_field(rule, "credit", 0, h->credit);
  hkm_field(rule, "err", 0, h->err);

  m = hkm_msg_sent(hkm.home, a, h, line, e->data);
  p = &hkm.msgs[m];
  p->has_exp = 1;
  p->exp_any = !t->stash_known;
  memcpy(p->exp, t->stash_val.w, sizeof p->exp);
  if (t->stash_known && !hkm_beat_eq(&t->stash_val, (int)h->beat, e->data)) {
    char want[80];
    char got[80];
    hkm_beat_str(&t->stash_val.w[h->beat * 4], want, sizeof want);
    hkm_beat_str(e->data, got, sizeof got);
    snprintf(seen, sizeof seen, "home StashData data beat %u", h->beat);
    hkm_error(seen, want, got);
  }
  t->stash_phase = SP_ACK;
  hkm_io_stash_sent(ti);
  stats[STASH_STAT_DATA]++;
  hkm_trace("home sends StashData to agent %d line=%llx tid=%d", a, (unsigned long long)ln->addr, t->tid);
  return 1;
}

int hkm_stash_expects(int a, const hkm_hdr *h, int line) {
  int ti = h->htid < HKM_NUM_TRK ? hkm.tid_map[h->htid] : -1;
  hkm_htxn *t;
  if (ti < 0) return 0;
  t = &hkm.tx[ti];
  return t->state == H_ACTIVE && t->kind == K_IO && t->stash_phase == SP_ACK && t->stash_target == a &&
         t->line == line;
}

// Accepted: the entry stands and the tracker is released. Declined: the
// release pass writes the way I before the line is released.
void hkm_stash_ack(int a, const hkm_hdr *h, int line) {
  int ti = h->htid < HKM_NUM_TRK ? hkm.tid_map[h->htid] : -1;
  hkm_htxn *t;
  char seen[128];
  if (!hkm_stash_expects(a, h, line)) {
    snprintf(seen, sizeof seen, "StashAck from agent %d htid=%u addr=%llx state=%u", a, h->htid,
             (unsigned long long)h->addr, h->state);
    hkm_error("home StashAck", "a tracker waiting for it", seen);
    return;
  }
  t = &hkm.tx[ti];
  if (h->state == ST_E) {
    hkm_stash_resolve(t->stash_rec, SO_ACCEPTED);
    t->stash_phase = SP_DONE;
    hkm_trace("home takes StashAck accepted from agent %d line=%llx", a,
              (unsigned long long)hkm_line_addr(line));
    hkm_tx_release(ti);
  } else {
    hkm_stash_resolve(t->stash_rec, SO_DECLINED);
    t->stash_phase = SP_RELEASE;
    hkm_trace("home takes StashAck declined from agent %d line=%llx", a,
              (unsigned long long)hkm_line_addr(line));
    if (t->stash_fenced) {
      t->stash_phase = SP_DONE;
      hkm_tx_release(ti);
    }
  }
}

// A release pass that finds its way fenced writes nothing, so the write ends
// there without a second commit. A fence met before the decline ends the
// write at the decline.
void hkm_stash_fenced(int line) {
  int ti = stash_tx(line);
  hkm_htxn *t;
  if (ti < 0) return;
  t = &hkm.tx[ti];
  t->stash_fenced = 1;
  if (t->stash_phase != SP_RELEASE) return;
  t->stash_phase = SP_DONE;
  hkm_trace("home release pass finds line=%llx fenced, tid=%d", (unsigned long long)hkm_line_addr(line),
            t->tid);
  hkm_tx_release(ti);
}

// The release pass: the second commit of a stashing write, entry I. A line
// whose memory read failed may be poisoned without the model knowing it yet,
// so its release pass may come in place of StashData.
int hkm_stash_commit(int line, const hkm_entry *seen, int tid) {
  int ti = stash_tx(line);
  hkm_htxn *t;
  hkm_entry empty;
  if (ti < 0 || seen->st != DIR_I) return 0;
  t = &hkm.tx[ti];
  if (t->stash_phase == SP_DATA && !hkm_io_stash_poisoned(ti)) return 0;
  if (t->stash_phase != SP_RELEASE) return 0;
  if (tid >= 0 && t->tid >= 0) hkm_field("stash release commit", "tid", (unsigned)t->tid, (unsigned)tid);
  memset(&empty, 0, sizeof empty);
  hkm_entry_write(line, &empty);
  t->stash_phase = SP_DONE;
  stats[STASH_STAT_RELEASES]++;
  hkm.stat[HKM_STAT_COMMITS]++;
  hkm_trace("home release pass writes line=%llx I, tid=%d", (unsigned long long)hkm_line_addr(line), t->tid);
  hkm_tx_release(ti);
  return 1;
}

void hkm_stash_final(void) {
  char seen[160];
  for (int ti = 0; ti < hkm.cap_tx; ti++) {
    hkm_htxn *t = &hkm.tx[ti];
    static const char *const waits[] = {"", "visibility", "StashData", "StashAck", "its release pass", ""};
    if (t->state != H_ACTIVE || t->kind != K_IO || !hkm_stash_hold(ti)) continue;
    snprintf(seen, sizeof seen, "stashing write on line %llx for agent %d tid=%d waiting for %s",
             (unsigned long long)hkm_line_addr(t->line), t->stash_target, t->tid, waits[t->stash_phase]);
    hkm_error("final stash", "every stashing write released", seen);
  }
}

// ---- Register port ------------------------------------------------------------------------

static void count_check(int cycle, const char *name, int outcome, unsigned data) {
  long long lo = 0;
  long long hi = 0;
  char want[64];
  char seen[96];
  for (int i = 0; i < n_recs; i++) {
    const stash_rec *r = &recs[i];
    if (r->outcome == outcome && r->earliest > clear_cycle + STASH_SLACK && r->latest < cycle) lo++;
    if ((r->outcome == outcome || r->outcome == SO_OPEN) && r->latest >= clear_cycle - STASH_SLACK &&
        r->earliest <= cycle + STASH_SLACK)
      hi++;
  }
  if (lo > STASH_COUNT_MAX) lo = STASH_COUNT_MAX;
  if (hi > STASH_COUNT_MAX) hi = STASH_COUNT_MAX;
  stats[STASH_STAT_COUNT_READS]++;
  if ((data >> 16) == 0 && (long long)data >= lo && (long long)data <= hi) return;
  snprintf(want, sizeof want, "COUNT %lld to %lld", lo, hi);
  snprintf(seen, sizeof seen, "%s=%08x in cycle %d", name, data, cycle);
  hkm_error("stash count", want, seen);
}

int hkm_apb(int cycle, int write, int addr, int data) {
  long long before = hkm.errors;
  unsigned value = (unsigned)data;
  if (addr >= 0x100 && addr < 0x140) return hkm_qos_apb(cycle, write, addr, data, 0);
  hkm.cycle = cycle;
  if (write) {
    if (addr != R_STASH_CTRL) return 0;
    if (value & STASH_CLEAR) clear_cycle = cycle;
    if (n_ctrl == cap_ctrl) {
      cap_ctrl = cap_ctrl ? cap_ctrl * 2 : 16;
      ctrl = (stash_ctrl *)realloc(ctrl, (size_t)cap_ctrl * sizeof *ctrl);
    }
    ctrl[n_ctrl].cycle = cycle;
    ctrl[n_ctrl].enable = (value & STASH_ENABLE) != 0;
    n_ctrl++;
    return 0;
  }
  switch (addr) {
    case R_STASH_CTRL:
      if (value != (unsigned)hkm_stash_enabled_at(cycle)) {
        char want[32];
        char seen[64];
        snprintf(want, sizeof want, "%08x", hkm_stash_enabled_at(cycle));
        snprintf(seen, sizeof seen, "STASH_CTRL=%08x in cycle %d", value, cycle);
        hkm_error("stash control", want, seen);
      }
      break;
    case R_STASH_ACCEPTED: count_check(cycle, "STASH_ACCEPTED", SO_ACCEPTED, value); break;
    case R_STASH_DECLINED: count_check(cycle, "STASH_DECLINED", SO_DECLINED, value); break;
    case R_STASH_DROPPED:  count_check(cycle, "STASH_DROPPED", SO_DROPPED, value); break;
    default: break;
  }
  return (int)(hkm.errors - before);
}
