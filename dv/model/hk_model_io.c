// ============================================================================
// hk_model_io.c  I/O slave rules of the reference model
// ============================================================================

#define HKM_INTERNAL
#include "hk_model.h"

#include <stdlib.h>
#include <string.h>

// ---- Operations ---------------------------------------------------------------------
enum { IO_AR, IO_AW, IO_W, IO_R, IO_B };
enum { IOS_FLOAT, IOS_ACTIVE, IOS_APPLIED };
enum { BURST_FIXED, BURST_INCR, BURST_WRAP };

#define RESP_OKAY   0
#define RESP_SLVERR 2
#define LINE_BYTES  64
#define BUS_BYTES   32
#define MAX_CAND    64

// A value an I/O read may return: the line as it stood at a moment when the
// read could have looked it up
typedef struct {
  hkm_val val;
  int     known;
  int     poison;
  int     fenced;
} io_cand;

typedef struct {
  int       used;
  int       write;
  unsigned  id;
  uint64_t  addr;
  int       len;
  int       size;
  int       burst;
  int       lock;
  int       line;
  int       cross;
  long long accept;
  long long seq;
  int       state;
  int       ti;

  // Write data, merged byte by byte in beat order
  int       wbeats;
  uint64_t  mask;
  uint8_t   bytes[LINE_BYTES];
  int       full;
  int       resp;
  int       pw_known;
  int       converted;

  // Read data
  int       rbeats;
  int       looked;
  int       exact;
  io_cand   ex;
  io_cand   cand[MAX_CAND];
  int       ncand;
  int       err_taken;
  int       has_spare;
  io_cand   spare;
  int       copy_spent;
  uint64_t  rmask;
  uint8_t   rbytes[LINE_BYTES];

  // Stash request: eligible (enabled, burst accepted), the target, the
  // outcome record, whether a miss took a way for it, the tracker left to
  // the stash at visibility, and whether StashData went out
  int       stash;
  int       target;
  int       stash_rec;
  int       stash_miss;
  int       stash_ti;
  int       stash_sent;

  // AxQOS of the operation
  int       qos;
} io_op;

enum {
  IO_STAT_READS,
  IO_STAT_WRITES,
  IO_STAT_FULL_WRITES,
  IO_STAT_PARTIAL_WRITES,
  IO_STAT_SNOOP_COPIES,
  IO_STAT_WRITE_INVALIDATIONS,
  IO_STAT_DIRTY_MERGES,
  IO_STAT_REFUSED,
  IO_STAT_POISON_ERRORS,
  IO_STAT_FENCED,
  IO_STAT_READ_ERRORS,
  IO_STAT_QUIET_BINDS,
  IO_STAT_MOVED_LOOKUPS,
  IO_STAT_MAX_CANDIDATES,
  IO_STAT_R_BEATS,
  IO_STAT_B_RESPONSES,
  IO_STAT_COARSE_INVALIDATIONS,
  IO_STAT_MAX_ACKS,
  IO_STAT_COUNT
};

static const char *const io_stat_names[IO_STAT_COUNT] = {
  "io_reads",
  "io_writes",
  "io_full_writes",
  "io_partial_writes",
  "io_snoop_copies",
  "io_write_invalidations",
  "io_dirty_merges",
  "io_refused_bursts",
  "io_poison_errors",
  "io_fenced_misses",
  "io_read_errors",
  "io_quiet_binds",
  "io_moved_lookups",
  "io_max_candidates",
  "io_r_beats",
  "io_b_responses",
  "io_coarse_invalidations",
  "io_max_acks"
};

static io_op    *ops;
static int       n_ops;
static int       cap_ops;
static long long io_seq;
static long long io_stat[IO_STAT_COUNT];

// ---- Small helpers ------------------------------------------------------------------

static uint64_t bit(int a) {
  return UINT64_C(1) << a;
}

static void vec_words(const svBitVecVal *v, uint64_t *out, int n64) {
  for (int i = 0; i < n64; i++) {
    out[i] = (uint64_t)v[2 * i] | ((uint64_t)v[2 * i + 1] << 32);
  }
}

static int fenced_set(int line) {
  return hkm.fenced[hkm_set_of(line)] > 0;
}

static uint8_t val_byte(const hkm_val *v, int k) {
  return (uint8_t)(v->w[k / 8] >> (8 * (k % 8)));
}

static void val_set_byte(hkm_val *v, int k, uint8_t b) {
  int s = 8 * (k % 8);
  v->w[k / 8] = (v->w[k / 8] & ~(UINT64_C(0xff) << s)) | ((uint64_t)b << s);
}

static uint8_t data_byte(const uint64_t *d, int lane) {
  return (uint8_t)(d[lane / 8] >> (8 * (lane % 8)));
}

static const char *io_name(const io_op *o) {
  static char buf[4][96];
  static int next;
  char *b = buf[next++ & 3];
  snprintf(b, 96, "%s id=%u addr=%llx len=%d size=%d burst=%d", o->write ? "write" : "read", o->id,
           (unsigned long long)o->addr, o->len, o->size, o->burst);
  return b;
}

// ---- Burst geometry -------------------------------------------------------------------
// Address of beat n, and its byte lanes lo..hi on the 32-byte bus.
static uint64_t beat_addr(const io_op *o, int n) {
  uint64_t bytes = UINT64_C(1) << o->size;
  uint64_t aligned = o->addr & ~(bytes - 1);
  if (o->burst == BURST_FIXED || n == 0) return o->addr;
  if (o->burst == BURST_WRAP) {
    uint64_t total = bytes * (uint64_t)(o->len + 1);
    uint64_t base = o->addr & ~(total - 1);
    return base + ((aligned - base + (uint64_t)n * bytes) % total);
  }
  return aligned + (uint64_t)n * bytes;
}

static void beat_lanes(const io_op *o, int n, int *lo, int *hi, int *offset) {
  uint64_t a = beat_addr(o, n);
  uint64_t bytes = UINT64_C(1) << o->size;
  *lo = (int)(a % BUS_BYTES);
  *hi = (int)(((a & ~(bytes - 1)) % BUS_BYTES) + bytes - 1);
  *offset = (int)(a & BUS_BYTES);
}

// An R beat carries the whole half line that holds its transfer.
static void half_lanes(const io_op *o, int n, int *lo, int *hi, int *offset) {
  beat_lanes(o, n, lo, hi, offset);
  *lo = 0;
  *hi = BUS_BYTES - 1;
}

// A burst outside the accepted set is answered with SLVERR and nothing else.
static int burst_refused(const io_op *o) {
  uint64_t line = o->addr >> 6;
  if (o->size > 5 || o->burst > BURST_WRAP) return 1;
  if (hkm.slice >= 0 && (int)(line & 0xf) != hkm.slice) return 1;
  if (o->burst == BURST_FIXED && o->len > 15) return 1;
  if (o->burst == BURST_WRAP) {
    if (o->len != 1 && o->len != 3 && o->len != 7 && o->len != 15) return 1;
    if (o->addr & ((UINT64_C(1) << o->size) - 1)) return 1;
    if ((o->len + 1) * (1 << o->size) > LINE_BYTES) return 1;
  }
  for (int n = 0; n <= o->len; n++) {
    uint64_t a = beat_addr(o, n);
    uint64_t bytes = UINT64_C(1) << o->size;
    if ((a >> 6) != line || (((a & ~(bytes - 1)) + bytes - 1) >> 6) != line) return 1;
  }
  return 0;
}

// ---- Operation table -------------------------------------------------------------------

static int op_new(void) {
  for (int i = 0; i < n_ops; i++) {
    if (!ops[i].used) return i;
  }
  if (n_ops == cap_ops) {
    cap_ops = cap_ops ? cap_ops * 2 : 64;
    ops = (io_op *)realloc(ops, (size_t)cap_ops * sizeof *ops);
  }
  return n_ops++;
}

// Oldest operation of a kind and ID that still owes the given part
static int oldest(int write, unsigned id, int want_w) {
  int best = -1;
  for (int i = 0; i < n_ops; i++) {
    io_op *o = &ops[i];
    if (!o->used || o->write != write || o->id != id) continue;
    if (want_w && o->wbeats > o->len) continue;
    if (best < 0 || o->seq < ops[best].seq) best = i;
  }
  return best;
}

static int oldest_wanting_data(void) {
  int best = -1;
  for (int i = 0; i < n_ops; i++) {
    io_op *o = &ops[i];
    if (!o->used || !o->write || o->wbeats > o->len) continue;
    if (best < 0 || o->seq < ops[best].seq) best = i;
  }
  return best;
}

void hkm_io_init(void) {
  free(ops);
  ops = NULL;
  n_ops = 0;
  cap_ops = 0;
  io_seq = 0;
  memset(io_stat, 0, sizeof io_stat);
}

long long hkm_io_stat(int id) {
  return (id >= 0 && id < IO_STAT_COUNT) ? io_stat[id] : 0;
}

const char *hkm_io_stat_name(int id) {
  return (id >= 0 && id < IO_STAT_COUNT) ? io_stat_names[id] : "";
}

// Operations on one line, oldest first
static int by_age(int line, int *out, int cap) {
  int n = 0;
  for (int i = 0; i < n_ops && n < cap; i++) {
    int k;
    if (!ops[i].used || ops[i].line != line) continue;
    for (k = n; k > 0 && ops[out[k - 1]].seq > ops[i].seq; k--) out[k] = out[k - 1];
    out[k] = i;
    n++;
  }
  return n;
}

#define MAX_LINE_OPS 64

// ---- Read order -------------------------------------------------------------------------
// Reads enter the trackers in AR order, so the reads of one line look up in
// that order. A read is looked once the port has shown that it looked up,
// and from then on it gains no candidate value.
static int unlooked(const io_op *o) {
  return o->used && !o->write && !o->cross && o->state == IOS_FLOAT && !o->looked && o->rbeats == 0;
}

static const io_op *older_unlooked(const io_op *o) {
  const io_op *best = NULL;
  for (int i = 0; i < n_ops; i++) {
    const io_op *p = &ops[i];
    if (p == o || p->line != o->line || p->seq > o->seq || !unlooked(p)) continue;
    if (!best || p->seq < best->seq) best = p;
  }
  return best;
}

// Every older read of the line looked up before this one did.
static void mark_older_looked(const io_op *o) {
  for (int i = 0; i < n_ops; i++) {
    io_op *p = &ops[i];
    if (p != o && p->line == o->line && p->seq < o->seq && unlooked(p)) p->looked = 1;
  }
}

// The oldest read of the line that is younger than o and has not looked up
static int next_unlooked(const io_op *o) {
  int best = -1;
  for (int i = 0; i < n_ops; i++) {
    const io_op *p = &ops[i];
    if (p->line != o->line || p->seq < o->seq || p == o || !unlooked(p)) continue;
    if (best < 0 || p->seq < ops[best].seq) best = i;
  }
  return best;
}

// ---- Decisions ---------------------------------------------------------------------------
// A read copies from an E owner with SnpCopy or reads memory and changes
// nothing. A write invalidates every holder and leaves the line I. Either one
// that misses in a fenced set gets SLVERR and changes nothing.
static int op_fenced(const io_op *o, const hkm_entry *e) {
  return e->st == DIR_I && fenced_set(o->line);
}

static void decide(const io_op *o, const hkm_entry *e, hkm_dec *d) {
  memset(d, 0, sizeof *d);
  d->entry = *e;
  d->resp_op = OP_NONE;
  if (op_fenced(o, e)) return;
  if (!o->write) {
    if (e->st == DIR_E) {
      d->snp_op = OP_SNP_COPY;
      d->snp_to = bit(e->owner);
    }
    return;
  }
  d->snp_to = hkm_entry_holders(e);
  if (d->snp_to) d->snp_op = OP_SNP_INV;
  memset(&d->entry, 0, sizeof d->entry);
  d->changed = e->st != DIR_I;
  if (o->stash && (e->st != DIR_I || o->stash_miss)) {
    d->entry.st = DIR_E;
    d->entry.owner = o->target;
    d->changed = !(e->st == DIR_E && e->owner == o->target);
    d->needs_way = e->st == DIR_I;
  }
}

// A write looks up only after every older write with its ID has released
// its line.
static int order_ready(const io_op *o) {
  if (o->state != IOS_FLOAT || o->cross) return 0;
  if (!o->write) {
    const io_op *p = older_unlooked(o);
    if (o->rbeats > 0 || o->looked) return 0;
    if (p) {
      hkm_why("%s looks up after the older %s", io_name(o), io_name(p));
      return 0;
    }
    return 1;
  }
  if (o->wbeats <= o->len) {
    hkm_why("the last W beat of %s before its lookup", io_name(o));
    return 0;
  }
  for (int i = 0; i < n_ops; i++) {
    const io_op *p = &ops[i];
    if (p->used && p->write && p->id == o->id && p->seq < o->seq && p->state != IOS_APPLIED) {
      hkm_why("%s waits for the older same-ID %s", io_name(o), io_name(p));
      return 0;
    }
  }
  return 1;
}

// An agent request and an I/O operation are ordered on their line only when
// the trackers take them, which the ports do not show. Until the commits
// show an order, either may look up first, whatever their acceptance cycles,
// so an I/O operation leaves the waiting agent requests as they are.
static int line_ready(const io_op *o) {
  hkm_line *ln = &hkm.lines[o->line];
  if (ln->active >= 0) {
    hkm_why("line %llx idle for %s", (unsigned long long)ln->addr, io_name(o));
    return 0;
  }
  return 1;
}

// ---- Applying ----------------------------------------------------------------------------

static void merge(const io_op *o, hkm_val *v) {
  for (int k = 0; k < LINE_BYTES; k++) {
    if ((o->mask >> k) & 1u) val_set_byte(v, k, o->bytes[k]);
  }
}

static void stash_applied(io_op *o, const hkm_val *v, int known, int poison);
static void stash_poisoned(const io_op *o);

static void apply_write(io_op *o, int dirty, const hkm_val *dirty_val, int dirty_poison) {
  hkm_line *ln = &hkm.lines[o->line];
  hkm_val v = dirty ? *dirty_val : ln->cur;
  int known = dirty ? 1 : ln->cur_known;
  int poison = dirty ? dirty_poison : ln->mem_poison;
  if (o->full) {
    poison = 0;
    known = 1;
  }
  merge(o, &v);
  if (dirty && !o->full) io_stat[IO_STAT_DIRTY_MERGES]++;
  o->resp = poison ? RESP_SLVERR : RESP_OKAY;
  if (poison) io_stat[IO_STAT_POISON_ERRORS]++;
  o->pw_known = known;
  ln->cur = v;
  ln->cur_known = known;
  hkm_post_write(o->line, &v, poison, known);
  stash_applied(o, &v, known, poison);
  o->state = IOS_APPLIED;
  hkm_trace("I/O %s applied to line=%llx poison=%d", io_name(o), (unsigned long long)ln->addr, poison);
}

static void apply_read(io_op *o, int dirty, const hkm_val *dirty_val, int dirty_poison) {
  hkm_line *ln = &hkm.lines[o->line];
  o->exact = 1;
  o->ex.val = dirty ? *dirty_val : ln->cur;
  o->ex.known = dirty ? 1 : ln->cur_known;
  o->ex.poison = dirty ? dirty_poison : ln->mem_poison;
  o->ex.fenced = 0;
  o->state = IOS_APPLIED;
}

// Writes that invalidate a coarse entry, and the largest ack count of a write
static void count_acks(const io_op *o, const hkm_entry *pre, const hkm_dec *d) {
  int acks = hkm_popcount(d->snp_to);
  if (!o->write || d->snp_op != OP_SNP_INV) return;
  if (pre->coarse) io_stat[IO_STAT_COARSE_INVALIDATIONS]++;
  if (acks > io_stat[IO_STAT_MAX_ACKS]) io_stat[IO_STAT_MAX_ACKS] = acks;
}

// A lookup that commits E for the target makes the transaction a stashing one.
static void stash_mark(hkm_htxn *t, const io_op *o, const hkm_dec *d) {
  if (!o->write || !o->stash || d->entry.st != DIR_E) return;
  t->stash_phase = SP_LOOKED;
  t->stash_target = o->target;
  t->stash_rec = o->stash_rec;
  t->stash_seq = o->seq;
}

// Look the operation up now, with the tracker tid when one is known.
static int lookup(int i, const hkm_dec *d, int tid, const hkm_entry *pre) {
  io_op *o = &ops[i];
  hkm_line *ln = &hkm.lines[o->line];
  int ti;
  hkm_htxn *t;

  if (op_fenced(o, pre)) {
    o->resp = RESP_SLVERR;
    o->state = IOS_APPLIED;
    o->pw_known = 1;
    io_stat[IO_STAT_FENCED]++;
    if (o->stash_rec >= 0) hkm_stash_resolve(o->stash_rec, SO_DROPPED);
    o->stash_rec = -1;
    hkm_trace("I/O %s misses in a fenced set", io_name(o));
    return -1;
  }
  if (!d->snp_to && !d->changed && (!o->write || o->wbeats > o->len)) {
    if (o->write) {
      apply_write(o, 0, NULL, 0);
    } else {
      apply_read(o, 0, NULL, 0);
    }
    return -1;
  }
  ti = hkm_tx_new();
  t = &hkm.tx[ti];
  t->kind = K_IO;
  t->state = H_ACTIVE;
  t->qos = o->qos;
  t->line = o->line;
  t->op = o->write ? OP_WRITE_BACK : OP_READ_SHARED;
  t->agent = 0;
  t->io = i;
  t->d = *d;
  t->pre = *pre;
  t->looked_cycle = hkm.cycle;
  t->accept_cycle = o->accept;
  t->snp_todo = d->snp_to;
  t->fwd_owner = -1;
  stash_mark(t, o, d);
  hkm_tx_claim(ti, tid);
  ln->active = ti;
  if (d->changed) hkm_entry_write(o->line, &d->entry);
  o->state = IOS_ACTIVE;
  o->ti = ti;
  if (d->snp_op == OP_SNP_COPY) io_stat[IO_STAT_SNOOP_COPIES]++;
  if (o->write && d->snp_to) io_stat[IO_STAT_WRITE_INVALIDATIONS]++;
  count_acks(o, &t->pre, d);
  hkm_trace("I/O %s looks up line=%llx snoops=%llx tid=%d", io_name(o), (unsigned long long)ln->addr,
            (unsigned long long)d->snp_to, tid);
  hkm_check_cover(o->line, "I/O lookup");
  hkm_tx_release(ti);
  return ti;
}

int hkm_io_may_release(int ti) {
  hkm_htxn *t = &hkm.tx[ti];
  io_op *o;
  if (t->io < 0) return 1;
  o = &ops[t->io];
  if (o->state == IOS_APPLIED) return 1;
  if (o->write && o->wbeats <= o->len) return 0;
  if (o->write) {
    apply_write(o, t->dirty, &t->dirty_val, t->dirty_poison);
  } else {
    apply_read(o, t->dirty, &t->dirty_val, t->dirty_poison);
  }
  // A stashing write is visible now and leaves its tracker to the stash: its
  // B may go while the tracker waits for StashAck.
  if (t->stash_phase != SP_NONE) {
    o->stash_ti = ti;
    o->ti = -1;
    t->io = -1;
  }
  return 1;
}

void hkm_io_released(int ti) {
  if (hkm.tx[ti].io >= 0) ops[hkm.tx[ti].io].ti = -1;
}

// ---- Binding from home evidence ------------------------------------------------------------

// An agent's read miss and a stash miss for that agent commit the same E
// entry, so the lookup bound to the agent may have been the stash.
static int stash_miss_fits(const io_op *o, const hkm_htxn *t) {
  return o->write && o->stash && t->pre.st == DIR_I && t->d.entry.st == DIR_E &&
         t->d.entry.owner == o->target;
}

// The agent request the model bound to the line's active lookup may have
// been this I/O operation instead: both snoop the same agents and commit the
// same entry (an Atomic on an S line and an I/O write, say). The lookup moves
// while the agent request has sent no response and applied nothing.
static int take_over(int i, int tid) {
  io_op *o = &ops[i];
  hkm_line *ln = &hkm.lines[o->line];
  hkm_htxn *t;
  hkm_htxn *n;
  hkm_dec d;
  int ta = ln->active;
  int ti;
  if (ta < 0) return -1;
  t = &hkm.tx[ta];
  if (t->kind != K_REQ || t->state != H_ACTIVE || t->resp_sent || t->applied) return -1;
  if (tid >= 0 && t->tid >= 0 && t->tid != tid) return -1;
  o->stash_miss = stash_miss_fits(o, t);
  decide(o, &t->pre, &d);
  if (d.changed != t->d.changed || d.entry.st != t->d.entry.st || op_fenced(o, &t->pre) ||
      (d.entry.st == DIR_E && d.entry.owner != t->d.entry.owner)) {
    o->stash_miss = 0;
    return -1;
  }
  // Other snoops fit only while the agent request has sent none.
  if ((d.snp_op != t->d.snp_op || d.snp_to != t->d.snp_to) &&
      (t->snp_todo != t->d.snp_to || t->ack_wait))
    return -1;

  ti = hkm_tx_new();
  t = &hkm.tx[ta];
  n = &hkm.tx[ti];
  n->kind = K_IO;
  n->state = H_ACTIVE;
  n->qos = o->qos;
  n->line = o->line;
  n->op = o->write ? OP_WRITE_BACK : OP_READ_SHARED;
  n->io = i;
  n->d = d;
  n->pre = t->pre;
  n->looked_cycle = t->looked_cycle;
  n->accept_cycle = o->accept;
  n->snp_todo = d.snp_to & ~(t->d.snp_to & ~t->snp_todo);
  n->ack_wait = t->ack_wait;
  n->dirty = t->dirty;
  n->dirty_val = t->dirty_val;
  n->dirty_poison = t->dirty_poison;
  n->fwd_owner = -1;
  stash_mark(n, o, &d);
  n->tid = t->tid;
  if (t->tid >= 0 && hkm.tid_map[t->tid] == ta) hkm.tid_map[t->tid] = ti;
  if (n->tid < 0 && tid >= 0) hkm_tx_claim(ti, tid);

  // The agent request goes back to its wait list.
  t->tid = -1;
  t->snp_todo = 0;
  t->ack_wait = 0;
  t->dirty = 0;
  t->state = H_PENDING;
  hkm_tx_unbind(ta);
  ln->active = ti;
  o->state = IOS_ACTIVE;
  o->ti = ti;
  io_stat[IO_STAT_MOVED_LOOKUPS]++;
  count_acks(o, &n->pre, &d);
  hkm_trace("home moves the lookup on line %llx from agent %d txn %d to I/O %s",
            (unsigned long long)ln->addr, t->agent, t->txn, io_name(o));
  hkm_tx_release(ti);
  return ti;
}

// A Retry shows that the agent request the model bound to the line's lookup
// was still waiting: an I/O operation looked up instead.
int hkm_io_take_lookup(int ta) {
  int age[MAX_LINE_OPS];
  int n = by_age(hkm.tx[ta].line, age, MAX_LINE_OPS);
  for (int k = 0; k < n; k++) {
    if (order_ready(&ops[age[k]]) && take_over(age[k], -1) >= 0) return 1;
  }
  return 0;
}

// A tracker given again while the model binds it to an agent request that has
// answered nothing shows that the request never looked up. An I/O write on its
// line did, and was released once it was visible, which the ports show only
// later in its memory write and B.
int hkm_io_tid_reused(int ta) {
  hkm_htxn *t = &hkm.tx[ta];
  int age[MAX_LINE_OPS];
  int n;
  if (t->snp_todo || t->ack_wait) return 0;
  n = by_age(t->line, age, MAX_LINE_OPS);
  for (int k = 0; k < n; k++) {
    io_op *o = &ops[age[k]];
    if (!o->write || o->stash || !order_ready(o)) continue;
    if (take_over(age[k], -1) >= 0) return 1;
  }
  return 0;
}

// A snoop no live tracker explains: an I/O operation on the line looked up,
// possibly in place of an agent request the model had bound first.
int hkm_io_snoop_bind(int line, int agent, const hkm_hdr *h) {
  hkm_line *ln = &hkm.lines[line];
  hkm_entry pre;
  hkm_dec d;
  int age[MAX_LINE_OPS];
  int n = by_age(line, age, MAX_LINE_OPS);
  // Of the reads, only the oldest one that has not looked up can take it.
  for (int k = 0; k < n; k++) {
    int i = age[k];
    io_op *o = &ops[i];
    if (!order_ready(o)) {
      hkm_trace("I/O %s not ready for %s: %s", io_name(o), hkm_op_name((int)h->op), hkm.why);
      continue;
    }
    if (ln->active < 0) {
      if (!line_ready(o)) continue;
      decide(o, &ln->dir, &d);
      if (d.snp_op != (int)h->op || !((d.snp_to >> agent) & 1u)) continue;
      return lookup(i, &d, (int)h->htid, &ln->dir);
    } else {
      hkm_htxn *t = &hkm.tx[ln->active];
      if (t->kind != K_REQ) continue;
      decide(o, &t->pre, &d);
      if (d.snp_op != (int)h->op || !((d.snp_to >> agent) & 1u)) continue;
      if (!((t->snp_todo >> agent) & 1u) && ((t->d.snp_to >> agent) & 1u)) continue;
      if ((t->d.snp_op != d.snp_op || t->d.snp_to != d.snp_to) && t->d.entry.st == DIR_I) {
        // A decision with other snoops fits only before anything was sent.
        if (t->snp_todo != t->d.snp_to || t->ack_wait || t->resp_sent) continue;
        if (d.changed != t->d.changed || d.entry.st != t->d.entry.st) continue;
        pre = t->pre;
        if (t->tid >= 0 && hkm.tid_map[t->tid] == ln->active) hkm.tid_map[t->tid] = -1;
        t->tid = -1;
        t->state = H_PENDING;
        hkm_tx_unbind(ln->active);
        ln->active = -1;
        io_stat[IO_STAT_MOVED_LOOKUPS]++;
        hkm_trace("home moves the lookup on line %llx from agent %d txn %d to I/O %s",
                  (unsigned long long)ln->addr, t->agent, t->txn, io_name(o));
        return lookup(i, &d, (int)h->htid, &pre);
      }
      // A stash commits E for its target as the target's own ReadUnique or
      // CleanUnique does, with other snoops, and take_over() keeps the
      // agent request only while it has sent none.
      {
        int ti = take_over(i, (int)h->htid);
        if (ti >= 0) return ti;
      }
    }
  }
  return -1;
}

static int older_quiet(int i);
static void settle_older(int i);

// A commit no agent request explains
int hkm_io_commit_bind(int line, const hkm_entry *seen, int tid) {
  hkm_line *ln = &hkm.lines[line];
  hkm_dec d;
  int best = -1;
  if (ln->active >= 0 || seen->st != DIR_I) return 0;
  for (int i = 0; i < n_ops; i++) {
    io_op *o = &ops[i];
    if (!o->used || !o->write || o->line != line || !order_ready(o) || !line_ready(o)) continue;
    if (o->stash) continue;
    if (best < 0 || o->seq < ops[best].seq) best = i;
  }
  if (best < 0 && ln->dir.st != DIR_I) {
    for (int i = 0; i < n_ops; i++) {
      io_op *o = &ops[i];
      if (!o->used || !o->write || o->line != line || !line_ready(o) || o->stash) continue;
      if (best >= 0 && o->seq > ops[best].seq) continue;
      if (older_quiet(i)) best = i;
    }
    if (best >= 0) settle_older(best);
  }
  if (best < 0) return 0;
  decide(&ops[best], &ln->dir, &d);
  if (!d.changed) return 0;
  lookup(best, &d, tid, &ln->dir);
  return 1;
}

// A write that snoops nobody and changes no entry shows only in its data:
// bind it now if the line allows. With a transaction already active on the
// line, the write fits ahead of it only if that transaction found no holder
// and has not yet returned data, or if the write changes no byte.
static int quiet_fits(const io_op *o, hkm_entry *pre) {
  hkm_line *ln = &hkm.lines[o->line];
  hkm_dec d;
  if (!o->write || o->wbeats <= o->len || o->state != IOS_FLOAT || o->cross) return 0;
  if (ln->active < 0) {
    if (!line_ready(o)) return 0;
    *pre = ln->dir;
  } else {
    hkm_htxn *t = &hkm.tx[ln->active];
    if (t->kind != K_REQ || t->applied || t->dirty) return 0;
    if (stash_miss_fits(o, t)) return 0;
    if (t->resp_sent && t->resp_beats == 0) {
      hkm_val v = ln->cur;
      merge(o, &v);
      if (!ln->cur_known || !hkm_val_eq(&v, &ln->cur)) return 0;
    }
    *pre = t->pre;
  }
  if (op_fenced(o, pre)) return 0;
  decide(o, pre, &d);
  return !d.snp_to && !d.changed;
}

static int quiet_ok(const io_op *o, hkm_entry *pre) {
  return o->write && order_ready(o) && quiet_fits(o, pre);
}

static void quiet_bind(int i) {
  apply_write(&ops[i], 0, NULL, 0);
  io_stat[IO_STAT_QUIET_BINDS]++;
}

// Older writes with the ID of write i that have not released their lines,
// oldest first
static int older_same_id(int i, int *out) {
  const io_op *o = &ops[i];
  int n = 0;
  for (int j = 0; j < n_ops && n < MAX_LINE_OPS; j++) {
    const io_op *p = &ops[j];
    int k;
    if (!p->used || !p->write || p->id != o->id || p->seq >= o->seq || p->state == IOS_APPLIED) continue;
    for (k = n; k > 0 && ops[out[k - 1]].seq > p->seq; k--) out[k] = out[k - 1];
    out[k] = j;
    n++;
  }
  return n;
}

// Write i has its W data and waits only for older writes with its ID, each
// of which could have looked up without a snoop or an entry change.
static int older_quiet(int i) {
  const io_op *o = &ops[i];
  int older[MAX_LINE_OPS];
  int n;
  hkm_entry pre;
  if (!o->write || o->state != IOS_FLOAT || o->cross || o->wbeats <= o->len) return 0;
  n = older_same_id(i, older);
  if (n == 0) return 0;
  for (int k = 0; k < n; k++) {
    if (!quiet_fits(&ops[older[k]], &pre)) return 0;
  }
  return 1;
}

// A later write with the same ID showed its lookup, so the older ones had
// looked up unseen: their memory writes and B responses can still be held at
// the ports. They are applied now, in ID order.
static void settle_older(int i) {
  int older[MAX_LINE_OPS];
  int n = older_same_id(i, older);
  for (int k = 0; k < n; k++) {
    hkm_trace("I/O %s looked up unseen before the later %s", io_name(&ops[older[k]]), io_name(&ops[i]));
    quiet_bind(older[k]);
  }
}

// The I/O write bound to the line's active lookup wrote memory as a write that
// looked up earlier without a snoop: the lookup was the next write with its
// ID on that line.
static int pass_lookup_on(int line, const hkm_event *e) {
  hkm_line *ln = &hkm.lines[line];
  hkm_htxn *t;
  io_op *o;
  hkm_val v;
  hkm_dec d;
  int next = -1;
  if (ln->active < 0) return 0;
  t = &hkm.tx[ln->active];
  if (t->kind != K_IO || t->state != H_ACTIVE || t->io < 0 || t->stash_phase != SP_NONE) return 0;
  o = &ops[t->io];
  if (!o->write || o->state != IOS_ACTIVE || o->wbeats <= o->len || t->dirty || e->poison) return 0;
  if (!o->full && !ln->cur_known) return 0;
  v = ln->cur;
  merge(o, &v);
  if (!hkm_val_eq(&v, &e->val)) return 0;
  for (int j = 0; j < n_ops; j++) {
    const io_op *p = &ops[j];
    if (!p->used || !p->write || p->id != o->id || p->seq <= o->seq || p->state == IOS_APPLIED) continue;
    if (next < 0 || p->seq < ops[next].seq) next = j;
  }
  if (next < 0) return 0;
  {
    io_op *p = &ops[next];
    if (p->line != line || p->state != IOS_FLOAT || p->cross || p->wbeats <= p->len) return 0;
    decide(p, &t->pre, &d);
    if (d.snp_op != t->d.snp_op || d.snp_to != t->d.snp_to || d.changed != t->d.changed) return 0;
    o->ti = -1;
    apply_write(o, 0, NULL, 0);
    io_stat[IO_STAT_QUIET_BINDS]++;
    p->state = IOS_ACTIVE;
    p->ti = ln->active;
    t->io = next;
    io_stat[IO_STAT_MOVED_LOOKUPS]++;
    hkm_trace("home moves the lookup on line %llx from I/O %s to I/O %s", (unsigned long long)ln->addr,
              io_name(o), io_name(p));
  }
  return 1;
}

int hkm_io_mem_write_bind(int line, const hkm_event *e) {
  hkm_line *ln = &hkm.lines[line];
  hkm_entry pre;

  // A partial write whose memory read failed is written poisoned.
  if (e->poison && ln->n_pw > 0 && ln->rd_err_credit > 0) {
    for (int i = 0; i < n_ops; i++) {
      io_op *o = &ops[i];
      if (!o->used || o->line != line || !o->write || o->full || o->state != IOS_APPLIED ||
          o->converted || o->resp != RESP_OKAY)
        continue;
      hkm_pw *w = &ln->pw[ln->n_pw - 1];
      if (w->poison) continue;
      ln->rd_err_credit--;
      w->poison = 1;
      w->known = 0;
      ln->mem_poison = 1;
      ln->mem_known = 0;
      ln->cur_known = 0;
      o->converted = 1;
      o->resp = RESP_SLVERR;
      io_stat[IO_STAT_READ_ERRORS]++;
      stash_poisoned(o);
      return 1;
    }
  }

  for (int i = 0; i < n_ops; i++) {
    io_op *o = &ops[i];
    hkm_val v;
    if (!o->used || o->line != line || !quiet_ok(o, &pre)) continue;
    v = ln->cur;
    merge(o, &v);
    if ((o->full || ln->cur_known) && !hkm_val_eq(&v, &e->val)) continue;
    quiet_bind(i);
    return 1;
  }

  if (pass_lookup_on(line, e)) return 1;

  // The write of an I/O operation whose lookup the model gave to an agent
  // request
  if (ln->active >= 0 && hkm.tx[ln->active].kind == K_REQ) {
    for (int i = 0; i < n_ops; i++) {
      io_op *o = &ops[i];
      hkm_htxn *t = &hkm.tx[ln->active];
      hkm_val v;
      if (!o->used || o->line != line || !o->write || !order_ready(o)) continue;
      if (t->snp_todo || t->ack_wait) continue;
      v = t->dirty ? t->dirty_val : ln->cur;
      merge(o, &v);
      if (!hkm_val_eq(&v, &e->val)) continue;
      if (take_over(i, -1) >= 0 && o->state == IOS_APPLIED) return 1;
      return 0;
    }
  }
  return 0;
}

// Data the line did not hold under the model's order so far: a write with no
// other evidence may have looked up first.
int hkm_io_explain(int line, int beat, const uint64_t *data) {
  hkm_line *ln = &hkm.lines[line];
  hkm_entry pre;
  for (int i = 0; i < n_ops; i++) {
    io_op *o = &ops[i];
    hkm_val v;
    if (!o->used || o->line != line || !quiet_ok(o, &pre)) continue;
    v = ln->cur;
    merge(o, &v);
    if (!hkm_beat_eq(&v, beat, data)) continue;
    quiet_bind(i);
    return 1;
  }
  return 0;
}

// The old word of an Atomic that the line did not hold under the model's
// order so far: a write with no other evidence may have looked up first.
int hkm_io_explain_word(int line, int word, uint64_t value) {
  hkm_line *ln = &hkm.lines[line];
  hkm_entry pre;
  for (int i = 0; i < n_ops; i++) {
    io_op *o = &ops[i];
    hkm_val v;
    if (!o->used || o->line != line || !quiet_ok(o, &pre)) continue;
    if (!o->full && !ln->cur_known) continue;
    v = ln->cur;
    merge(o, &v);
    if (v.w[word] != value) continue;
    quiet_bind(i);
    return 1;
  }
  return 0;
}

// ---- Port events ------------------------------------------------------------------------------

static void check_resp(const char *rule, const io_op *o, int want, int seen) {
  char e[96];
  char s[96];
  if (want == seen) return;
  snprintf(e, sizeof e, "resp=%d", want);
  snprintf(s, sizeof s, "resp=%d for %s", seen, io_name(o));
  hkm_error(rule, e, s);
}

static void add_cand(io_op *o, const hkm_line *ln, int fenced) {
  io_cand c;
  c.val = ln->cur;
  c.known = ln->cur_known;
  c.poison = ln->mem_poison;
  c.fenced = fenced;
  for (int k = 0; k < o->ncand; k++) {
    io_cand *p = &o->cand[k];
    if (p->known == c.known && p->poison == c.poison && p->fenced == c.fenced &&
        (!c.known || hkm_val_eq(&p->val, &c.val)))
      return;
  }
  if (o->ncand == MAX_CAND) return;
  o->cand[o->ncand++] = c;
  if (o->ncand > io_stat[IO_STAT_MAX_CANDIDATES]) io_stat[IO_STAT_MAX_CANDIDATES] = o->ncand;
}

static void sample(io_op *o) {
  hkm_line *ln = &hkm.lines[o->line];
  if (o->write || o->cross || o->rbeats > 0 || o->looked || ln->active >= 0) return;
  if (o->state != IOS_FLOAT) return;
  if (ln->dir.st == DIR_E) return;
  add_cand(o, ln, ln->dir.st == DIR_I && fenced_set(o->line));
}

static int accept(hkm_event *e, int write) {
  int i = op_new();
  io_op *o = &ops[i];
  memset(o, 0, sizeof *o);
  o->used = 1;
  o->write = write;
  o->id = (unsigned)e->tid;
  o->addr = e->line;
  o->len = e->state;
  o->size = e->owner;
  o->burst = e->where;
  o->lock = e->src;
  o->qos = (int)e->h.qos;
  o->line = hkm_line_get(o->addr >> 6);
  o->cross = burst_refused(o);
  o->accept = e->cycle;
  o->seq = io_seq++;
  o->state = IOS_FLOAT;
  o->ti = -1;
  o->resp = RESP_OKAY;
  o->stash_rec = -1;
  o->stash_ti = -1;
  if (write && e->poison) {
    // AWUSER asked for a stash: it stashes only with ENABLE set at the AW
    // handshake and the burst accepted.
    o->target = e->sh < (uint64_t)hkm.num_agents ? (int)e->sh : 0;
    o->stash_rec = hkm_stash_open(e->cycle);
    o->stash = hkm_stash_enabled_at(e->cycle) && !o->cross;
    if (!o->stash) {
      hkm_stash_resolve(o->stash_rec, SO_DROPPED);
      o->stash_rec = -1;
    }
  }
  io_stat[write ? IO_STAT_WRITES : IO_STAT_READS]++;
  if (o->cross) {
    io_stat[IO_STAT_REFUSED]++;
    o->resp = RESP_SLVERR;
    o->state = IOS_APPLIED;
  }
  hkm_trace("I/O accepts %s", io_name(o));
  sample(o);
  return 1;
}

static int write_beat(hkm_event *e) {
  int i = oldest_wanting_data();
  io_op *o;
  uint32_t strb = (uint32_t)e->sh;
  int lo;
  int hi;
  int offset;
  char seen[128];

  if (i < 0) {
    hkm_why("an accepted AW burst waiting for W data");
    return 0;
  }
  o = &ops[i];
  beat_lanes(o, o->wbeats, &lo, &hi, &offset);
  if (e->dst != (o->wbeats == o->len)) {
    snprintf(seen, sizeof seen, "WLAST=%d on beat %d of %s", e->dst, o->wbeats, io_name(o));
    hkm_error("I/O W beat", "WLAST on the last beat only", seen);
  }
  if (!o->cross) {
    for (int lane = 0; lane < BUS_BYTES; lane++) {
      if (!((strb >> lane) & 1u)) continue;
      if (lane < lo || lane > hi) continue;
      o->mask |= bit(offset + lane);
      o->bytes[offset + lane] = data_byte(e->data, lane);
    }
  }
  o->wbeats++;
  if (o->wbeats > o->len) {
    o->full = o->mask == ~UINT64_C(0);
    if (!o->cross) io_stat[o->full ? IO_STAT_FULL_WRITES : IO_STAT_PARTIAL_WRITES]++;
    if (o->ti >= 0) hkm_tx_release(o->ti);
  }
  return 1;
}

// A candidate that explains one R beat
static int cand_fits(const io_op *o, const io_cand *c, int lo, int hi, int offset, const uint64_t *data,
                     int resp) {
  if (c->fenced || c->poison) return resp == RESP_SLVERR;
  if (resp != RESP_OKAY) return 0;
  if (!c->known) return 1;
  for (int lane = lo; lane <= hi; lane++) {
    if (val_byte(&c->val, offset + lane) != data_byte(data, lane)) return 0;
  }
  (void)o;
  return 1;
}

// Reads look up in AR order, so a copy bound to p can be o's only if every
// read of the line from p up to o looked up earlier, either without a snoop
// or with the copy an older read was offered. Each of them must hold a
// sampled value or such a copy, and none between may be bound to a lookup of
// its own. The reads between them are then marked looked.
static int quiet_chain(const io_op *p, const io_op *o) {
  if (p->seq > o->seq || (p->ncand == 0 && !p->has_spare) || !unlooked(o)) return 0;
  for (int pass = 0; pass < 2; pass++) {
    for (int k = 0; k < n_ops; k++) {
      io_op *q = &ops[k];
      if (q == p || q == o || !q->used || q->write || q->cross || q->line != o->line) continue;
      if (q->seq < p->seq || q->seq > o->seq || q->rbeats > 0 || q->looked) continue;
      if (pass == 0 && (q->state != IOS_FLOAT || (q->ncand == 0 && !q->has_spare))) return 0;
      if (pass == 1) q->looked = 1;
    }
  }
  return 1;
}

// The reads of a line that hold copies and have returned nothing may each
// have taken the copy of the next older one, the oldest of them having read
// the line without a snoop. This read then takes the youngest copy. Reads
// between them must have read the line without a snoop as well.
static int shift_copies(int i, int lo, int hi, int offset, const uint64_t *data, int resp) {
  io_op *o = &ops[i];
  int age[MAX_LINE_OPS];
  int link[MAX_LINE_OPS];
  int n_link = 0;
  int quiet = 0;
  int n = by_age(o->line, age, MAX_LINE_OPS);
  int k = 0;

  if (!unlooked(o)) return 0;
  while (k < n && age[k] != i) k++;
  for (k--; k >= 0 && !quiet; k--) {
    io_op *q = &ops[age[k]];
    if (q->write || q->cross || q->rbeats > 0 || (q->state == IOS_FLOAT && q->looked)) continue;
    if (q->exact && q->state == IOS_APPLIED) {
      if (n_link == 0 && !cand_fits(o, &q->ex, lo, hi, offset, data, resp)) return 0;
      link[n_link++] = age[k];
      quiet = n_link > 1 && (q->ncand > 0 || q->has_spare);
      continue;
    }
    if (q->state != IOS_FLOAT || (q->ncand == 0 && !q->has_spare)) return 0;
  }
  if (!quiet) return 0;

  // Move every copy one read younger
  o->exact = 1;
  o->ex = ops[link[0]].ex;
  o->state = IOS_APPLIED;
  for (int m = 0; m + 1 < n_link; m++) ops[link[m]].ex = ops[link[m + 1]].ex;
  ops[link[n_link - 1]].exact = 0;
  ops[link[n_link - 1]].state = IOS_FLOAT;
  ops[link[n_link - 1]].looked = 1;
  for (int m = 0; m < n; m++) {
    io_op *q = &ops[age[m]];
    if (q->write || q->cross || q->rbeats > 0 || q->state != IOS_FLOAT) continue;
    if (q->seq > ops[link[n_link - 1]].seq && q->seq < o->seq) q->looked = 1;
  }
  io_stat[IO_STAT_MOVED_LOOKUPS]++;
  hkm_trace("I/O %s takes the copied data of %s, older copies move one read on", io_name(o),
            io_name(&ops[link[0]]));
  return 1;
}

// Another read of the line that took a copy with SnpCopy and has returned
// nothing yet may have been this one.
static int take_exact(int i, int lo, int hi, int offset, const uint64_t *data, int resp) {
  io_op *o = &ops[i];
  for (int j = 0; j < n_ops; j++) {
    io_op *p = &ops[j];
    if (j == i || !p->used || p->write || p->line != o->line || !p->exact || p->rbeats > 0) continue;
    if (p->state != IOS_APPLIED || !cand_fits(o, &p->ex, lo, hi, offset, data, resp)) continue;
    if (!quiet_chain(p, o)) continue;
    o->exact = 1;
    o->ex = p->ex;
    o->state = IOS_APPLIED;
    p->exact = 0;
    p->state = IOS_FLOAT;
    p->looked = 1;
    io_stat[IO_STAT_MOVED_LOOKUPS]++;
    hkm_trace("I/O %s takes the copied data of %s", io_name(o), io_name(p));
    return 1;
  }
  return shift_copies(i, lo, hi, offset, data, resp);
}

// The read the model bound to a SnpCopy still being answered returns data
// first, so it read the line without a snoop before the copy was taken. The
// copy then belongs to the next read of the line in AR order.
static int give_copy_away(int i) {
  io_op *o = &ops[i];
  int j;
  io_op *p;
  if (o->ncand == 0) return 0;
  j = next_unlooked(o);
  if (j < 0) return 0;
  p = &ops[j];
  hkm.tx[o->ti].io = j;
  p->state = IOS_ACTIVE;
  p->ti = o->ti;
  o->state = IOS_FLOAT;
  o->looked = 1;
  o->ti = -1;
  io_stat[IO_STAT_MOVED_LOOKUPS]++;
  hkm_trace("I/O %s gives its SnpCopy to %s", io_name(o), io_name(p));
  return 1;
}

// A read bound to a copy that returns a value it sampled earlier read the
// line without a snoop. Its copy moves to the next read in AR order, and a
// copy held by that read moves on in turn. A copy that no unanswered read
// can take is no fit.
static int pass_copy_on(int i) {
  io_op *o = &ops[i];
  io_cand carry = o->ex;
  int age[MAX_LINE_OPS];
  int n = by_age(o->line, age, MAX_LINE_OPS);
  int k = 0;
  while (k < n && age[k] != i) k++;
  for (k++; k < n; k++) {
    io_op *p = &ops[age[k]];
    io_cand held;
    if (p->write || p->cross || p->looked) continue;
    if (p->rbeats > 0 || p->state == IOS_ACTIVE) return 0;
    if (p->state == IOS_FLOAT) {
      p->exact = 1;
      p->ex = carry;
      p->state = IOS_APPLIED;
      hkm_trace("I/O %s passes its SnpCopy to %s", io_name(o), io_name(p));
      return 1;
    }
    if (!p->exact) return 0;
    held = p->ex;
    p->ex = carry;
    carry = held;
  }
  return 0;
}

// Moves the candidates that fit this beat to the front and counts them
static int fitting(io_op *o, int lo, int hi, int offset, const uint64_t *data, int resp) {
  int n = 0;
  for (int k = 0; k < o->ncand; k++) {
    if (cand_fits(o, &o->cand[k], lo, hi, offset, data, resp)) o->cand[n++] = o->cand[k];
  }
  return n;
}

// A read bound to a SnpCopy whose beats all fit a value it sampled may have
// looked up without a snoop. The copy then belongs to the next read of the
// line in AR order, which may take it if nothing else explains its data.
static void offer_copy(const io_op *o) {
  int j;
  if (!o->exact || o->write || o->cross || o->ncand == 0) return;
  j = next_unlooked(o);
  if (j < 0) return;
  ops[j].has_spare = 1;
  ops[j].spare = o->ex;
}

// A read that returned data without a SnpCopy, all of which the copy of an
// older read of the line also holds, may have taken that copy: the older read
// bound to it has looked up at another moment if its data says so.
static void spend_copy(const io_op *o) {
  if (o->exact || o->write || o->cross || o->rmask == 0) return;
  for (int j = 0; j < n_ops; j++) {
    io_op *p = &ops[j];
    int same = 1;
    if (p == o || !p->used || p->write || p->cross || p->line != o->line || p->seq > o->seq) continue;
    if (!p->exact || p->rbeats > 0 || p->ncand == 0 || !p->ex.known || p->ex.poison || p->ex.fenced) continue;
    for (int k = 0; k < LINE_BYTES && same; k++) {
      if (((o->rmask >> k) & 1u) && val_byte(&p->ex.val, k) != o->rbytes[k]) same = 0;
    }
    if (!same) continue;
    p->copy_spent = 1;
    hkm_trace("I/O %s returned data that the SnpCopy of %s also holds", io_name(o), io_name(p));
    return;
  }
}

static int read_beat(hkm_event *e) {
  int i = oldest(0, (unsigned)e->tid, 0);
  io_op *o;
  int resp = (int)e->poison;
  int lo;
  int hi;
  int offset;
  int fits = 0;
  char rule[48];
  char seen[160];

  if (i < 0) {
    snprintf(seen, sizeof seen, "R beat id=%d resp=%d", e->tid, resp);
    hkm_error("I/O R beat", "an outstanding read with that ID", seen);
    return 1;
  }
  o = &ops[i];
  if (o->state == IOS_ACTIVE && !give_copy_away(i)) {
    hkm_why("the SnpCopy answer of %s before its data", io_name(o));
    return 0;
  }
  half_lanes(o, o->rbeats, &lo, &hi, &offset);
  snprintf(rule, sizeof rule, "I/O R beat %d", o->rbeats);
  if (e->dst != (o->rbeats == o->len)) {
    snprintf(seen, sizeof seen, "RLAST=%d on beat %d of %s", e->dst, o->rbeats, io_name(o));
    hkm_error(rule, "RLAST on the last beat only", seen);
  }

  if (o->cross) {
    check_resp(rule, o, RESP_SLVERR, resp);
  } else {
    if (!o->exact) {
      if (o->rbeats == 0) sample(o);
      for (int k = 0; k < o->ncand && !fits; k++) fits = cand_fits(o, &o->cand[k], lo, hi, offset, e->data, resp);
      if (!fits && o->rbeats == 0 && take_exact(i, lo, hi, offset, e->data, resp)) fits = 1;
      if (!fits && o->rbeats == 0 && o->has_spare && cand_fits(o, &o->spare, lo, hi, offset, e->data, resp)) {
        o->exact = 1;
        o->ex = o->spare;
        o->state = IOS_APPLIED;
        o->looked = 1;
        fits = 1;
        io_stat[IO_STAT_MOVED_LOOKUPS]++;
        hkm_trace("I/O %s takes the SnpCopy an older read of the line returned", io_name(o));
      }
      if (!fits && !o->exact && o->rbeats == 0 && resp == RESP_OKAY &&
          hkm_io_explain(o->line, offset / BUS_BYTES, e->data)) {
        sample(o);
        for (int k = 0; k < o->ncand && !fits; k++) fits = cand_fits(o, &o->cand[k], lo, hi, offset, e->data, resp);
      }
      // Keep only the candidates that fit every beat so far
      if (fits) {
        int n = fitting(o, lo, hi, offset, e->data, resp);
        if (n > 0) o->ncand = n;
      }
    } else {
      fits = cand_fits(o, &o->ex, lo, hi, offset, e->data, resp);
      // Keep the candidates that also fit, in case the read had looked up
      // without its SnpCopy before the copy was taken
      if (fits) o->ncand = fitting(o, lo, hi, offset, e->data, resp);
      // The copy may have served another read of the line, this one reading
      // the line at a moment it was not owned. The candidates left are those
      // that fit every earlier beat, so the copy can be given up on any beat,
      // the first one where it and a sampled value differ.
      if (!fits) {
        for (int k = 0; k < o->ncand && !fits; k++) fits = cand_fits(o, &o->cand[k], lo, hi, offset, e->data, resp);
        if (fits && !o->copy_spent && !pass_copy_on(i)) fits = 0;
        if (fits) {
          o->ncand = fitting(o, lo, hi, offset, e->data, resp);
          o->exact = 0;
          o->looked = 1;
          io_stat[IO_STAT_MOVED_LOOKUPS]++;
          hkm_trace("I/O %s read the line without its SnpCopy", io_name(o));
        }
      }
    }
    if (!fits && resp == RESP_SLVERR && (o->err_taken || hkm.lines[o->line].rd_err_credit > 0)) {
      if (!o->err_taken) {
        hkm.lines[o->line].rd_err_credit--;
        io_stat[IO_STAT_READ_ERRORS]++;
      }
      o->err_taken = 1;
      fits = 1;
    }
    if (!fits) {
      char want[80];
      char got[80];
      const io_cand *c = o->exact ? &o->ex : (o->ncand > 0 ? &o->cand[0] : NULL);
      if (c) {
        hkm_beat_str(&c->val.w[(offset / BUS_BYTES) * 4], want, sizeof want);
        if (c->fenced || c->poison) snprintf(want, sizeof want, "SLVERR (%s)", c->fenced ? "fenced miss" : "poisoned line");
      } else {
        snprintf(want, sizeof want, "a value the line held while the read was outstanding");
      }
      hkm_beat_str(e->data, got, sizeof got);
      snprintf(seen, sizeof seen, "resp=%d lanes %d..%d %s for %s", resp, lo, hi, got, io_name(o));
      hkm_error(rule, want, seen);
    }
  }
  if (o->rbeats == 0 && !o->cross) mark_older_looked(o);
  if (fits && resp == RESP_OKAY) {
    for (int lane = lo; lane <= hi; lane++) {
      o->rmask |= bit(offset + lane);
      o->rbytes[offset + lane] = data_byte(e->data, lane);
    }
  }
  o->rbeats++;
  io_stat[IO_STAT_R_BEATS]++;
  if (o->rbeats > o->len) hkm_trace("I/O last R beat resp=%d for %s", resp, io_name(o));
  if (o->rbeats > o->len) offer_copy(o);
  if (o->rbeats > o->len) spend_copy(o);
  if (o->rbeats > o->len) hkm_qos_released(o->line, o->qos, o->accept);
  if (o->rbeats > o->len) o->used = 0;
  return 1;
}

// A partial write applied before its memory read was seen to fail merged
// into poisoned data after all.
static int read_error_fits(const io_op *o) {
  return o->write && o->resp == RESP_OKAY && !o->full && !o->cross && hkm.lines[o->line].rd_err_credit > 0;
}

static void read_error(io_op *o) {
  hkm_line *ln = &hkm.lines[o->line];
  ln->rd_err_credit--;
  io_stat[IO_STAT_READ_ERRORS]++;
  o->resp = RESP_SLVERR;

  // Its memory write, if still queued, carries the poison.
  if (!o->converted && ln->n_pw > 0 && !ln->pw[ln->n_pw - 1].poison) {
    ln->pw[ln->n_pw - 1].poison = 1;
    ln->pw[ln->n_pw - 1].known = 0;
    ln->mem_poison = 1;
    ln->mem_known = 0;
    ln->cur_known = 0;
    o->converted = 1;
  }
  stash_poisoned(o);
}

static int write_resp(hkm_event *e) {
  int i = oldest(1, (unsigned)e->tid, 0);
  io_op *o;
  int resp = (int)e->poison;
  char seen[160];
  hkm_entry pre;

  if (i < 0) {
    snprintf(seen, sizeof seen, "B id=%d resp=%d", e->tid, resp);
    hkm_error("I/O B response", "an outstanding write with that ID", seen);
    return 1;
  }
  o = &ops[i];
  if (o->wbeats <= o->len) {
    snprintf(seen, sizeof seen, "B before the last W beat of %s", io_name(o));
    hkm_error("I/O B response", "B after WLAST", seen);
    return 1;
  }
  if (o->state == IOS_FLOAT) {
    hkm_line *ln = &hkm.lines[o->line];
    if (order_ready(o) && ln->active < 0 && line_ready(o) && op_fenced(o, &ln->dir)) {
      hkm_dec d;
      decide(o, &ln->dir, &d);
      lookup(i, &d, -1, &ln->dir);
    } else if (quiet_ok(o, &pre)) {
      quiet_bind(i);
    } else if (order_ready(o) && take_over(i, -1) >= 0) {
      if (o->state == IOS_ACTIVE) return 0;
    } else {
      if (!hkm.why[0]) hkm_why("%s looked up and applied before its B", io_name(o));
      return 0;
    }
  }
  if (o->state == IOS_ACTIVE) {
    hkm_why("every snoop answer of %s before its B", io_name(o));
    return 0;
  }
  if (resp == RESP_SLVERR && read_error_fits(o)) read_error(o);
  check_resp("I/O B response", o, o->resp, resp);
  io_stat[IO_STAT_B_RESPONSES]++;
  hkm_trace("I/O B resp=%d for %s", resp, io_name(o));
  hkm_qos_released(o->line, o->qos, o->accept);
  o->used = 0;
  return 1;
}

int hkm_io_event(hkm_event *e) {
  switch (e->agent) {
    case IO_AR: return accept(e, 0);
    case IO_AW: return accept(e, 1);
    case IO_W:  return write_beat(e);
    case IO_R:  return read_beat(e);
    default:    return write_resp(e);
  }
}

void hkm_io_end_cycle(void) {
  for (int i = 0; i < n_ops; i++) {
    if (ops[i].used && !ops[i].write) sample(&ops[i]);
  }
}

// I/O bursts accepted and not yet answered, which may still hold trackers
int hkm_io_open(void) {
  int n = 0;
  for (int i = 0; i < n_ops; i++) n += ops[i].used != 0;
  return n;
}

void hkm_io_final(void) {
  char seen[200];
  for (int i = 0; i < n_ops; i++) {
    io_op *o = &ops[i];
    if (!o->used) continue;
    if (o->write) {
      snprintf(seen, sizeof seen, "%s with %d W beats never answered", io_name(o), o->wbeats);
    } else {
      snprintf(seen, sizeof seen, "%s with %d of %d beats returned", io_name(o), o->rbeats, o->len + 1);
    }
    hkm_error("final I/O", "every burst answered", seen);
  }
}

// ---- Testbench calls -----------------------------------------------------------------------------

static hkm_event *io_push(int kind, int sub, int cycle) {
  hkm_event *e = hkm_event_add(kind, cycle);
  e->agent = sub;
  return e;
}

static int addr_event(int sub, int cycle, int id, long long addr, int len, int size, int burst,
                      int lock) {
  hkm_event *e = io_push(EV_IO_IN, sub, cycle);
  e->tid = id;
  e->line = (uint64_t)addr;
  e->state = len;
  e->owner = size;
  e->where = burst;
  e->src = lock;
  return 0;
}

int hkm_io_ar(int cycle, int id, long long addr, int len, int size, int burst, int lock, int qos) {
  addr_event(IO_AR, cycle, id, addr, len, size, burst, lock);
  hkm.ev[hkm.n_ev - 1].h.qos = (unsigned)qos & 0xfu;
  return 0;
}

int hkm_io_aw(int cycle, int id, long long addr, int len, int size, int burst, int lock,
              int stash_valid, int stash_target, int qos) {
  addr_event(IO_AW, cycle, id, addr, len, size, burst, lock);
  hkm.ev[hkm.n_ev - 1].poison = stash_valid != 0;
  hkm.ev[hkm.n_ev - 1].sh = (uint64_t)(unsigned)stash_target;
  hkm.ev[hkm.n_ev - 1].h.qos = (unsigned)qos & 0xfu;
  return 0;
}

// A live I/O operation on the line with this QoS value
int hkm_io_qos_on_line(int line, int qos) {
  for (int i = 0; i < n_ops; i++) {
    if (ops[i].used && ops[i].line == line && ops[i].qos == qos) return 1;
  }
  return 0;
}

int hkm_io_w(int cycle, const svBitVecVal *data, const svBitVecVal *strb, int last) {
  hkm_event *e = io_push(EV_IO_IN, IO_W, cycle);
  vec_words(data, e->data, 4);
  e->sh = (uint64_t)strb[0];
  e->dst = last != 0;
  return 0;
}

int hkm_io_r(int cycle, int id, const svBitVecVal *data, int resp, int last) {
  hkm_event *e = io_push(EV_IO_OUT, IO_R, cycle);
  e->tid = id;
  vec_words(data, e->data, 4);
  e->poison = resp;
  e->dst = last != 0;
  return 0;
}

int hkm_io_b(int cycle, int id, int resp) {
  hkm_event *e = io_push(EV_IO_OUT, IO_B, cycle);
  e->tid = id;
  e->poison = resp;
  return 0;
}

// ---- Stashing writes -----------------------------------------------------------------------------

// The write is visible. A stashing transaction now owes StashData, or, for a
// poisoned line, its release pass. Any other stash request was dropped.
static void stash_applied(io_op *o, const hkm_val *v, int known, int poison) {
  hkm_htxn *t = o->ti >= 0 ? &hkm.tx[o->ti] : NULL;
  if (o->stash_rec < 0) return;
  if (!t || t->stash_phase != SP_LOOKED) {
    hkm_stash_resolve(o->stash_rec, SO_DROPPED);
  } else {
    t->stash_val = *v;
    t->stash_known = known;
    t->stash_phase = poison ? SP_RELEASE : SP_DATA;
    if (poison) hkm_stash_resolve(o->stash_rec, SO_DROPPED);
  }
  o->stash_rec = -1;
}

// The write of a stashing tracker, until its B
static io_op *stash_op(int ti) {
  for (int i = 0; i < n_ops; i++) {
    io_op *o = &ops[i];
    if (o->used && o->stash_ti == ti && o->seq == hkm.tx[ti].stash_seq) return o;
  }
  return NULL;
}

// The write was found poisoned after it was applied, by its memory write,
// its B or its release pass. A stash that still owes StashData ends with the
// release pass, and one that has sent it broke the rule for poisoned lines.
static void stash_poisoned(const io_op *o) {
  hkm_htxn *t;
  char seen[128];
  if (o->stash_sent) {
    snprintf(seen, sizeof seen, "StashData to agent %d for line %llx, whose merge was poisoned", o->target,
             (unsigned long long)hkm_line_addr(o->line));
    hkm_error("home StashData", "none for a poisoned line", seen);
    return;
  }
  if (o->stash_ti < 0) return;
  t = &hkm.tx[o->stash_ti];
  if (t->state != H_ACTIVE || t->kind != K_IO || t->stash_seq != o->seq || t->stash_phase != SP_DATA) return;
  t->stash_phase = SP_RELEASE;
  hkm_stash_resolve(t->stash_rec, SO_DROPPED);
  hkm_trace("I/O %s merged into poisoned data: no StashData", io_name(o));
}

void hkm_io_stash_sent(int ti) {
  io_op *o = stash_op(ti);
  if (o) o->stash_sent = 1;
}

// A release pass in place of StashData: the write's memory read failed,
// which the model learns only from the write's B, its memory write or this
// pass, whichever comes first.
int hkm_io_stash_poisoned(int ti) {
  io_op *o = stash_op(ti);
  if (!o || !read_error_fits(o)) return 0;
  read_error(o);
  return 1;
}

// An E commit for a stash target with no agent request to explain it
int hkm_io_stash_commit_bind(int line, const hkm_entry *seen, int tid) {
  hkm_line *ln = &hkm.lines[line];
  hkm_dec d;
  int best = -1;
  if (ln->active >= 0 || seen->st != DIR_E) return 0;
  for (int i = 0; i < n_ops; i++) {
    io_op *o = &ops[i];
    if (!o->used || !o->write || !o->stash || o->line != line || o->target != seen->owner) continue;
    if (!order_ready(o) || !line_ready(o)) continue;
    if (best < 0 || o->seq < ops[best].seq) best = i;
  }
  if (best < 0) return 0;
  ops[best].stash_miss = ln->dir.st == DIR_I;
  decide(&ops[best], &ln->dir, &d);
  if (!d.changed || d.entry.st != DIR_E || op_fenced(&ops[best], &ln->dir)) {
    ops[best].stash_miss = 0;
    return 0;
  }
  lookup(best, &d, tid, &ln->dir);
  return 1;
}

// StashData on a line whose lookup the model gave to the target's own read
// miss: the lookup was the stash.
int hkm_io_stash_take(int line, int target, int tid) {
  int age[MAX_LINE_OPS];
  int n = by_age(line, age, MAX_LINE_OPS);
  for (int k = 0; k < n; k++) {
    io_op *o = &ops[age[k]];
    if (!o->write || !o->stash || o->target != target || !order_ready(o)) continue;
    if (take_over(age[k], tid) >= 0) return 1;
  }
  return 0;
}
