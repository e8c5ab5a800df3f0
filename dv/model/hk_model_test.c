// ============================================================================
// hk_model_test.c  Self-test of the reference model with directed sequences
// ============================================================================

#include "hk_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

// ---- Protocol codes ------------------------------------------------------------

enum {
  RS = 0x01, RU = 0x02, CU = 0x03, WB = 0x04, EV = 0x05, AT = 0x06,
  SNP_RESP = 0x08, FWD_ACK = 0x09, COMP_ACK = 0x0a, SNP_RESP_DATA = 0x0c,
  FWD_ACK_DATA = 0x0d, WRITE_DATA = 0x0e, COMP = 0x10, COMP_DBID = 0x11,
  RETRY = 0x12, GRANT = 0x13, SNP_INV = 0x14, SNP_FWD_S = 0x15, SNP_FWD_U = 0x16,
  SNP_COPY = 0x17, COMP_DATA = 0x18, ATOMIC_RESULT = 0x19, FWD_DATA = 0x1c,
  STASH_ACK = 0x0b, STASH_DATA = 0x1a
};
enum { I = 0, S = 1, E = 2, M = 3 };

#define HOME  home
#define SLICE 3

// ---- Flits ---------------------------------------------------------------------

typedef struct {
  unsigned op, src, dst, txn, htid;
  unsigned long long addr;
  unsigned fwd_id, fwd_txn, state, atom_op, qos, cls, beat, poison, credit, err;
} hdr_t;

typedef struct {
  uint64_t w[8];
} line_t;

static int       cyc;
static long long errs;
static int       verbose;
static int       agent_w = 5;
static int       home = 32;

static void put(svBitVecVal *v, int *pos, unsigned long long x, int width) {
  for (int i = 0; i < width; i++, (*pos)++) {
    if ((x >> i) & 1u) v[*pos >> 5] |= 1u << (*pos & 31);
  }
}

static void pack(const hdr_t *h, svBitVecVal *v) {
  int pos = 0;
  memset(v, 0, 4 * sizeof *v);
  put(v, &pos, h->err, 1);
  put(v, &pos, h->credit, 1);
  put(v, &pos, h->poison, 1);
  put(v, &pos, h->beat, 1);
  put(v, &pos, h->cls, 2);
  put(v, &pos, h->qos, 4);
  put(v, &pos, h->atom_op, 3);
  put(v, &pos, h->state, 2);
  put(v, &pos, h->fwd_txn, 8);
  put(v, &pos, h->fwd_id, agent_w);
  put(v, &pos, h->addr, 48);
  put(v, &pos, h->htid, 6);
  put(v, &pos, h->txn, 8);
  put(v, &pos, h->dst, agent_w);
  put(v, &pos, h->src, agent_w);
  put(v, &pos, h->op, 5);
}

static void words(const uint64_t *w, int n, svBitVecVal *v) {
  for (int i = 0; i < n; i++) {
    v[2 * i] = (svBitVecVal)w[i];
    v[2 * i + 1] = (svBitVecVal)(w[i] >> 32);
  }
}

static int two_beats(unsigned op) {
  return op == SNP_RESP_DATA || op == FWD_ACK_DATA || op == WRITE_DATA || op == COMP_DATA ||
         op == FWD_DATA || op == STASH_DATA;
}

static hdr_t mk(unsigned op, unsigned src, unsigned dst, unsigned txn, unsigned htid,
                unsigned long long line) {
  hdr_t h;
  memset(&h, 0, sizeof h);
  h.op = op;
  h.src = src;
  h.dst = dst;
  h.txn = txn;
  h.htid = htid;
  h.addr = line << 6;
  return h;
}

// All beats of one message at one end. data is a line for data messages and
// one beat otherwise (NULL for zero).
static void flits(int where, int s, int d, hdr_t h, const uint64_t *data) {
  svBitVecVal hv[4];
  svBitVecVal dv[8];
  uint64_t zero[4] = {0, 0, 0, 0};
  int nb = two_beats(h.op) ? 2 : 1;
  for (int b = 0; b < nb; b++) {
    const uint64_t *beat = data ? data + (nb == 2 ? 4 * b : 0) : zero;
    h.beat = nb == 2 ? (unsigned)b : 0;
    pack(&h, hv);
    words(beat, 4, dv);
    errs += hkm_flit(cyc, where, s, d, hv, dv);
  }
}

static void tick(void) {
  errs += hkm_cycle(cyc);
  cyc++;
}

// A message sent in one cycle and delivered in the next.
static void msg(int s, int d, hdr_t h, const uint64_t *data) {
  flits(0, s, d, h, data);
  tick();
  flits(1, s, d, h, data);
  tick();
}

// The raw sharer field of an entry naming agents sh: the vector itself on
// FM32, and on LP64 whole groups past four sharers, or the sharers in slots
// in agent order, which the scenarios keep equal to their arrival order
static uint64_t sharer_field(uint64_t sh) {
  uint64_t raw = 0;
  int k = 0;
  if (home <= 32) return sh;
  if (__builtin_popcountll(sh) > 4) {
    raw = 1ull << 28;
    for (int g = 0; g < 8; g++) {
      if ((sh >> (8 * g)) & 0xffu) raw |= 1ull << g;
    }
    return raw;
  }
  for (int a = 0; a < 64; a++) {
    if (!((sh >> a) & 1u)) continue;
    raw |= ((uint64_t)a | 0x40u) << (7 * k);
    k++;
  }
  return raw;
}

static void commit(unsigned long long line, int st, uint64_t sh, int owner, int tid) {
  svBitVecVal v[2];
  uint64_t raw = sharer_field(sh);
  words(&raw, 1, v);
  errs += hkm_commit(cyc, (long long)line, st, v, owner, tid);
}

static void store(int a, unsigned long long line, const line_t *val) {
  svBitVecVal v[16];
  words(val->w, 8, v);
  errs += hkm_store(cyc, a, (long long)line, v);
}

static void mem_write(unsigned long long line, const line_t *val, int poison) {
  svBitVecVal v[16];
  words(val->w, 8, v);
  errs += hkm_mem_write(cyc, (long long)line, v, poison);
}

static void mem_read(unsigned long long line, const line_t *val, int poison) {
  svBitVecVal v[16];
  words(val->w, 8, v);
  errs += hkm_mem_read(cyc, (long long)line, v, poison);
}

static int hkm_popcount_test(uint64_t x) {
  int n = 0;
  while (x) {
    x &= x - 1;
    n++;
  }
  return n;
}

// ---- Lines and values ----------------------------------------------------------------

static unsigned long long lineaddr(unsigned tag, unsigned set) {
  return ((unsigned long long)tag << 15) | ((unsigned long long)set << 4) | SLICE;
}

static line_t initial(unsigned long long line) {
  line_t v;
  for (int w = 0; w < 8; w++) v.w[w] = (line * 8 + (uint64_t)w) * UINT64_C(0x9E3779B97F4A7C15);
  return v;
}

static line_t pattern(uint64_t seed) {
  line_t v;
  for (int w = 0; w < 8; w++) v.w[w] = seed * 0x100 + (uint64_t)w;
  return v;
}

// ---- Protocol steps ---------------------------------------------------------------------

static void request(int a, unsigned op, unsigned txn, unsigned long long line) {
  msg(a, HOME, mk(op, (unsigned)a, 0, txn, 0, line), NULL);
}

static void comp_data(int a, unsigned txn, int tid, unsigned long long line, int st, const line_t *v) {
  hdr_t h = mk(COMP_DATA, 0, (unsigned)a, txn, (unsigned)tid, line);
  h.state = (unsigned)st;
  msg(HOME, a, h, v->w);
}

static void comp_ack(int a, unsigned txn, int tid, unsigned long long line) {
  msg(a, HOME, mk(COMP_ACK, (unsigned)a, 0, txn, (unsigned)tid, line), NULL);
}

static void home_comp(int a, unsigned op, unsigned txn, int tid, unsigned long long line) {
  msg(HOME, a, mk(op, 0, (unsigned)a, txn, (unsigned)tid, line), NULL);
}

static void snp_inv(int a, int tid, unsigned long long line) {
  msg(HOME, a, mk(SNP_INV, 0, (unsigned)a, 0, (unsigned)tid, line), NULL);
}

static void snp_resp(int a, int tid, unsigned long long line) {
  msg(a, HOME, mk(SNP_RESP, (unsigned)a, 0, 0, (unsigned)tid, line), NULL);
}

static void snp_resp_data(int a, int tid, unsigned long long line, const line_t *v) {
  msg(a, HOME, mk(SNP_RESP_DATA, (unsigned)a, 0, 0, (unsigned)tid, line), v->w);
}

static void write_data(int a, unsigned txn, int tid, unsigned long long line, int st, const line_t *v) {
  hdr_t h = mk(WRITE_DATA, (unsigned)a, 0, txn, (unsigned)tid, line);
  h.state = (unsigned)st;
  msg(a, HOME, h, v->w);
}

static hdr_t fwd_snoop(unsigned op, int owner, int tid, unsigned long long line, int req, unsigned txn) {
  hdr_t h = mk(op, 0, (unsigned)owner, 0, (unsigned)tid, line);
  h.fwd_id = (unsigned)req;
  h.fwd_txn = txn;
  return h;
}

static void fwd_data(int owner, int req, unsigned txn, int tid, unsigned long long line, int st,
                     const line_t *v) {
  hdr_t h = mk(FWD_DATA, (unsigned)owner, (unsigned)req, txn, (unsigned)tid, line);
  h.state = (unsigned)st;
  msg(owner, req, h, v->w);
}

// A full ReadShared or ReadUnique miss into E by agent a, memory holding v.
static void read_miss_v(int a, unsigned op, unsigned txn, int tid, unsigned long long line,
                        const line_t *v) {
  request(a, op, txn, line);
  commit(line, E, 0, a, tid);
  tick();
  mem_read(line, v, 0);
  tick();
  comp_data(a, txn, tid, line, E, v);
  comp_ack(a, txn, tid, line);
}

static void read_miss(int a, unsigned op, unsigned txn, int tid, unsigned long long line) {
  line_t v = initial(line);
  read_miss_v(a, op, txn, tid, line, &v);
}

// ReadShared by a from the clean E owner: both end in S.
static void share_clean(int owner, int a, unsigned txn, int tid, unsigned long long line,
                        const line_t *v) {
  request(a, RS, txn, line);
  commit(line, S, (1u << owner) | (1u << a), 0, tid);
  tick();
  msg(HOME, owner, fwd_snoop(SNP_FWD_S, owner, tid, line, a, txn), NULL);
  fwd_data(owner, a, txn, tid, line, S, v);
  msg(owner, HOME, mk(FWD_ACK, (unsigned)owner, 0, 0, (unsigned)tid, line), NULL);
  comp_ack(a, txn, tid, line);
}

// ReadShared by a on a line in S.
static void read_shared_hit(int a, unsigned txn, int tid, unsigned long long line, uint64_t sh,
                            const line_t *v) {
  request(a, RS, txn, line);
  commit(line, S, sh, 0, tid);
  tick();
  comp_data(a, txn, tid, line, S, v);
  comp_ack(a, txn, tid, line);
}

// ---- Scenarios ------------------------------------------------------------------------------

static void sc_read_miss_writeback(void) {
  unsigned long long l = lineaddr(1, 5);
  line_t v1 = pattern(1);
  read_miss(0, RS, 1, 5, l);
  store(0, l, &v1);
  tick();
  request(0, WB, 2, l);
  commit(l, I, 0, 0, 6);
  tick();
  home_comp(0, COMP_DBID, 2, 6, l);
  write_data(0, 2, 6, l, M, &v1);
  mem_write(l, &v1, 0);
  tick();
}

static void sc_forward_shared_dirty(void) {
  unsigned long long l = lineaddr(2, 5);
  line_t v1 = pattern(2);
  read_miss(0, RU, 1, 5, l);
  store(0, l, &v1);
  tick();
  request(1, RS, 7, l);
  commit(l, S, 0x3, 0, 9);
  tick();
  msg(HOME, 0, fwd_snoop(SNP_FWD_S, 0, 9, l, 1, 7), NULL);
  // FwdAckData reaches the home before the requester has its data
  msg(0, HOME, mk(FWD_ACK_DATA, 0, 0, 0, 9, l), v1.w);
  fwd_data(0, 1, 7, 9, l, S, &v1);
  comp_ack(1, 7, 9, l);
  mem_write(l, &v1, 0);
  tick();
  // Both keep S and a third reader gets the written line from memory
  read_shared_hit(2, 3, 11, l, 0x7, &v1);
}

static void sc_readunique_invalidate(void) {
  unsigned long long l = lineaddr(3, 6);
  line_t v0 = initial(l);
  line_t v2 = pattern(3);
  read_miss(0, RS, 1, 1, l);
  // A second reader forwards from the clean owner
  request(1, RS, 2, l);
  commit(l, S, 0x3, 0, 2);
  tick();
  msg(HOME, 0, fwd_snoop(SNP_FWD_S, 0, 2, l, 1, 2), NULL);
  fwd_data(0, 1, 2, 2, l, S, &v0);
  comp_ack(1, 2, 2, l);
  msg(0, HOME, mk(FWD_ACK, 0, 0, 0, 2, l), NULL);
  // ReadUnique by agent 2: both sharers invalidated, acks before data
  request(2, RU, 3, l);
  commit(l, E, 0, 2, 3);
  tick();
  snp_inv(0, 3, l);
  snp_inv(1, 3, l);
  snp_resp(1, 3, l);
  snp_resp(0, 3, l);
  comp_data(2, 3, 3, l, E, &v0);
  comp_ack(2, 3, 3, l);
  store(2, l, &v2);
  tick();
}

static void sc_cleanunique(void) {
  unsigned long long l = lineaddr(4, 7);
  line_t v0 = initial(l);
  read_miss(0, RS, 1, 1, l);
  request(1, RS, 1, l);
  commit(l, S, 0x3, 0, 2);
  tick();
  msg(HOME, 0, fwd_snoop(SNP_FWD_S, 0, 2, l, 1, 1), NULL);
  fwd_data(0, 1, 1, 2, l, S, &v0);
  msg(0, HOME, mk(FWD_ACK, 0, 0, 0, 2, l), NULL);
  comp_ack(1, 1, 2, l);
  // Agent 1 upgrades while agent 0 sends ReadUnique: agent 0 wins, and the
  // CleanUnique finds agent 1 invalidated and is served as ReadUnique.
  flits(0, 1, HOME, mk(CU, 1, 0, 2, 0, l), NULL);
  flits(0, 0, HOME, mk(RU, 0, 0, 2, 0, l), NULL);
  tick();
  flits(1, 0, HOME, mk(RU, 0, 0, 2, 0, l), NULL);
  tick();
  flits(1, 1, HOME, mk(CU, 1, 0, 2, 0, l), NULL);
  tick();
  commit(l, E, 0, 0, 3);
  tick();
  snp_inv(1, 3, l);
  snp_resp(1, 3, l);
  comp_data(0, 2, 3, l, E, &v0);
  comp_ack(0, 2, 3, l);
  commit(l, E, 0, 1, 4);
  tick();
  msg(HOME, 0, fwd_snoop(SNP_FWD_U, 0, 4, l, 1, 2), NULL);
  fwd_data(0, 1, 2, 4, l, E, &v0);
  msg(0, HOME, mk(FWD_ACK, 0, 0, 0, 4, l), NULL);
  comp_ack(1, 2, 4, l);
}

static void sc_cleanunique_hit(void) {
  unsigned long long l = lineaddr(5, 7);
  line_t v0 = initial(l);
  read_miss(0, RS, 1, 1, l);
  request(1, RS, 1, l);
  commit(l, S, 0x3, 0, 2);
  tick();
  msg(HOME, 0, fwd_snoop(SNP_FWD_S, 0, 2, l, 1, 1), NULL);
  fwd_data(0, 1, 1, 2, l, S, &v0);
  msg(0, HOME, mk(FWD_ACK, 0, 0, 0, 2, l), NULL);
  comp_ack(1, 1, 2, l);
  request(1, CU, 2, l);
  commit(l, E, 0, 1, 3);
  tick();
  snp_inv(0, 3, l);
  snp_resp(0, 3, l);
  home_comp(1, COMP, 2, 3, l);
  comp_ack(1, 2, 3, l);
}

// A forward reaching an owner whose WriteBack is in flight
static void sc_writeback_crossing_forward(void) {
  unsigned long long l = lineaddr(6, 8);
  line_t v1 = pattern(6);
  read_miss(0, RU, 1, 1, l);
  store(0, l, &v1);
  tick();
  flits(0, 0, HOME, mk(WB, 0, 0, 2, 0, l), NULL);
  request(1, RU, 5, l);
  flits(1, 0, HOME, mk(WB, 0, 0, 2, 0, l), NULL);
  tick();
  commit(l, E, 0, 1, 7);
  tick();
  msg(HOME, 0, fwd_snoop(SNP_FWD_U, 0, 7, l, 1, 5), NULL);
  fwd_data(0, 1, 5, 7, l, M, &v1);
  comp_ack(1, 5, 7, l);
  msg(0, HOME, mk(FWD_ACK, 0, 0, 0, 7, l), NULL);
  // The WriteBack is stale: no commit, CompDBID, WriteData with state I
  home_comp(0, COMP_DBID, 2, 8, l);
  write_data(0, 2, 8, l, I, &v1);
}

// SnpFwdShared to an owner with a pending WriteBack: memory written by
// FwdAckData, the WriteBack finds a sharer and reports S.
static void sc_writeback_crossing_fwd_shared(void) {
  unsigned long long l = lineaddr(7, 8);
  line_t v1 = pattern(7);
  read_miss(0, RU, 1, 1, l);
  store(0, l, &v1);
  tick();
  flits(0, 0, HOME, mk(WB, 0, 0, 2, 0, l), NULL);
  request(1, RS, 5, l);
  flits(1, 0, HOME, mk(WB, 0, 0, 2, 0, l), NULL);
  tick();
  commit(l, S, 0x3, 0, 7);
  tick();
  msg(HOME, 0, fwd_snoop(SNP_FWD_S, 0, 7, l, 1, 5), NULL);
  fwd_data(0, 1, 5, 7, l, S, &v1);
  comp_ack(1, 5, 7, l);
  msg(0, HOME, mk(FWD_ACK_DATA, 0, 0, 0, 7, l), v1.w);
  mem_write(l, &v1, 0);
  tick();
  commit(l, S, 0x2, 0, 8);
  tick();
  home_comp(0, COMP_DBID, 2, 8, l);
  write_data(0, 2, 8, l, S, &v1);
}

// An Evict crossing SnpInv is answered from the retained copy, then stale.
static void sc_evict_crossing_inv(void) {
  unsigned long long l = lineaddr(8, 9);
  line_t v0 = initial(l);
  read_miss(0, RS, 1, 1, l);
  share_clean(0, 1, 1, 2, l, &v0);
  flits(0, 1, HOME, mk(EV, 1, 0, 2, 0, l), NULL);
  request(2, RU, 1, l);
  commit(l, E, 0, 2, 3);
  tick();
  snp_inv(0, 3, l);
  snp_inv(1, 3, l);
  snp_resp(0, 3, l);
  snp_resp(1, 3, l);
  comp_data(2, 1, 3, l, E, &v0);
  comp_ack(2, 1, 3, l);
  flits(1, 1, HOME, mk(EV, 1, 0, 2, 0, l), NULL);
  tick();
  home_comp(1, COMP, 2, 4, l);
}

static void sc_atomic_on_dirty_owner(void) {
  unsigned long long l = lineaddr(9, 9);
  line_t v1 = pattern(9);
  line_t v2 = v1;
  uint64_t opnd[4] = {5, 0, 0, 0};
  uint64_t res[4] = {0, 0, 0, 0};
  hdr_t h;
  read_miss(0, RU, 1, 1, l);
  store(0, l, &v1);
  tick();
  h = mk(AT, 3, 0, 4, 0, l);
  h.addr |= 2 << 3;
  h.atom_op = 0;
  msg(3, HOME, h, opnd);
  commit(l, I, 0, 0, 12);
  tick();
  snp_inv(0, 12, l);
  snp_resp_data(0, 12, l, &v1);
  v2.w[2] += 5;
  mem_write(l, &v2, 0);
  tick();
  res[0] = v1.w[2];
  h = mk(ATOMIC_RESULT, 0, 3, 4, 12, l);
  h.addr |= 2 << 3;
  msg(HOME, 3, h, res);
  // The next reader sees the new word
  read_miss_v(4, RS, 1, 13, l, &v2);
}

static void sc_atomic_miss(void) {
  unsigned long long l = lineaddr(10, 9);
  line_t v0 = initial(l);
  line_t v2 = v0;
  uint64_t opnd[4] = {7, 9, 0, 0};
  uint64_t res[4] = {0, 0, 0, 0};
  hdr_t h = mk(AT, 2, 0, 4, 0, l);
  h.atom_op = 1;
  msg(2, HOME, h, opnd);
  v2.w[0] = 7;
  // The memory write leaves before the AtomicResult
  mem_write(l, &v2, 0);
  tick();
  res[0] = v0.w[0];
  msg(HOME, 2, mk(ATOMIC_RESULT, 0, 2, 4, 20, l), res);
  read_miss_v(5, RS, 2, 21, l, &v2);
}

// CreditGrant overtakes its Retry, and a grant goes to the oldest retried request.
static void sc_retry_grant(void) {
  unsigned long long la = lineaddr(11, 10);
  unsigned long long lb = lineaddr(12, 10);
  hdr_t r;
  request(3, RS, 1, la);
  request(3, RU, 2, lb);
  msg(HOME, 3, mk(RETRY, 0, 3, 1, 0, la), NULL);
  // Retry for txn 2 and the grant: the grant arrives first
  flits(0, HOME, 3, mk(RETRY, 0, 3, 2, 0, lb), NULL);
  tick();
  flits(0, HOME, 3, mk(GRANT, 0, 3, 0, 0, 0), NULL);
  tick();
  flits(1, HOME, 3, mk(GRANT, 0, 3, 0, 0, 0), NULL);
  tick();
  // Spent on txn 1, the oldest retried request
  r = mk(RS, 3, 0, 1, 0, la);
  r.credit = 1;
  msg(3, HOME, r, NULL);
  flits(1, HOME, 3, mk(RETRY, 0, 3, 2, 0, lb), NULL);
  tick();
  commit(la, E, 0, 3, 30);
  tick();
  {
    line_t va = initial(la);
    comp_data(3, 1, 30, la, E, &va);
  }
}

static void sc_retry_grant_finish(void) {
  unsigned long long la = lineaddr(11, 10);
  unsigned long long lb = lineaddr(12, 10);
  line_t va = initial(la);
  line_t vb = initial(lb);
  hdr_t r;
  request(3, RS, 1, la);
  request(3, RU, 2, lb);
  msg(HOME, 3, mk(RETRY, 0, 3, 1, 0, la), NULL);
  flits(0, HOME, 3, mk(RETRY, 0, 3, 2, 0, lb), NULL);
  tick();
  flits(0, HOME, 3, mk(GRANT, 0, 3, 0, 0, 0), NULL);
  tick();
  flits(1, HOME, 3, mk(GRANT, 0, 3, 0, 0, 0), NULL);
  tick();
  r = mk(RS, 3, 0, 1, 0, la);
  r.credit = 1;
  msg(3, HOME, r, NULL);
  flits(1, HOME, 3, mk(RETRY, 0, 3, 2, 0, lb), NULL);
  tick();
  commit(la, E, 0, 3, 30);
  tick();
  comp_data(3, 1, 30, la, E, &va);
  comp_ack(3, 1, 30, la);
  msg(HOME, 3, mk(GRANT, 0, 3, 0, 0, 0), NULL);
  r = mk(RU, 3, 0, 2, 0, lb);
  r.credit = 1;
  msg(3, HOME, r, NULL);
  commit(lb, E, 0, 3, 31);
  tick();
  comp_data(3, 2, 31, lb, E, &vb);
  comp_ack(3, 2, 31, lb);
}

// A request retried while a later one on its line commits first.
static void sc_retry_after_later_commit(void) {
  unsigned long long l = lineaddr(13, 10);
  line_t v0 = initial(l);
  hdr_t r;
  request(4, RS, 1, l);
  request(5, RS, 1, l);
  commit(l, E, 0, 5, 40);
  tick();
  comp_data(5, 1, 40, l, E, &v0);
  msg(HOME, 4, mk(RETRY, 0, 4, 1, 0, l), NULL);
  comp_ack(5, 1, 40, l);
  msg(HOME, 4, mk(GRANT, 0, 4, 0, 0, 0), NULL);
  r = mk(RS, 4, 0, 1, 0, l);
  r.credit = 1;
  msg(4, HOME, r, NULL);
  commit(l, S, 0x30, 0, 41);
  tick();
  msg(HOME, 5, fwd_snoop(SNP_FWD_S, 5, 41, l, 4, 1), NULL);
  fwd_data(5, 4, 1, 41, l, S, &v0);
  msg(5, HOME, mk(FWD_ACK, 5, 0, 0, 41, l), NULL);
  comp_ack(4, 1, 41, l);
}

// A miss into a full set recalls a victim whose owner is dirty.
static void sc_victim_recall_full(void) {
  line_t vd = pattern(14);
  unsigned long long lines[13];
  line_t v12;
  for (int i = 0; i < 13; i++) lines[i] = lineaddr(100 + (unsigned)i, 11);
  v12 = initial(lines[12]);
  for (int i = 0; i < 12; i++) read_miss(i, RS, 1, i, lines[i]);
  store(0, lines[0], &vd);
  tick();
  request(12, RU, 1, lines[12]);
  commit(lines[12], E, 0, 12, 20);
  errs += hkm_victim(cyc, (long long)lines[0], 21);
  tick();
  snp_inv(0, 21, lines[0]);
  comp_data(12, 1, 20, lines[12], E, &v12);
  snp_resp_data(0, 21, lines[0], &vd);
  comp_ack(12, 1, 20, lines[12]);
  mem_write(lines[0], &vd, 0);
  tick();
  // A later reader of the victim line gets the recalled data, recalling another
  request(1, RU, 2, lines[0]);
  commit(lines[0], E, 0, 1, 22);
  errs += hkm_victim(cyc, (long long)lines[1], 23);
  tick();
  snp_inv(1, 23, lines[1]);
  snp_resp(1, 23, lines[1]);
  comp_data(1, 2, 22, lines[0], E, &vd);
  comp_ack(1, 2, 22, lines[0]);
}

static void bad_victim_unanswered(void) {
  line_t vd = pattern(15);
  unsigned long long lines[13];
  line_t v12;
  for (int i = 0; i < 13; i++) lines[i] = lineaddr(300 + (unsigned)i, 12);
  v12 = initial(lines[12]);
  for (int i = 0; i < 12; i++) read_miss(i, RS, 1, i, lines[i]);
  store(0, lines[0], &vd);
  tick();
  request(12, RU, 1, lines[12]);
  commit(lines[12], E, 0, 12, 20);
  errs += hkm_victim(cyc, (long long)lines[0], 21);
  tick();
  snp_inv(0, 21, lines[0]);
  comp_data(12, 1, 20, lines[12], E, &v12);
  comp_ack(12, 1, 20, lines[12]);
}

static void sc_owner_error(void) {
  unsigned long long l = lineaddr(14, 12);
  hdr_t h;
  read_miss(0, RU, 1, 1, l);
  request(0, RS, 2, l);
  h = mk(COMP, 0, 0, 2, 3, l);
  h.err = 1;
  msg(HOME, 0, h, NULL);
}

static void sc_bad_opcode(void) {
  unsigned long long l = lineaddr(15, 12);
  hdr_t h;
  msg(1, HOME, mk(0x1f, 1, 0, 9, 0, l), NULL);
  h = mk(COMP, 0, 1, 9, 0, l);
  h.err = 1;
  msg(HOME, 1, h, NULL);
}

static void sc_fenced_miss(void) {
  unsigned long long l = lineaddr(16, 13);
  unsigned long long other = lineaddr(17, 13);
  line_t v = initial(l);
  line_t vo = pattern(16);
  hdr_t h;
  // The owner of the other line keeps its M copy when its entry is lost.
  read_miss(2, RU, 1, 1, other);
  store(2, other, &vo);
  errs += hkm_fence(cyc, (long long)other);
  tick();
  request(1, RS, 2, l);
  h = mk(COMP_DATA, 0, 1, 2, 4, l);
  h.state = I;
  h.poison = 1;
  msg(HOME, 1, h, v.w);
  comp_ack(1, 2, 4, l);
  // The owner's WriteBack is written to memory although nothing records it
  request(2, WB, 3, other);
  home_comp(2, COMP_DBID, 3, 5, other);
  write_data(2, 3, 5, other, M, &vo);
  mem_write(other, &vo, 0);
  tick();
}

// Zero-delay network with events reported in an unhelpful order within one cycle.
static void sc_same_cycle(void) {
  unsigned long long l = lineaddr(18, 14);
  line_t v0 = initial(l);
  hdr_t cd = mk(COMP_DATA, 0, 6, 1, 50, l);
  hdr_t ack = mk(COMP_ACK, 6, 0, 1, 50, l);
  cd.state = E;
  flits(1, 6, HOME, mk(RS, 6, 0, 1, 0, l), NULL);
  flits(0, 6, HOME, mk(RS, 6, 0, 1, 0, l), NULL);
  tick();
  // CompAck accepted, CompAck sent, data delivered and sent: all one cycle
  flits(1, 6, HOME, ack, NULL);
  flits(0, 6, HOME, ack, NULL);
  flits(1, HOME, 6, cd, v0.w);
  flits(0, HOME, 6, cd, v0.w);
  commit(l, E, 0, 6, 50);
  tick();
  // Store right after the data arrives in the same cycle as a snoop answer
  request(7, RU, 1, l);
  {
    line_t v1 = pattern(18);
    hdr_t fd = mk(FWD_DATA, 6, 7, 1, 51, l);
    hdr_t fa = mk(FWD_ACK, 6, 0, 0, 51, l);
    hdr_t snp = fwd_snoop(SNP_FWD_U, 6, 51, l, 7, 1);
    fd.state = M;
    flits(0, 6, 7, fd, v1.w);
    flits(1, HOME, 6, snp, NULL);
    flits(0, HOME, 6, snp, NULL);
    flits(0, 6, HOME, fa, NULL);
    commit(l, E, 0, 7, 51);
    store(6, l, &v1);
    tick();
    flits(1, 6, 7, fd, v1.w);
    flits(1, 6, HOME, fa, NULL);
    tick();
    comp_ack(7, 1, 51, l);
  }
}

static void sc_read_error_poison(void) {
  unsigned long long l = lineaddr(19, 15);
  line_t v0 = initial(l);
  line_t junk = pattern(99);
  hdr_t h;
  request(8, RS, 1, l);
  commit(l, E, 0, 8, 60);
  mem_read(l, &junk, 1);
  tick();
  h = mk(COMP_DATA, 0, 8, 1, 60, l);
  h.state = E;
  h.poison = 1;
  msg(HOME, 8, h, junk.w);
  comp_ack(8, 1, 60, l);
  // The poisoned copy is written back with its poison and stays poisoned.
  request(8, WB, 2, l);
  commit(l, I, 0, 0, 61);
  tick();
  home_comp(8, COMP_DBID, 2, 61, l);
  h = mk(WRITE_DATA, 8, 0, 2, 61, l);
  h.state = E;
  h.poison = 1;
  msg(8, HOME, h, junk.w);
  (void)v0;
}

static void sc_poison_kept_in_memory(void) {
  unsigned long long l = lineaddr(20, 15);
  line_t junk = pattern(98);
  line_t st = pattern(97);
  hdr_t h;
  request(8, RU, 1, l);
  commit(l, E, 0, 8, 60);
  mem_read(l, &junk, 1);
  tick();
  h = mk(COMP_DATA, 0, 8, 1, 60, l);
  h.state = E;
  h.poison = 1;
  msg(HOME, 8, h, junk.w);
  comp_ack(8, 1, 60, l);
  store(8, l, &st);
  tick();
  request(8, WB, 2, l);
  commit(l, I, 0, 0, 61);
  tick();
  home_comp(8, COMP_DBID, 2, 61, l);
  h = mk(WRITE_DATA, 8, 0, 2, 61, l);
  h.state = M;
  h.poison = 1;
  msg(8, HOME, h, st.w);
  mem_write(l, &st, 1);
  tick();
  request(9, RS, 1, l);
  commit(l, E, 0, 9, 62);
  tick();
  h = mk(COMP_DATA, 0, 9, 1, 62, l);
  h.state = E;
  h.poison = 1;
  msg(HOME, 9, h, st.w);
  comp_ack(9, 1, 62, l);
}

// ---- Illegal sequences ---------------------------------------------------------------------

static void bad_commit_entry(void) {
  unsigned long long l = lineaddr(30, 20);
  line_t v = initial(l);
  request(0, RS, 1, l);
  commit(l, S, 0x1, 0, 5);
  tick();
  comp_data(0, 1, 5, l, S, &v);
  comp_ack(0, 1, 5, l);
}

static void bad_stale_data(void) {
  unsigned long long l = lineaddr(31, 20);
  line_t v1 = pattern(31);
  read_miss(0, RU, 1, 1, l);
  store(0, l, &v1);
  tick();
  request(0, WB, 2, l);
  commit(l, I, 0, 0, 2);
  tick();
  home_comp(0, COMP_DBID, 2, 2, l);
  write_data(0, 2, 2, l, M, &v1);
  mem_write(l, &v1, 0);
  tick();
  // The reader gets the old memory value
  {
    line_t v0 = initial(l);
    request(1, RS, 1, l);
    commit(l, E, 0, 1, 3);
    tick();
    comp_data(1, 1, 3, l, E, &v0);
    comp_ack(1, 1, 3, l);
  }
}

static void bad_data_before_acks(void) {
  unsigned long long l = lineaddr(32, 20);
  line_t v0 = initial(l);
  read_miss(0, RS, 1, 1, l);
  request(1, RS, 1, l);
  commit(l, S, 0x3, 0, 2);
  tick();
  msg(HOME, 0, fwd_snoop(SNP_FWD_S, 0, 2, l, 1, 1), NULL);
  fwd_data(0, 1, 1, 2, l, S, &v0);
  msg(0, HOME, mk(FWD_ACK, 0, 0, 0, 2, l), NULL);
  comp_ack(1, 1, 2, l);
  request(2, RU, 1, l);
  commit(l, E, 0, 2, 3);
  tick();
  snp_inv(0, 3, l);
  snp_inv(1, 3, l);
  snp_resp(0, 3, l);
  comp_data(2, 1, 3, l, E, &v0);
  snp_resp(1, 3, l);
  comp_ack(2, 1, 3, l);
}

static void bad_second_owner(void) {
  unsigned long long l = lineaddr(33, 20);
  line_t v0 = initial(l);
  read_miss(0, RS, 1, 1, l);
  request(1, RS, 1, l);
  commit(l, S, 0x3, 0, 2);
  tick();
  // The home skips the forward and serves memory data as E
  comp_data(1, 1, 2, l, E, &v0);
  comp_ack(1, 1, 2, l);
}

static void bad_missing_poison(void) {
  unsigned long long l = lineaddr(34, 21);
  line_t junk = pattern(34);
  hdr_t h;
  request(8, RU, 1, l);
  commit(l, E, 0, 8, 60);
  mem_read(l, &junk, 1);
  tick();
  h = mk(COMP_DATA, 0, 8, 1, 60, l);
  h.state = E;
  h.poison = 1;
  msg(HOME, 8, h, junk.w);
  comp_ack(8, 1, 60, l);
  store(8, l, &junk);
  tick();
  request(8, WB, 2, l);
  commit(l, I, 0, 0, 61);
  tick();
  home_comp(8, COMP_DBID, 2, 61, l);
  h = mk(WRITE_DATA, 8, 0, 2, 61, l);
  h.state = M;
  h.poison = 1;
  msg(8, HOME, h, junk.w);
  mem_write(l, &junk, 1);
  tick();
  // Memory holds a poisoned line but CompData drops the poison
  request(9, RS, 1, l);
  commit(l, E, 0, 9, 62);
  tick();
  comp_data(9, 1, 62, l, E, &junk);
  comp_ack(9, 1, 62, l);
}

static void bad_grant_order(void) {
  unsigned long long la = lineaddr(35, 22);
  unsigned long long lb = lineaddr(36, 22);
  request(3, RS, 1, la);
  request(4, RS, 1, lb);
  msg(HOME, 3, mk(RETRY, 0, 3, 1, 0, la), NULL);
  msg(HOME, 4, mk(RETRY, 0, 4, 1, 0, lb), NULL);
  msg(HOME, 4, mk(GRANT, 0, 4, 0, 0, 0), NULL);
}

static void bad_retry_credited(void) {
  unsigned long long l = lineaddr(37, 22);
  hdr_t r;
  request(3, RS, 1, l);
  msg(HOME, 3, mk(RETRY, 0, 3, 1, 0, l), NULL);
  msg(HOME, 3, mk(GRANT, 0, 3, 0, 0, 0), NULL);
  r = mk(RS, 3, 0, 1, 0, l);
  r.credit = 1;
  msg(3, HOME, r, NULL);
  msg(HOME, 3, mk(RETRY, 0, 3, 1, 0, l), NULL);
}

static void bad_in_flight_at_end(void) {
  unsigned long long l = lineaddr(38, 22);
  flits(0, 0, HOME, mk(RS, 0, 0, 1, 0, l), NULL);
  tick();
}

static void bad_memory_write(void) {
  unsigned long long l = lineaddr(39, 23);
  line_t v1 = pattern(39);
  line_t v2 = pattern(40);
  read_miss(0, RU, 1, 1, l);
  store(0, l, &v1);
  tick();
  request(0, WB, 2, l);
  commit(l, I, 0, 0, 2);
  tick();
  home_comp(0, COMP_DBID, 2, 2, l);
  write_data(0, 2, 2, l, M, &v1);
  mem_write(l, &v2, 0);
  tick();
}

static void bad_snoop_target(void) {
  unsigned long long l = lineaddr(40, 23);
  line_t v0 = initial(l);
  read_miss(0, RS, 1, 1, l);
  request(1, RS, 1, l);
  commit(l, S, 0x3, 0, 2);
  tick();
  msg(HOME, 2, fwd_snoop(SNP_FWD_S, 2, 2, l, 1, 1), NULL);
  (void)v0;
}

static void bad_commit_while_busy(void) {
  unsigned long long l = lineaddr(41, 23);
  line_t v0 = initial(l);
  request(0, RS, 1, l);
  request(1, RS, 1, l);
  commit(l, E, 0, 0, 5);
  tick();
  comp_data(0, 1, 5, l, E, &v0);
  // Agent 1 looks up before agent 0's CompAck is in
  commit(l, S, 0x3, 0, 6);
  tick();
  comp_ack(0, 1, 5, l);
}

static void bad_atomic_result(void) {
  unsigned long long l = lineaddr(42, 23);
  uint64_t opnd[4] = {1, 0, 0, 0};
  uint64_t res[4] = {12345, 0, 0, 0};
  line_t v2 = initial(l);
  hdr_t h = mk(AT, 2, 0, 4, 0, l);
  msg(2, HOME, h, opnd);
  v2.w[0] += 1;
  mem_write(l, &v2, 0);
  tick();
  msg(HOME, 2, mk(ATOMIC_RESULT, 0, 2, 4, 20, l), res);
}

static void bad_forward_data(void) {
  unsigned long long l = lineaddr(43, 24);
  line_t v1 = pattern(43);
  line_t v0 = initial(l);
  read_miss(0, RU, 1, 1, l);
  store(0, l, &v1);
  tick();
  request(1, RU, 1, l);
  commit(l, E, 0, 1, 7);
  tick();
  msg(HOME, 0, fwd_snoop(SNP_FWD_U, 0, 7, l, 1, 1), NULL);
  fwd_data(0, 1, 1, 7, l, M, &v0);
  msg(0, HOME, mk(FWD_ACK, 0, 0, 0, 7, l), NULL);
  comp_ack(1, 1, 7, l);
}

static void bad_phantom_delivery(void) {
  unsigned long long l = lineaddr(44, 24);
  flits(1, HOME, 0, mk(SNP_INV, 0, 0, 0, 3, l), NULL);
  tick();
}

static void bad_cleanunique_comp_without_copy(void) {
  unsigned long long l = lineaddr(45, 24);
  line_t v0 = initial(l);
  read_miss(0, RS, 1, 1, l);
  request(1, RS, 1, l);
  commit(l, S, 0x3, 0, 2);
  tick();
  msg(HOME, 0, fwd_snoop(SNP_FWD_S, 0, 2, l, 1, 1), NULL);
  fwd_data(0, 1, 1, 2, l, S, &v0);
  msg(0, HOME, mk(FWD_ACK, 0, 0, 0, 2, l), NULL);
  comp_ack(1, 1, 2, l);
  flits(0, 1, HOME, mk(CU, 1, 0, 2, 0, l), NULL);
  request(0, RU, 2, l);
  flits(1, 1, HOME, mk(CU, 1, 0, 2, 0, l), NULL);
  tick();
  commit(l, E, 0, 0, 3);
  tick();
  snp_inv(1, 3, l);
  snp_resp(1, 3, l);
  comp_data(0, 2, 3, l, E, &v0);
  comp_ack(0, 2, 3, l);
  // Served as a hit: Comp without data to an agent that lost its copy
  commit(l, E, 0, 1, 4);
  tick();
  home_comp(1, COMP, 2, 4, l);
}

static void bad_missing_victim(void) {
  unsigned long long lines[13];
  for (int i = 0; i < 13; i++) lines[i] = lineaddr(200 + (unsigned)i, 25);
  for (int i = 0; i < 13; i++) read_miss(i, RS, 1, i, lines[i]);
}

static void bad_agent_store_in_s(void) {
  unsigned long long l = lineaddr(46, 25);
  line_t v0 = initial(l);
  line_t v1 = pattern(46);
  read_miss(0, RS, 1, 1, l);
  share_clean(0, 1, 1, 2, l, &v0);
  store(1, l, &v1);
  tick();
}

static void sc_evict_holders(void) {
  unsigned long long l = lineaddr(21, 16);
  line_t v0 = initial(l);
  read_miss(0, RS, 1, 1, l);
  share_clean(0, 1, 1, 2, l, &v0);
  request(0, EV, 2, l);
  commit(l, S, 0x2, 0, 3);
  tick();
  home_comp(0, COMP, 2, 3, l);
  request(1, EV, 2, l);
  commit(l, I, 0, 0, 3);
  tick();
  home_comp(1, COMP, 2, 3, l);
  // Clean E owner drops with Evict
  read_miss(2, RU, 1, 4, l);
  request(2, EV, 2, l);
  commit(l, I, 0, 0, 4);
  tick();
  home_comp(2, COMP, 2, 4, l);
}

static void sc_atomic_ops(void) {
  unsigned long long l = lineaddr(22, 16);
  line_t v = initial(l);
  static const struct {
    unsigned op;
    uint64_t a;
    uint64_t b;
  } ops[] = {
    {2, 0, 77},                           // CAS that fails
    {1, UINT64_C(0x8000000000000001), 0}, // swap to a negative number
    {3, 5, 0},                            // signed min keeps the negative
    {4, 5, 0},                            // signed max takes 5
    {2, 5, 99},                           // CAS that succeeds
    {5, 3, 0},                            // unsigned min
    {6, UINT64_C(0xffffffffffffff00), 0}  // unsigned max
  };
  for (unsigned i = 0; i < sizeof ops / sizeof ops[0]; i++) {
    uint64_t opnd[4] = {ops[i].a, ops[i].b, 0, 0};
    uint64_t res[4] = {0, 0, 0, 0};
    uint64_t old = v.w[1];
    uint64_t nw = old;
    hdr_t h = mk(AT, 4, 0, 10 + i, 0, l);
    h.addr |= 1 << 3;
    h.atom_op = ops[i].op;
    switch (ops[i].op) {
      case 1: nw = ops[i].a; break;
      case 2: nw = old == ops[i].a ? ops[i].b : old; break;
      case 3: nw = (int64_t)ops[i].a < (int64_t)old ? ops[i].a : old; break;
      case 4: nw = (int64_t)ops[i].a > (int64_t)old ? ops[i].a : old; break;
      case 5: nw = ops[i].a < old ? ops[i].a : old; break;
      case 6: nw = ops[i].a > old ? ops[i].a : old; break;
      default: break;
    }
    msg(4, HOME, h, opnd);
    res[0] = old;
    h = mk(ATOMIC_RESULT, 0, 4, 10 + i, 7, l);
    h.addr |= 1 << 3;
    msg(HOME, 4, h, res);
    v.w[1] = nw;
    mem_write(l, &v, 0);
    tick();
  }
  read_miss_v(3, RS, 1, 8, l, &v);
}

static void sc_atomic_poisoned(void) {
  unsigned long long l = lineaddr(23, 16);
  line_t junk = pattern(23);
  uint64_t opnd[4] = {1, 0, 0, 0};
  uint64_t res[4] = {12345, 0, 0, 0};
  hdr_t h = mk(AT, 4, 0, 1, 0, l);
  msg(4, HOME, h, opnd);
  mem_read(l, &junk, 1);
  tick();
  h = mk(ATOMIC_RESULT, 0, 4, 1, 7, l);
  h.poison = 1;
  msg(HOME, 4, h, res);
  mem_write(l, &junk, 1);
  tick();
  // The line stays poisoned in memory
  request(5, RS, 1, l);
  commit(l, E, 0, 5, 8);
  tick();
  h = mk(COMP_DATA, 0, 5, 1, 8, l);
  h.state = E;
  h.poison = 1;
  msg(HOME, 5, h, junk.w);
  comp_ack(5, 1, 8, l);
}

static void sc_wrong_slice(void) {
  unsigned long long l = lineaddr(24, 16) ^ 1;
  hdr_t h;
  request(6, RU, 3, l);
  h = mk(COMP, 0, 6, 3, 0, l);
  h.err = 1;
  msg(HOME, 6, h, NULL);
}

// A miss claims a busy way: the recall runs as soon as the victim line's
// active transaction is released, ahead of the request waiting on that line.
static void sc_claim_recall(void) {
  unsigned long long lines[13];
  line_t v12;
  line_t v0;
  for (int i = 0; i < 13; i++) lines[i] = lineaddr(400 + (unsigned)i, 17);
  v12 = initial(lines[12]);
  v0 = initial(lines[0]);
  for (int i = 0; i < 12; i++) read_miss(i, RS, 1, i, lines[i]);
  request(13, RS, 1, lines[0]);
  commit(lines[0], S, (1u << 0) | (1u << 13), 0, 20);
  tick();
  msg(HOME, 0, fwd_snoop(SNP_FWD_S, 0, 20, lines[0], 13, 1), NULL);
  request(12, RU, 1, lines[12]);
  request(14, RU, 1, lines[0]);
  fwd_data(0, 13, 1, 20, lines[0], S, &v0);
  msg(0, HOME, mk(FWD_ACK, 0, 0, 0, 20, lines[0]), NULL);
  comp_ack(13, 1, 20, lines[0]);
  // Recall of lines[0] with the install of lines[12]; agent 14 still waits
  commit(lines[12], E, 0, 12, 21);
  errs += hkm_victim(cyc, (long long)lines[0], 22);
  tick();
  snp_inv(0, 22, lines[0]);
  snp_inv(13, 22, lines[0]);
  snp_resp(0, 22, lines[0]);
  snp_resp(13, 22, lines[0]);
  comp_data(12, 1, 21, lines[12], E, &v12);
  comp_ack(12, 1, 21, lines[12]);
  // The waiting ReadUnique misses and needs a victim in turn
  commit(lines[0], E, 0, 14, 23);
  errs += hkm_victim(cyc, (long long)lines[1], 24);
  tick();
  snp_inv(1, 24, lines[1]);
  snp_resp(1, 24, lines[1]);
  comp_data(14, 1, 23, lines[0], E, &v0);
  comp_ack(14, 1, 23, lines[0]);
}

// Announced strays while a tracker is busy on another line: the home drops
// them and the transaction goes on.
static void sc_stray_dropped(void) {
  unsigned long long l = lineaddr(26, 18);
  unsigned long long other = lineaddr(27, 18);
  line_t v0 = initial(l);
  line_t junk = pattern(26);
  request(0, RS, 1, l);
  commit(l, E, 0, 0, 4);
  tick();
  mem_read(l, &v0, 0);
  tick();
  comp_data(0, 1, 4, l, E, &v0);
  errs += hkm_expect_agent_fault(cyc, 2);
  errs += hkm_expect_agent_fault(cyc, 3);
  flits(0, 2, HOME, mk(COMP_ACK, 2, 0, 9, 63, other), NULL);
  flits(0, 3, HOME, mk(SNP_RESP_DATA, 3, 0, 0, 4, l), junk.w);
  tick();
  flits(1, 2, HOME, mk(COMP_ACK, 2, 0, 9, 63, other), NULL);
  flits(1, 3, HOME, mk(SNP_RESP_DATA, 3, 0, 0, 4, l), junk.w);
  tick();
  comp_ack(0, 1, 4, l);
}

// A stray that was not announced is an agent error.
static void bad_stray_unannounced(void) {
  unsigned long long l = lineaddr(28, 18);
  msg(2, HOME, mk(COMP_ACK, 2, 0, 9, 63, l), NULL);
}

// An announced stray that a live tracker expects is no stray: here a FwdAck
// sent before the forward reached the owner.
static void bad_stray_expected(void) {
  unsigned long long l = lineaddr(29, 18);
  hdr_t fwd = fwd_snoop(SNP_FWD_U, 1, 5, l, 2, 1);
  read_miss(1, RS, 1, 4, l);
  request(2, RU, 1, l);
  commit(l, E, 0, 2, 5);
  tick();
  flits(0, HOME, 1, fwd, NULL);
  errs += hkm_expect_agent_fault(cyc, 1);
  flits(0, 1, HOME, mk(FWD_ACK, 1, 0, 0, 5, l), NULL);
  tick();
  flits(1, 1, HOME, mk(FWD_ACK, 1, 0, 0, 5, l), NULL);
  tick();
}

// The home may not act on a dropped stray.
static void bad_stray_answered(void) {
  unsigned long long l = lineaddr(30, 18);
  hdr_t h;
  errs += hkm_expect_agent_fault(cyc, 2);
  msg(2, HOME, mk(COMP_ACK, 2, 0, 9, 63, l), NULL);
  h = mk(COMP, 0, 2, 9, 63, l);
  h.err = 1;
  msg(HOME, 2, h, NULL);
}

// An announced stray must be sent in its cycle.
static void bad_stray_missing(void) {
  errs += hkm_expect_agent_fault(cyc, 5);
  tick();
  tick();
}

// Unchanged entries written again count once.
static void sc_duplicate_commit(void) {
  unsigned long long l = lineaddr(25, 17);
  line_t v0 = initial(l);
  read_miss(0, RS, 1, 1, l);
  commit(l, E, 0, 0, 1);
  tick();
  request(0, EV, 2, l);
  commit(l, I, 0, 0, 2);
  tick();
  commit(l, I, 0, 0, 2);
  tick();
  home_comp(0, COMP, 2, 2, l);
  read_miss_v(1, RS, 1, 3, l, &v0);
}

// Two poisoned WriteBacks of one value, the older replaced by the younger in
// the write buffer: memory sees one write.
static void sc_poisoned_writes_merged(void) {
  unsigned long long l = lineaddr(21, 15);
  line_t junk = pattern(96);
  line_t st = pattern(95);
  hdr_t h;
  request(8, RU, 1, l);
  commit(l, E, 0, 8, 60);
  mem_read(l, &junk, 1);
  tick();
  h = mk(COMP_DATA, 0, 8, 1, 60, l);
  h.state = E;
  h.poison = 1;
  msg(HOME, 8, h, junk.w);
  comp_ack(8, 1, 60, l);
  store(8, l, &st);
  tick();
  for (int a = 8; a <= 9; a++) {
    request(a, WB, 2, l);
    commit(l, I, 0, 0, 61);
    tick();
    home_comp(a, COMP_DBID, 2, 61, l);
    h = mk(WRITE_DATA, (unsigned)a, 0, 2, 61, l);
    h.state = M;
    h.poison = 1;
    msg(a, HOME, h, st.w);
    if (a == 9) break;
    request(9, RU, 1, l);
    commit(l, E, 0, 9, 62);
    tick();
    h = mk(COMP_DATA, 0, 9, 1, 62, l);
    h.state = E;
    h.poison = 1;
    msg(HOME, 9, h, st.w);
    comp_ack(9, 1, 62, l);
    store(9, l, &st);
    tick();
  }
  mem_write(l, &st, 1);
  tick();
}

// The same writes, but the younger is queued after the memory write was seen,
// so it cannot have replaced the older one and is lost.
static void bad_poisoned_write_lost(void) {
  unsigned long long l = lineaddr(22, 15);
  line_t junk = pattern(94);
  line_t st = pattern(93);
  hdr_t h;
  request(8, RU, 1, l);
  commit(l, E, 0, 8, 60);
  mem_read(l, &junk, 1);
  tick();
  h = mk(COMP_DATA, 0, 8, 1, 60, l);
  h.state = E;
  h.poison = 1;
  msg(HOME, 8, h, junk.w);
  comp_ack(8, 1, 60, l);
  store(8, l, &st);
  tick();
  for (int a = 8; a <= 9; a++) {
    request(a, WB, 2, l);
    commit(l, I, 0, 0, 61);
    tick();
    home_comp(a, COMP_DBID, 2, 61, l);
    h = mk(WRITE_DATA, (unsigned)a, 0, 2, 61, l);
    h.state = M;
    h.poison = 1;
    msg(a, HOME, h, st.w);
    if (a == 9) break;
    mem_write(l, &st, 1);
    tick();
    request(9, RU, 1, l);
    commit(l, E, 0, 9, 62);
    tick();
    h = mk(COMP_DATA, 0, 9, 1, 62, l);
    h.state = E;
    h.poison = 1;
    msg(HOME, 9, h, st.w);
    comp_ack(9, 1, 62, l);
    store(9, l, &st);
    tick();
  }
}

static void sc_lp64_coarse(void) {
  unsigned long long l = lineaddr(26, 18);
  line_t v0 = initial(l);
  uint64_t sh = 0;
  int readers[6] = {0, 9, 17, 33, 41, 50};
  read_miss(0, RS, 1, 1, l);
  share_clean(0, 9, 1, 2, l, &v0);
  sh = (1ull << 0) | (1ull << 9);
  for (int i = 2; i < 6; i++) {
    int a = readers[i];
    sh |= 1ull << a;
    if (i >= 4) sh = 0;
    if (i >= 4) {
      for (int j = 0; j <= i; j++) sh |= 0xffull << (readers[j] / 8 * 8);
    }
    read_shared_hit(a, 1, 3 + i, l, sh, &v0);
  }
  // Evict cannot clear a coarse group, and ReadUnique invalidates whole groups
  request(9, EV, 2, l);
  home_comp(9, COMP, 2, 9, l);
  request(60, RU, 1, l);
  commit(l, E, 0, 60, 10);
  tick();
  for (int a = 0; a < 64; a++) {
    if (((sh >> a) & 1u) && a != 60) snp_inv(a, 10, l);
  }
  for (int a = 0; a < 64; a++) {
    if (((sh >> a) & 1u) && a != 60) snp_resp(a, 10, l);
  }
  comp_data(60, 1, 10, l, E, &v0);
  comp_ack(60, 1, 10, l);
}

// Every group set, then an Atomic: all 64 agents are snooped, the requester
// included, and the result may not leave before the last ack.
static void bad_coarse_atomic_early(void) {
  unsigned long long l = lineaddr(27, 18);
  line_t v0 = initial(l);
  uint64_t sh = (1ull << 0) | (1ull << 8);
  uint64_t opnd[4] = {1, 0, 0, 0};
  uint64_t res[4] = {0, 0, 0, 0};
  read_miss(0, RS, 1, 1, l);
  share_clean(0, 8, 1, 2, l, &v0);
  for (int g = 2; g < 8; g++) {
    sh |= 1ull << (8 * g);
    if (g >= 4) {
      sh = 0;
      for (int j = 0; j <= g; j++) sh |= 0xffull << (8 * j);
    }
    read_shared_hit(8 * g, 1, 3 + g, l, sh, &v0);
  }
  msg(3, HOME, mk(AT, 3, 0, 4, 0, l), opnd);
  commit(l, I, 0, 0, 12);
  tick();
  for (int a = 0; a < 64; a++) snp_inv(a, 12, l);
  for (int a = 0; a < 63; a++) snp_resp(a, 12, l);
  res[0] = v0.w[0];
  msg(HOME, 3, mk(ATOMIC_RESULT, 0, 3, 4, 12, l), res);
}

static void bad_second_request_on_line(void) {
  unsigned long long l = lineaddr(50, 26);
  request(0, RS, 1, l);
  request(0, RU, 2, l);
}

static void bad_fresh_credit(void) {
  unsigned long long l = lineaddr(51, 26);
  hdr_t r = mk(RS, 0, 0, 1, 0, l);
  r.credit = 1;
  msg(0, HOME, r, NULL);
}

static void bad_evict_dirty(void) {
  unsigned long long l = lineaddr(52, 26);
  line_t v1 = pattern(52);
  read_miss(0, RU, 1, 1, l);
  store(0, l, &v1);
  tick();
  request(0, EV, 2, l);
}

static void bad_tid_reuse(void) {
  unsigned long long la = lineaddr(53, 26);
  unsigned long long lb = lineaddr(54, 26);
  request(0, RS, 1, la);
  request(1, RS, 1, lb);
  commit(la, E, 0, 0, 9);
  tick();
  commit(lb, E, 0, 1, 9);
  tick();
}

static void bad_forward_txn(void) {
  unsigned long long l = lineaddr(55, 26);
  read_miss(0, RU, 1, 1, l);
  request(1, RS, 4, l);
  commit(l, S, 0x3, 0, 2);
  tick();
  msg(HOME, 0, fwd_snoop(SNP_FWD_S, 0, 2, l, 1, 5), NULL);
}

static void bad_readunique_state_s(void) {
  unsigned long long l = lineaddr(56, 26);
  line_t v0 = initial(l);
  request(0, RU, 1, l);
  commit(l, E, 0, 0, 2);
  tick();
  comp_data(0, 1, 2, l, S, &v0);
  comp_ack(0, 1, 2, l);
}

static void bad_too_many_requests(void) {
  for (unsigned i = 0; i < 9; i++) request(0, RS, i, lineaddr(60 + i, 27));
}

static void bad_victim_busy_line(void) {
  unsigned long long lines[13];
  line_t v0;
  for (int i = 0; i < 13; i++) lines[i] = lineaddr(500 + (unsigned)i, 28);
  v0 = initial(lines[0]);
  for (int i = 0; i < 12; i++) read_miss(i, RS, 1, i, lines[i]);
  request(13, RS, 1, lines[0]);
  commit(lines[0], S, (1u << 0) | (1u << 13), 0, 20);
  tick();
  request(12, RU, 1, lines[12]);
  // Recall while the forward on lines[0] is still open
  commit(lines[12], E, 0, 12, 21);
  errs += hkm_victim(cyc, (long long)lines[0], 22);
  tick();
  (void)v0;
}

static void bad_fenced_without_notice(void) {
  unsigned long long l = lineaddr(57, 27);
  line_t v = initial(l);
  hdr_t h;
  request(1, RS, 2, l);
  h = mk(COMP_DATA, 0, 1, 2, 4, l);
  h.state = I;
  h.poison = 1;
  msg(HOME, 1, h, v.w);
  comp_ack(1, 2, 4, l);
}

// The install pass of a claim shows the recall tracker on both lines.
static void sc_install_shared_tid(void) {
  unsigned long long lines[13];
  line_t v12;
  for (int i = 0; i < 13; i++) lines[i] = lineaddr(600 + (unsigned)i, 19);
  v12 = initial(lines[12]);
  for (int i = 0; i < 12; i++) read_miss(i, RS, 1, i, lines[i]);
  request(12, RU, 1, lines[12]);
  commit(lines[12], E, 0, 12, 57);
  errs += hkm_victim(cyc, (long long)lines[0], 57);
  tick();
  snp_inv(0, 57, lines[0]);
  snp_resp(0, 57, lines[0]);
  comp_data(12, 1, 20, lines[12], E, &v12);
  comp_ack(12, 1, 20, lines[12]);
}

// A txn reused at once: the new request overtakes the old CompAck.
static void sc_txn_reuse(void) {
  unsigned long long la = lineaddr(27, 19);
  unsigned long long lb = lineaddr(28, 19);
  line_t va = initial(la);
  line_t vb = initial(lb);
  request(0, RS, 1, la);
  commit(la, E, 0, 0, 3);
  tick();
  comp_data(0, 1, 3, la, E, &va);
  flits(0, 0, HOME, mk(COMP_ACK, 0, 0, 1, 3, la), NULL);
  tick();
  request(0, RU, 1, lb);
  flits(1, 0, HOME, mk(COMP_ACK, 0, 0, 1, 3, la), NULL);
  tick();
  commit(lb, E, 0, 0, 4);
  tick();
  comp_data(0, 1, 4, lb, E, &vb);
  comp_ack(0, 1, 4, lb);
}

// ---- Random legal traffic ------------------------------------------------------------------
// A small home and agents that keep the protocol, behind a network that delays
// every beat at random. The model must find nothing; with a fault injected
// into the home it must find something.

#define RA     6
#define RL     16
#define RGEN   8
#define RREC   4
#define RMSG   4096
#define RTX    64

typedef struct {
  int      used;
  int      src;
  int      dst;
  hdr_t    h;
  uint64_t data[8];
  int      nb;
  int      due[2];
  unsigned dmask;
  int      left;
} rmsg_t;

typedef struct {
  int      used;
  int      recall;
  int      agent;
  int      op;
  int      txn;
  int      line;
  int      credit;
  unsigned atom_op;
  uint64_t opnd[2];
  int      word;
  int      tid;
  int      looked;
  int      accepted;
  uint64_t snp_todo;
  uint64_t ack_wait;
  int      snp_op;
  int      fwd_owner;
  int      resp_op;
  int      resp_state;
  int      resp_err;
  int      resp_after_acks;
  int      resp_queued;
  int      compack_wait;
  int      wdata_wait;
  int      wb_owner;
  int      out_left;
  int      dirty;
  uint64_t dval[8];
} rtx_t;

typedef struct {
  int      st;
  uint64_t sh;
  int      owner;
  uint64_t mem[8];
  int      busy;
  int      q[64];
  int      qn;
} rline_t;

typedef struct {
  int      st;
  int      ret;
  uint64_t val[8];
  int      txn;
  int      op;
  int      status;
  unsigned atom_op;
  unsigned word;
  uint64_t opnd[4];
} rcopy_t;

typedef struct {
  rcopy_t  c[RL];
  int      outstanding;
  int      unspent;
  int      retried[16];
  int      n_retried;
  int      line_of[256];
} ragent_t;

typedef struct {
  int      due;
  int      src;
  int      dst;
  hdr_t    h;
  uint64_t data[8];
  int      tx;
} rout_t;

static struct {
  unsigned long long addr[RL];
  rline_t  line[RL];
  ragent_t ag[RA];
  rmsg_t   net[RMSG];
  rtx_t    tx[RTX];
  rout_t   home_out[512];
  int      home_out_n;
  rout_t   agent_out[512];
  int      agent_out_n;
  int      gen_used;
  int      gen_free[RGEN];
  int      n_gen_free;
  int      rec_free[RREC];
  int      n_rec_free;
  int      gq[256];
  int      gq_n;
  struct {
    int      due;
    int      line;
    uint64_t v[8];
  } mw[256];
  int      mw_n;
  uint64_t rng;
  int      fault;
  int      fault_done;
  int      traffic;
} R;

static unsigned rnd(unsigned n) {
  R.rng ^= R.rng << 13;
  R.rng ^= R.rng >> 7;
  R.rng ^= R.rng << 17;
  return (unsigned)(R.rng % n);
}

static int rline_of(unsigned long long addr) {
  for (int l = 0; l < RL; l++) {
    if (R.addr[l] == addr) return l;
  }
  return -1;
}

// ---- Network

static void r_send(int s, int d, hdr_t h, const uint64_t *data) {
  rmsg_t *m = NULL;
  int nb = two_beats(h.op) ? 2 : 1;
  for (int i = 0; i < RMSG; i++) {
    if (!R.net[i].used) {
      m = &R.net[i];
      break;
    }
  }
  if (!m) {
    printf("random traffic: network full\n");
    exit(2);
  }
  memset(m, 0, sizeof *m);
  m->used = 1;
  m->src = s;
  m->dst = d;
  m->h = h;
  m->nb = nb;
  m->left = nb;
  if (data) memcpy(m->data, data, (nb == 2 ? 8 : 4) * sizeof(uint64_t));
  for (int b = 0; b < nb; b++) m->due[b] = cyc + (int)rnd(7);
  // beats leave in either order
  if (nb == 2 && rnd(2)) {
    hdr_t hb = h;
    hb.beat = 1;
    {
      svBitVecVal hv[4];
      svBitVecVal dv[8];
      pack(&hb, hv);
      words(m->data + 4, 4, dv);
      errs += hkm_flit(cyc, 0, s, d, hv, dv);
      hb.beat = 0;
      pack(&hb, hv);
      words(m->data, 4, dv);
      errs += hkm_flit(cyc, 0, s, d, hv, dv);
    }
  } else {
    flits(0, s, d, h, data ? m->data : NULL);
  }
}

static void r_home_recv(int a, hdr_t h, const uint64_t *data);
static void r_agent_recv(int a, int src, hdr_t h, const uint64_t *data);

static void r_network(void) {
  for (int i = 0; i < RMSG; i++) {
    rmsg_t *m = &R.net[i];
    if (!m->used) continue;
    for (int b = 0; b < m->nb; b++) {
      if (!(m->dmask & (1u << b)) && m->due[b] <= cyc) {
        m->dmask |= 1u << b;
        svBitVecVal hv[4];
        svBitVecVal dv[8];
        hdr_t hb = m->h;
        hb.beat = m->nb == 2 ? (unsigned)b : 0;
        pack(&hb, hv);
        words(m->data + 4 * b, 4, dv);
        errs += hkm_flit(cyc, 1, m->src, m->dst, hv, dv);
        m->left--;
      }
    }
    if (m->left == 0) {
      m->used = 0;
      if (m->dst == HOME) {
        r_home_recv(m->src, m->h, m->data);
      } else {
        r_agent_recv(m->dst, m->src, m->h, m->data);
      }
    }
  }
}

// ---- Home

static void r_out(int dst, hdr_t h, const uint64_t *data, int tx) {
  rout_t *o = &R.home_out[R.home_out_n++];
  memset(o, 0, sizeof *o);
  o->dst = dst;
  o->h = h;
  if (data) memcpy(o->data, data, sizeof o->data);
  o->tx = tx;
  if (tx >= 0) R.tx[tx].out_left++;
}

static int r_tx_new(void) {
  for (int i = 0; i < RTX; i++) {
    if (!R.tx[i].used) {
      memset(&R.tx[i], 0, sizeof R.tx[i]);
      R.tx[i].used = 1;
      R.tx[i].tid = -1;
      R.tx[i].fwd_owner = -1;
      return i;
    }
  }
  printf("random traffic: transactions full\n");
  exit(2);
}

static void r_mem_post(int l, const uint64_t *v) {
  int due = cyc + 1 + (int)rnd(4);
  // writes to one line reach memory in order
  for (int i = 0; i < R.mw_n; i++) {
    if (R.mw[i].line == l && R.mw[i].due >= due) due = R.mw[i].due + 1;
  }
  memcpy(R.line[l].mem, v, sizeof R.line[l].mem);
  R.mw[R.mw_n].due = due;
  R.mw[R.mw_n].line = l;
  memcpy(R.mw[R.mw_n].v, v, sizeof R.mw[R.mw_n].v);
  R.mw_n++;
}

static void r_resp(int t) {
  rtx_t *x = &R.tx[t];
  rline_t *ln = &R.line[x->line];
  hdr_t h = mk((unsigned)x->resp_op, 0, (unsigned)x->agent, (unsigned)x->txn, (unsigned)x->tid,
               R.addr[x->line]);
  uint64_t res[8] = {0};
  x->resp_queued = 1;
  if (x->resp_op == COMP_DATA) {
    h.state = (unsigned)x->resp_state;
    memcpy(res, ln->mem, sizeof res);
    if (R.fault == 1 && !R.fault_done && x->resp_state == E) {
      res[3] ^= 1;
      R.fault_done = 1;
    }
  } else if (x->resp_op == ATOMIC_RESULT) {
    uint64_t line[8];
    uint64_t old;
    uint64_t nw;
    h.addr |= (unsigned long long)x->word << 3;
    memcpy(line, x->dirty ? x->dval : ln->mem, sizeof line);
    old = line[x->word];
    switch (x->atom_op) {
      case 0: nw = old + x->opnd[0]; break;
      case 1: nw = x->opnd[0]; break;
      case 2: nw = old == x->opnd[0] ? x->opnd[1] : old; break;
      case 3: nw = (int64_t)x->opnd[0] < (int64_t)old ? x->opnd[0] : old; break;
      case 4: nw = (int64_t)x->opnd[0] > (int64_t)old ? x->opnd[0] : old; break;
      case 5: nw = x->opnd[0] < old ? x->opnd[0] : old; break;
      default: nw = x->opnd[0] > old ? x->opnd[0] : old; break;
    }
    line[x->word] = nw;
    r_mem_post(x->line, line);
    res[0] = old;
  } else if (x->resp_op == COMP) {
    h.err = (unsigned)x->resp_err;
  }
  r_out(x->agent, h, res, t);
}

static void r_progress(int t) {
  rtx_t *x = &R.tx[t];
  if (x->resp_op && !x->resp_queued && x->snp_todo == 0 && x->ack_wait == 0) r_resp(t);
}

static void r_release(int t) {
  rtx_t *x = &R.tx[t];
  if (!x->looked || x->snp_todo || x->ack_wait || x->compack_wait || x->wdata_wait || x->out_left)
    return;
  if (x->resp_op && !x->resp_queued) return;
  R.line[x->line].busy = -1;
  if (x->recall) {
    R.rec_free[R.n_rec_free++] = x->tid;
  } else {
    R.gen_free[R.n_gen_free++] = x->tid;
    R.gen_used--;
    if (R.gq_n > 0) {
      int a = R.gq[0];
      memmove(&R.gq[0], &R.gq[1], (size_t)(R.gq_n - 1) * sizeof R.gq[0]);
      R.gq_n--;
      R.gen_used++;
      r_out(a, mk(GRANT, 0, (unsigned)a, 0, 0, 0), NULL, -1);
    }
  }
  x->used = 0;
}

static void r_home_recv(int a, hdr_t h, const uint64_t *data) {
  int l = rline_of(h.addr >> 6);
  int t;
  if (h.op >= RS && h.op <= AT) {
    int tx;
    if (!h.credit && (R.gen_used >= RGEN || R.gq_n > 0)) {
      r_out(a, mk(RETRY, 0, (unsigned)a, h.txn, 0, h.addr >> 6), NULL, -1);
      R.home_out[R.home_out_n - 1].h.addr = h.addr;
      R.gq[R.gq_n++] = a;
      return;
    }
    if (!h.credit) R.gen_used++;
    tx = r_tx_new();
    R.tx[tx].agent = a;
    R.tx[tx].op = (int)h.op;
    R.tx[tx].txn = (int)h.txn;
    R.tx[tx].line = l;
    R.tx[tx].atom_op = h.atom_op;
    R.tx[tx].word = (int)((h.addr >> 3) & 7);
    R.tx[tx].opnd[0] = data[0];
    R.tx[tx].opnd[1] = data[1];
    R.tx[tx].tid = R.gen_free[--R.n_gen_free];
    R.tx[tx].accepted = cyc;
    R.line[l].q[R.line[l].qn++] = tx;
    return;
  }
  t = -1;
  for (int i = 0; i < RTX; i++) {
    if (R.tx[i].used && R.tx[i].looked && R.tx[i].tid == (int)h.htid && R.tx[i].line == l) t = i;
  }
  if (t < 0) {
    printf("random traffic: home got %s with no transaction\n", h.op == COMP_ACK ? "CompAck" : "answer");
    exit(2);
  }
  switch (h.op) {
    case SNP_RESP_DATA:
      if (R.tx[t].recall) {
        r_mem_post(l, data);
      } else {
        R.tx[t].dirty = 1;
        memcpy(R.tx[t].dval, data, sizeof R.tx[t].dval);
      }
      R.tx[t].ack_wait &= ~(1ull << a);
      break;
    case SNP_RESP:
    case FWD_ACK:
      R.tx[t].ack_wait &= ~(1ull << a);
      break;
    case FWD_ACK_DATA:
      r_mem_post(l, data);
      R.tx[t].ack_wait &= ~(1ull << a);
      break;
    case COMP_ACK:
      R.tx[t].compack_wait = 0;
      break;
    case WRITE_DATA:
      if (h.state == M && R.tx[t].wb_owner) r_mem_post(l, data);
      R.tx[t].wdata_wait = 0;
      break;
    default:
      break;
  }
  r_progress(t);
  r_release(t);
}

static int r_set_count(int set) {
  int n = 0;
  for (int l = 0; l < RL; l++) {
    if (((R.addr[l] >> 4) & 0x7ff) == (unsigned long long)set && R.line[l].st != I) n++;
  }
  return n;
}

static void r_lookup(int l) {
  rline_t *ln = &R.line[l];
  int t = ln->q[0];
  rtx_t *x = &R.tx[t];
  int r = x->agent;
  int st0 = ln->st;
  uint64_t sh0 = ln->sh;
  int own0 = ln->owner;
  int victim = -1;
  uint64_t hold = st0 == S ? sh0 : st0 == E ? (1ull << own0) : 0;

  if (x->accepted == cyc) return;
  x->snp_op = SNP_INV;
  switch (x->op) {
    case RS:
    case RU:
    case CU:
      if (x->op == CU && st0 == S && ((sh0 >> r) & 1)) {
        ln->st = E;
        ln->owner = r;
        ln->sh = 0;
        x->snp_todo = sh0 & ~(1ull << r);
        x->resp_op = COMP;
        x->compack_wait = 1;
      } else if (st0 == E && own0 == r) {
        x->resp_op = COMP;
        x->resp_err = 1;
      } else if (st0 == I) {
        int set = (int)((R.addr[l] >> 4) & 0x7ff);
        if (r_set_count(set) >= 12) {
          for (int v = 0; v < RL && victim < 0; v++) {
            if (v != l && R.line[v].st != I && R.line[v].busy < 0 && R.line[v].qn == 0 &&
                ((R.addr[v] >> 4) & 0x7ff) == (unsigned long long)set)
              victim = v;
          }
          if (victim < 0 || R.n_rec_free == 0) return;
        }
        ln->st = E;
        ln->owner = r;
        x->resp_op = COMP_DATA;
        x->resp_state = E;
        x->compack_wait = 1;
      } else if (st0 == S && x->op == RS) {
        ln->sh |= 1ull << r;
        x->resp_op = COMP_DATA;
        x->resp_state = S;
        x->compack_wait = 1;
      } else if (st0 == S) {
        ln->st = E;
        ln->owner = r;
        ln->sh = 0;
        x->snp_todo = sh0 & ~(1ull << r);
        x->resp_op = COMP_DATA;
        x->resp_state = E;
        x->compack_wait = 1;
      } else {
        x->snp_op = x->op == RS ? SNP_FWD_S : SNP_FWD_U;
        x->snp_todo = 1ull << own0;
        x->fwd_owner = own0;
        x->compack_wait = 1;
        if (x->op == RS) {
          ln->st = S;
          ln->sh = (1ull << own0) | (1ull << r);
        } else {
          ln->owner = r;
        }
      }
      break;
    case WB:
      x->resp_op = COMP_DBID;
      x->wdata_wait = 1;
      if (st0 == E && own0 == r) {
        ln->st = I;
        x->wb_owner = 1;
      } else if (st0 == S && ((sh0 >> r) & 1)) {
        ln->sh &= ~(1ull << r);
        if (!ln->sh) ln->st = I;
      }
      break;
    case EV:
      x->resp_op = COMP;
      if (st0 == E && own0 == r) {
        ln->st = I;
      } else if (st0 == S && ((sh0 >> r) & 1)) {
        ln->sh &= ~(1ull << r);
        if (!ln->sh) ln->st = I;
      }
      break;
    default:
      x->resp_op = ATOMIC_RESULT;
      x->snp_todo = hold;
      ln->st = I;
      break;
  }
  if (ln->st != S) ln->sh = 0;
  if (ln->st != E) ln->owner = 0;
  if (ln->st == I) {
    ln->sh = 0;
    ln->owner = 0;
  }
  if (R.fault == 2 && !R.fault_done && x->snp_op == SNP_INV && hkm_popcount_test(x->snp_todo) >= 2) {
    x->snp_todo &= x->snp_todo - 1;
    R.fault_done = 1;
  }

  x->looked = 1;
  memmove(&ln->q[0], &ln->q[1], (size_t)(ln->qn - 1) * sizeof ln->q[0]);
  ln->qn--;
  ln->busy = t;
  if (ln->st != st0 || ln->sh != sh0 || ln->owner != own0) commit(R.addr[l], ln->st, ln->sh, ln->owner, x->tid);
  if (victim >= 0) {
    int v = r_tx_new();
    rtx_t *y = &R.tx[v];
    rline_t *vl = &R.line[victim];
    y->recall = 1;
    y->line = victim;
    y->tid = R.rec_free[--R.n_rec_free];
    y->looked = 1;
    y->snp_op = SNP_INV;
    y->snp_todo = vl->st == S ? vl->sh : (1ull << vl->owner);
    vl->st = I;
    vl->sh = 0;
    vl->owner = 0;
    vl->busy = v;
    errs += hkm_victim(cyc, (long long)R.addr[victim], y->tid);
    for (int a = 0; a < RA; a++) {
      if ((y->snp_todo >> a) & 1) r_out(a, mk(SNP_INV, 0, (unsigned)a, 0, (unsigned)y->tid, R.addr[victim]), NULL, v);
    }
    y->ack_wait = y->snp_todo;
    y->snp_todo = 0;
  }
  for (int a = 0; a < RA; a++) {
    if (!((x->snp_todo >> a) & 1)) continue;
    if (x->snp_op == SNP_INV) {
      r_out(a, mk(SNP_INV, 0, (unsigned)a, 0, (unsigned)x->tid, R.addr[l]), NULL, t);
    } else {
      hdr_t h = mk((unsigned)x->snp_op, 0, (unsigned)a, 0, (unsigned)x->tid, R.addr[l]);
      h.fwd_id = (unsigned)r;
      h.fwd_txn = (unsigned)x->txn;
      r_out(a, h, NULL, t);
    }
  }
  x->ack_wait = x->snp_todo;
  x->snp_todo = 0;
  r_progress(t);
  r_release(t);
}

static void r_home(void) {
  // Outbound: one flit per cycle, a data message over two cycles
  static int beat_next = 0;
  if (R.home_out_n > 0) {
    rout_t *o = &R.home_out[0];
    int nb = two_beats(o->h.op) ? 2 : 1;
    svBitVecVal hv[4];
    svBitVecVal dv[8];
    hdr_t hb = o->h;
    hb.beat = nb == 2 ? (unsigned)beat_next : 0;
    pack(&hb, hv);
    words(o->data + 4 * (nb == 2 ? beat_next : 0), 4, dv);
    errs += hkm_flit(cyc, 0, HOME, o->dst, hv, dv);
    if (nb == 2 && beat_next == 0) {
      beat_next = 1;
    } else {
      rmsg_t *m = NULL;
      int tx = o->tx;
      beat_next = 0;
      for (int i = 0; i < RMSG && !m; i++) {
        if (!R.net[i].used) m = &R.net[i];
      }
      if (!m) {
        printf("random traffic: network full\n");
        exit(2);
      }
      memset(m, 0, sizeof *m);
      m->used = 1;
      m->src = HOME;
      m->dst = o->dst;
      m->h = o->h;
      m->nb = nb;
      m->left = nb;
      memcpy(m->data, o->data, sizeof m->data);
      for (int b = 0; b < nb; b++) m->due[b] = cyc + 1 + (int)rnd(7);
      memmove(&R.home_out[0], &R.home_out[1], (size_t)(R.home_out_n - 1) * sizeof R.home_out[0]);
      R.home_out_n--;
      if (tx >= 0) {
        R.tx[tx].out_left--;
        r_release(tx);
      }
    }
  }
  for (int l = 0; l < RL; l++) {
    if (R.line[l].busy < 0 && R.line[l].qn > 0 && rnd(2)) r_lookup(l);
  }
  for (int i = 0; i < R.mw_n;) {
    if (R.mw[i].due == cyc) {
      line_t v;
      memcpy(v.w, R.mw[i].v, sizeof v.w);
      mem_write(R.addr[R.mw[i].line], &v, 0);
      R.mw[i] = R.mw[--R.mw_n];
    } else {
      i++;
    }
  }
}

// ---- Agents

static void r_agent_out(int a, int dst, hdr_t h, const uint64_t *data) {
  rout_t *o = &R.agent_out[R.agent_out_n++];
  memset(o, 0, sizeof *o);
  o->due = cyc + (int)rnd(4);
  o->src = a;
  o->dst = dst;
  o->h = h;
  if (data) memcpy(o->data, data, sizeof o->data);
  o->tx = -1;
}

static void r_req_done(int a, int l) {
  R.ag[a].c[l].txn = -1;
  R.ag[a].c[l].status = 0;
  R.ag[a].outstanding--;
}

// op 0x100 + n: the message completes the request on line n when it leaves
static void r_agent_recv(int a, int src, hdr_t h, const uint64_t *data) {
  ragent_t *g = &R.ag[a];
  int l = rline_of(h.addr >> 6);
  rcopy_t *c = l >= 0 ? &g->c[l] : NULL;
  int held;
  (void)src;
  switch (h.op) {
    case RETRY:
      c = &g->c[g->line_of[h.txn]];
      c->status = 2;
      g->retried[g->n_retried++] = (int)h.txn;
      return;
    case GRANT:
      g->unspent++;
      return;
    case COMP:
      if (h.err) {
        r_req_done(a, l);
      } else if (c->op == EV) {
        c->ret = I;
        r_req_done(a, l);
      } else {
        c->st = E;
        r_agent_out(a, HOME, mk(COMP_ACK, (unsigned)a, 0, h.txn, h.htid, R.addr[l]), NULL);
        R.agent_out[R.agent_out_n - 1].tx = 0x100 + l;
      }
      return;
    case COMP_DBID: {
      hdr_t w = mk(WRITE_DATA, (unsigned)a, 0, h.txn, h.htid, R.addr[l]);
      w.state = (unsigned)c->ret;
      r_agent_out(a, HOME, w, c->val);
      R.agent_out[R.agent_out_n - 1].tx = 0x100 + l;
      c->ret = I;
      return;
    }
    case COMP_DATA:
    case FWD_DATA:
      c->st = (int)h.state;
      memcpy(c->val, data, sizeof c->val);
      r_agent_out(a, HOME, mk(COMP_ACK, (unsigned)a, 0, h.txn, h.htid, R.addr[l]), NULL);
      R.agent_out[R.agent_out_n - 1].tx = 0x100 + l;
      return;
    case ATOMIC_RESULT:
      r_req_done(a, l);
      return;
    default:
      break;
  }
  held = c->st != I ? c->st : c->ret;
  if (h.op == SNP_INV) {
    hdr_t r = mk(held == M ? SNP_RESP_DATA : SNP_RESP, (unsigned)a, 0, 0, h.htid, R.addr[l]);
    r_agent_out(a, HOME, r, held == M ? c->val : NULL);
    c->st = I;
    c->ret = I;
  } else {
    hdr_t f = mk(FWD_DATA, (unsigned)a, h.fwd_id, h.fwd_txn, h.htid, R.addr[l]);
    f.state = h.op == SNP_FWD_S ? S : (unsigned)held;
    r_agent_out(a, (int)h.fwd_id, f, c->val);
    if (h.op == SNP_FWD_S && held == M) {
      r_agent_out(a, HOME, mk(FWD_ACK_DATA, (unsigned)a, 0, 0, h.htid, R.addr[l]), c->val);
    } else {
      r_agent_out(a, HOME, mk(FWD_ACK, (unsigned)a, 0, 0, h.htid, R.addr[l]), NULL);
    }
    if (h.op == SNP_FWD_S) {
      if (c->st != I) {
        c->st = S;
      } else {
        c->ret = S;
      }
    } else {
      c->st = I;
      c->ret = I;
    }
  }
}

static void r_agents(void) {
  // Answers and acks whose delay is over
  for (int i = 0; i < R.agent_out_n;) {
    rout_t *o = &R.agent_out[i];
    if (o->due <= cyc) {
      int a = o->src;
      int done = o->tx >= 0x100 ? o->tx - 0x100 : -1;
      r_send(a, o->dst, o->h, o->h.op == SNP_RESP || o->h.op == FWD_ACK || o->h.op == COMP_ACK ? NULL : o->data);
      R.agent_out[i] = R.agent_out[--R.agent_out_n];
      if (done >= 0) r_req_done(a, done);
    } else {
      i++;
    }
  }
  for (int a = 0; a < RA; a++) {
    ragent_t *g = &R.ag[a];
    // Spend a grant on the oldest retried request
    if (g->unspent > 0 && g->n_retried > 0) {
      int txn = g->retried[0];
      int l = g->line_of[txn];
      hdr_t h = mk((unsigned)g->c[l].op, (unsigned)a, 0, (unsigned)txn, 0, R.addr[l]);
      uint64_t *opnd = g->c[l].opnd;
      h.credit = 1;
      if (g->c[l].op == AT) {
        h.atom_op = g->c[l].atom_op;
        h.addr |= (unsigned long long)g->c[l].word << 3;
      }
      memmove(&g->retried[0], &g->retried[1], (size_t)(g->n_retried - 1) * sizeof g->retried[0]);
      g->n_retried--;
      g->unspent--;
      g->c[l].status = 1;
      r_send(a, HOME, h, g->c[l].op == AT ? opnd : NULL);
    }
    // Stores
    for (int l = 0; l < RL; l++) {
      rcopy_t *c = &g->c[l];
      if ((c->st == E || c->st == M) && rnd(8) == 0) {
        line_t v = pattern(R.rng & 0xffffff);
        memcpy(c->val, v.w, sizeof c->val);
        c->st = M;
        store(a, R.addr[l], &v);
      }
    }
    // New requests
    if (R.traffic && g->outstanding < 8 && rnd(3) == 0) {
      int l = (int)rnd(RL);
      rcopy_t *c = &g->c[l];
      unsigned op = 0;
      unsigned pick = rnd(10);
      if (c->txn >= 0 || c->ret != I) continue;
      switch (c->st) {
        case I: op = pick < 5 ? RS : pick < 9 ? RU : AT; break;
        case S: op = pick < 4 ? RU : pick < 7 ? CU : pick < 9 ? EV : AT; break;
        case E: op = pick < 5 ? WB : pick < 9 ? EV : AT; break;
        default: op = pick < 9 ? WB : AT; break;
      }
      {
        int txn = 0;
        hdr_t h;
        uint64_t *opnd = c->opnd;
        // lowest free txn, so txns are reused at once
        for (int busy = 1; busy;) {
          busy = 0;
          for (int x = 0; x < RL; x++) {
            if (g->c[x].txn == txn) busy = 1;
          }
          if (busy) txn++;
        }
        h = mk(op, (unsigned)a, 0, (unsigned)txn, 0, R.addr[l]);
        if (op == AT) {
          // small operands so that compare-and-swap sometimes succeeds
          c->atom_op = rnd(7);
          c->word = rnd(8);
          memset(c->opnd, 0, sizeof c->opnd);
          c->opnd[0] = rnd(4) ? (uint64_t)rnd(3) : R.line[l].mem[c->word];
          c->opnd[1] = rnd(1000);
          h.atom_op = c->atom_op;
          h.addr |= (unsigned long long)c->word << 3;
        }
        g->line_of[txn] = l;
        c->txn = txn;
        c->op = (int)op;
        c->status = 1;
        g->outstanding++;
        if (op == WB || op == EV) {
          c->ret = c->st;
          c->st = I;
        }
        r_send(a, HOME, h, op == AT ? opnd : NULL);
      }
    }
  }
}

static int r_busy(void) {
  if (R.home_out_n || R.agent_out_n || R.mw_n) return 1;
  for (int i = 0; i < RMSG; i++) {
    if (R.net[i].used) return 1;
  }
  for (int i = 0; i < RTX; i++) {
    if (R.tx[i].used) return 1;
  }
  for (int a = 0; a < RA; a++) {
    if (R.ag[a].outstanding) return 1;
  }
  return 0;
}

static void random_run(uint64_t seed, int fault) {
  memset(&R, 0, sizeof R);
  R.rng = seed * 2654435761u + 1;
  R.fault = fault;
  for (int l = 0; l < RL; l++) {
    line_t v;
    R.addr[l] = lineaddr(700 + (unsigned)l, l < 14 ? 40 : 41);
    v = initial(R.addr[l]);
    memcpy(R.line[l].mem, v.w, sizeof v.w);
    R.line[l].busy = -1;
  }
  for (int a = 0; a < RA; a++) {
    for (int l = 0; l < RL; l++) R.ag[a].c[l].txn = -1;
  }
  for (int t = 0; t < RGEN; t++) R.gen_free[R.n_gen_free++] = RGEN - 1 - t;
  for (int t = 0; t < RREC; t++) R.rec_free[R.n_rec_free++] = 60 + t;
  R.traffic = 1;
  for (int n = 0; n < 3000 || r_busy(); n++) {
    if (n == 3000) R.traffic = 0;
    if (n > 20000) {
      printf("random traffic: did not drain\n");
      break;
    }
    r_network();
    r_home();
    r_agents();
    r_network();
    tick();
  }
}

static void sc_random_1(void) { random_run(1, 0); }
static void sc_random_2(void) { random_run(2, 0); }
static void sc_random_3(void) { random_run(3, 0); }
static void sc_random_4(void) { random_run(4, 0); }
static void bad_random_data(void) { random_run(5, 1); }
static void bad_random_snoop(void) { random_run(6, 2); }

// ---- I/O port -------------------------------------------------------------------------------

static void io_ar(int id, unsigned long long addr, int len, int size, int burst) {
  errs += hkm_io_ar(cyc, id, (long long)addr, len, size, burst, 0, 0);
}

static void io_aw(int id, unsigned long long addr, int len, int size, int burst) {
  errs += hkm_io_aw(cyc, id, (long long)addr, len, size, burst, 0, 0, 0, 0);
}

static void io_w(const uint64_t *beat, uint32_t strb, int last) {
  svBitVecVal d[8];
  svBitVecVal s[1];
  words(beat, 4, d);
  s[0] = strb;
  errs += hkm_io_w(cyc, d, s, last);
}

static void io_r(int id, const uint64_t *beat, int resp, int last) {
  svBitVecVal d[8];
  words(beat, 4, d);
  errs += hkm_io_r(cyc, id, d, resp, last);
}

static void io_b(int id, int resp) {
  errs += hkm_io_b(cyc, id, resp);
}

// Agent 0 answers a SnpCopy of tracker 20 with the line in state st
static void snp_copy_answer(unsigned long long l, int st, const line_t *v) {
  hdr_t h = mk(SNP_RESP_DATA, 0, 0, 0, 20, l);
  msg(HOME, 0, mk(SNP_COPY, 0, 0, 0, 20, l), NULL);
  h.state = (unsigned)st;
  msg(0, HOME, h, v->w);
}

// The two R beats of a full-line read returning v
static void io_r_line(int id, const line_t *v, int resp) {
  io_r(id, &v->w[0], resp, 0);
  tick();
  io_r(id, &v->w[4], resp, 1);
  tick();
}

// A full-line read returning v in two beats
static void io_read_line(int id, unsigned long long line, const line_t *v, int resp) {
  io_ar(id, line << 6, 1, 5, 1);
  tick();
  tick();
  io_r_line(id, v, resp);
}

static void io_write_line_data(const line_t *v) {
  io_w(&v->w[0], 0xffffffffu, 0);
  tick();
  io_w(&v->w[4], 0xffffffffu, 1);
  tick();
}

static void sc_io_read_memory(void) {
  unsigned long long l = lineaddr(30, 20);
  line_t v0 = initial(l);
  io_read_line(1, l, &v0, 0);
}

static void sc_io_read_copy(void) {
  unsigned long long l = lineaddr(31, 20);
  line_t v1 = pattern(31);
  line_t v2 = pattern(32);
  read_miss(0, RU, 1, 5, l);
  store(0, l, &v1);
  tick();
  io_ar(2, l << 6, 1, 5, 1);
  tick();
  snp_copy_answer(l, M, &v1);
  io_r_line(2, &v1, 0);
  // The owner is still in M and stores again
  store(0, l, &v2);
  tick();
  io_ar(2, l << 6, 1, 5, 1);
  tick();
  msg(HOME, 0, mk(SNP_COPY, 0, 0, 0, 21, l), NULL);
  {
    hdr_t h = mk(SNP_RESP_DATA, 0, 0, 0, 21, l);
    h.state = M;
    msg(0, HOME, h, v2.w);
  }
  io_r_line(2, &v2, 0);
}

// Two reads of one line, the older accepted while the line was still in
// memory, then two copies from the owner with a store between them. Reads
// look up in AR order, so the first copy is the older read's.
static void io_two_copies(unsigned long long l, const line_t *v1, const line_t *v2) {
  io_ar(1, l << 6, 1, 5, 1);
  tick();
  read_miss(0, RU, 1, 5, l);
  store(0, l, v1);
  tick();
  io_ar(2, l << 6, 1, 5, 1);
  tick();
  snp_copy_answer(l, M, v1);
  tick();
  store(0, l, v2);
  tick();
  msg(HOME, 0, mk(SNP_COPY, 0, 0, 0, 21, l), NULL);
  {
    hdr_t h = mk(SNP_RESP_DATA, 0, 0, 0, 21, l);
    h.state = M;
    msg(0, HOME, h, v2->w);
  }
  tick();
}

static void sc_io_reads_in_ar_order(void) {
  unsigned long long l = lineaddr(40, 25);
  line_t v1 = pattern(40);
  line_t v2 = pattern(41);
  io_two_copies(l, &v1, &v2);
  io_r_line(2, &v2, 0);
  io_r_line(1, &v1, 0);
}

// The older of two reads of one line reads memory without a snoop. An agent
// then takes the line E, and the younger read copies it from the owner, which
// stores afterwards. Both reads return the copy. Without an earlier store
// the older read returns the value it read from memory.
static void io_quiet_then_copy(unsigned long long l, const line_t *v_before, const line_t *v_copy,
                               const line_t *v_store) {
  io_ar(1, l << 6, 1, 5, 1);
  tick();
  read_miss(0, RU, 1, 5, l);
  if (v_before) store(0, l, v_before);
  tick();
  io_ar(2, l << 6, 1, 5, 1);
  tick();
  snp_copy_answer(l, v_before ? M : E, v_copy);
  tick();
  io_r_line(1, v_copy, 0);
  store(0, l, v_store);
  tick();
  io_r_line(2, v_copy, 0);
}

static void sc_io_quiet_read_before_copy(void) {
  unsigned long long l = lineaddr(42, 26);
  line_t v0 = initial(l);
  line_t v1 = pattern(42);
  io_quiet_then_copy(l, NULL, &v0, &v1);
}

// The older read reads memory without a snoop. The owner then stores into the
// second half only, and the younger read copies the line. The older read's
// first half fits the copy as well, so only its second beat shows that the
// copy was the younger read's.
static void sc_io_quiet_read_half_agrees(void) {
  unsigned long long l = lineaddr(47, 28);
  line_t v0 = initial(l);
  line_t v1 = v0;
  v1.w[5] ^= UINT64_C(0x5a5a);
  io_ar(1, l << 6, 1, 5, 1);
  tick();
  read_miss(0, RU, 1, 5, l);
  store(0, l, &v1);
  tick();
  io_ar(2, l << 6, 1, 5, 1);
  tick();
  snp_copy_answer(l, M, &v1);
  tick();
  io_r_line(1, &v0, 0);
  io_r_line(2, &v1, 0);
}

// Three reads of one line. The first reads memory without a snoop, and the
// other two take the copies the owner gives before and after a store. The
// model binds the copies to the two older reads until the youngest returns
// the second copy first.
static void io_copies_shift(unsigned long long l, const line_t *v1, const line_t *v2, int youngest_v2) {
  line_t v0 = initial(l);
  io_ar(1, l << 6, 1, 5, 1);
  tick();
  read_miss(0, RU, 1, 5, l);
  store(0, l, v1);
  tick();
  io_ar(2, l << 6, 1, 5, 1);
  tick();
  io_ar(3, l << 6, 1, 5, 1);
  tick();
  snp_copy_answer(l, M, v1);
  tick();
  store(0, l, v2);
  tick();
  msg(HOME, 0, mk(SNP_COPY, 0, 0, 0, 21, l), NULL);
  {
    hdr_t h = mk(SNP_RESP_DATA, 0, 0, 0, 21, l);
    h.state = M;
    msg(0, HOME, h, v2->w);
  }
  tick();
  io_r_line(3, youngest_v2 ? v2 : v1, 0);
  io_r_line(2, v1, 0);
  io_r_line(1, &v0, 0);
}

static void sc_io_copies_shift(void) {
  unsigned long long l = lineaddr(606, 30);
  line_t v1 = pattern(100);
  line_t v2 = pattern(101);
  io_copies_shift(l, &v1, &v2, 1);
}

// The youngest read returns the first copy, which AR order gives the middle read
static void bad_io_copy_out_of_order(void) {
  unsigned long long l = lineaddr(607, 30);
  line_t v1 = pattern(102);
  line_t v2 = pattern(103);
  io_copies_shift(l, &v1, &v2, 0);
}

// Three reads of one line. The first two were accepted while memory held the
// line, the third after an agent took it E and stored. The one copy goes to
// the third read, which returns it first. With legal set, the first two read
// memory. Otherwise the second read is accepted after the store too, so it
// could not have looked up without its own copy.
static void io_copy_past_reads(unsigned long long l, int legal) {
  line_t v0 = initial(l);
  line_t v1 = pattern(l & 0xff);
  io_ar(1, l << 6, 1, 5, 1);
  tick();
  if (legal) {
    io_ar(3, l << 6, 1, 5, 1);
    tick();
  }
  read_miss(0, RU, 1, 5, l);
  store(0, l, &v1);
  tick();
  if (!legal) {
    io_ar(3, l << 6, 1, 5, 1);
    tick();
  }
  io_ar(2, l << 6, 1, 5, 1);
  tick();
  snp_copy_answer(l, M, &v1);
  tick();
  io_r_line(2, &v1, 0);
  io_r_line(1, &v0, 0);
  io_r_line(3, &v0, 0);
}

static void sc_io_copy_past_quiet_reads(void) {
  io_copy_past_reads(lineaddr(48, 28), 1);
}

static void bad_io_copy_past_owned_read(void) {
  io_copy_past_reads(lineaddr(49, 28), 0);
}

static void sc_io_full_write_shared(void) {
  unsigned long long l = lineaddr(33, 21);
  line_t v0 = initial(l);
  line_t vw = pattern(33);
  read_miss(0, RS, 1, 5, l);
  share_clean(0, 1, 2, 6, l, &v0);
  io_aw(3, l << 6, 1, 5, 1);
  tick();
  io_write_line_data(&vw);
  commit(l, I, 0, 0, 22);
  tick();
  snp_inv(0, 22, l);
  snp_inv(1, 22, l);
  snp_resp(1, 22, l);
  snp_resp(0, 22, l);
  mem_write(l, &vw, 0);
  io_b(3, 0);
  tick();
  read_miss_v(2, RS, 3, 23, l, &vw);
}

static void sc_io_partial_dirty(void) {
  unsigned long long l = lineaddr(34, 21);
  line_t v1 = pattern(34);
  line_t vm = v1;
  uint64_t beat[4] = {0, UINT64_C(0x1122334455667788), 0, 0};
  read_miss(0, RU, 1, 5, l);
  store(0, l, &v1);
  tick();
  // Eight bytes at offset 8
  io_aw(4, (l << 6) + 8, 0, 3, 1);
  tick();
  io_w(beat, 0xff00u, 1);
  commit(l, I, 0, 0, 24);
  tick();
  snp_inv(0, 24, l);
  snp_resp_data(0, 24, l, &v1);
  vm.w[1] = beat[1];
  mem_write(l, &vm, 0);
  tick();
  io_b(4, 0);
  tick();
  read_miss_v(1, RS, 2, 25, l, &vm);
}

// Every group set, then a full-line I/O write: all 64 agents are snooped and
// B follows the last ack. With early set, B comes after 63 acks.
static void io_coarse_write(int early) {
  unsigned long long l = lineaddr(28, 18);
  line_t v0 = initial(l);
  line_t vw = pattern(28);
  uint64_t sh = (1ull << 0) | (1ull << 8);
  read_miss(0, RS, 1, 1, l);
  share_clean(0, 8, 1, 2, l, &v0);
  for (int g = 2; g < 8; g++) {
    sh |= 1ull << (8 * g);
    if (g >= 4) {
      sh = 0;
      for (int j = 0; j <= g; j++) sh |= 0xffull << (8 * j);
    }
    read_shared_hit(8 * g, 1, 3 + g, l, sh, &v0);
  }
  io_aw(3, l << 6, 1, 5, 1);
  tick();
  io_write_line_data(&vw);
  commit(l, I, 0, 0, 12);
  tick();
  for (int a = 0; a < 64; a++) snp_inv(a, 12, l);
  for (int a = 0; a < (early ? 63 : 64); a++) snp_resp(a, 12, l);
  mem_write(l, &vw, 0);
  io_b(3, 0);
  tick();
  if (!early) read_miss_v(5, RS, 2, 13, l, &vw);
}

static void sc_lp64_io_coarse_write(void) {
  io_coarse_write(0);
}

static void bad_coarse_io_write_early(void) {
  io_coarse_write(1);
}

// A write to an uncached line shows only in its data, here first in the
// CompData of a read that looked up after it
static void sc_io_quiet_write(void) {
  unsigned long long l = lineaddr(35, 22);
  line_t vw = pattern(35);
  io_aw(5, l << 6, 1, 5, 1);
  tick();
  io_write_line_data(&vw);
  request(1, RS, 1, l);
  commit(l, E, 0, 1, 26);
  tick();
  comp_data(1, 1, 26, l, E, &vw);
  comp_ack(1, 1, 26, l);
  mem_write(l, &vw, 0);
  io_b(5, 0);
  tick();
}

static void sc_io_fenced_and_crossing(void) {
  unsigned long long l = lineaddr(36, 23);
  unsigned long long other = lineaddr(37, 23);
  line_t v0 = initial(l);
  line_t vo = pattern(36);
  read_miss(2, RU, 1, 1, other);
  store(2, other, &vo);
  errs += hkm_fence(cyc, (long long)other);
  tick();
  io_read_line(1, l, &v0, 2);
  io_read_line(1, other, &v0, 2);
  io_aw(1, l << 6, 1, 5, 1);
  tick();
  io_write_line_data(&vo);
  io_b(1, 2);
  tick();
  // 32 bytes from offset 48 cross into the next line
  io_ar(2, (l << 6) + 48, 1, 4, 1);
  tick();
  io_r(2, &v0.w[0], 2, 0);
  tick();
  io_r(2, &v0.w[0], 2, 1);
  tick();
}

// An Evict and an I/O write reach an owned line together. The commit to I
// fits both, the Evict's Retry shows that the write looked up.
static void sc_io_write_before_evict(void) {
  unsigned long long l = lineaddr(42, 26);
  line_t vw = pattern(42);
  hdr_t h;
  read_miss(0, RU, 1, 5, l);
  io_aw(7, l << 6, 1, 5, 1);
  tick();
  io_write_line_data(&vw);
  request(0, EV, 2, l);
  commit(l, I, 0, 0, 30);
  tick();
  msg(HOME, 0, mk(RETRY, 0, 0, 2, 0, l), NULL);
  snp_inv(0, 30, l);
  snp_resp(0, 30, l);
  mem_write(l, &vw, 0);
  io_b(7, 0);
  tick();
  msg(HOME, 0, mk(GRANT, 0, 0, 0, 0, 0), NULL);
  h = mk(EV, 0, 0, 2, 0, l);
  h.credit = 1;
  msg(0, HOME, h, NULL);
  home_comp(0, COMP, 2, 31, l);
  read_miss_v(1, RS, 3, 32, l, &vw);
}

// An older write with ID 5 to an uncached line looks up without a snoop, and
// its memory write and B are held. The commit of the next write with that ID
// shows that the older one had looked up. With bad set, memory gets a value
// the older write never made.
static void io_same_id_unseen(int bad) {
  unsigned long long la = lineaddr(600, 29);
  unsigned long long lb = lineaddr(601, 29);
  line_t va = pattern(60);
  line_t vb = pattern(61);
  read_miss(0, RU, 1, 5, lb);
  io_aw(5, la << 6, 1, 5, 1);
  tick();
  io_write_line_data(&va);
  io_aw(5, lb << 6, 1, 5, 1);
  tick();
  io_write_line_data(&vb);
  commit(lb, I, 0, 0, 30);
  tick();
  snp_inv(0, 30, lb);
  snp_resp(0, 30, lb);
  tick();
  mem_write(la, bad ? &vb : &va, 0);
  mem_write(lb, &vb, 0);
  io_b(5, 0);
  tick();
  io_b(5, 0);
  tick();
}

static void sc_io_same_id_unseen(void) {
  io_same_id_unseen(0);
}

static void bad_io_same_id_unseen_data(void) {
  io_same_id_unseen(1);
}

// An I/O write and an Atomic wait on a shared line. Both commit I and snoop
// every sharer, so the model first binds the commit to the Atomic. With the
// write's memory write held, the AtomicResult from another tracker shows that
// the lookup was the write's and that the Atomic found the written line.
static void sc_io_write_before_atomic(void) {
  unsigned long long l = lineaddr(602, 29);
  line_t v0 = initial(l);
  line_t vw = pattern(62);
  line_t va = vw;
  uint64_t opnd[4] = {5, 0, 0, 0};
  uint64_t res[4] = {0, 0, 0, 0};
  hdr_t h;
  read_miss(0, RS, 1, 5, l);
  share_clean(0, 1, 2, 6, l, &v0);
  io_aw(3, l << 6, 1, 5, 1);
  tick();
  io_write_line_data(&vw);
  h = mk(AT, 2, 0, 4, 0, l);
  h.atom_op = 0;
  msg(2, HOME, h, opnd);
  commit(l, I, 0, 0, 22);
  tick();
  snp_inv(0, 22, l);
  snp_inv(1, 22, l);
  snp_resp(1, 22, l);
  snp_resp(0, 22, l);
  tick();
  res[0] = vw.w[0];
  msg(HOME, 2, mk(ATOMIC_RESULT, 0, 2, 4, 23, l), res);
  tick();
  va.w[0] += 5;
  mem_write(l, &vw, 0);
  mem_write(l, &va, 0);
  io_b(3, 0);
  tick();
  read_miss_v(4, RS, 3, 24, l, &va);
}

// The same two operations, the Atomic accepted long enough before the commit
// for the model to bind it there, and the write's memory write and B still
// held when the tracker of the lookup is given to a request on another line. That
// is the first sign that the lookup was the write's, since the Atomic cannot
// have been released before its AtomicResult. The Atomic then misses and finds
// the written line. With bad set, the write's last W beat comes only after the
// tracker is given again, so the write cannot have looked up.
static void io_write_tracker_reused(int bad) {
  unsigned long long l = lineaddr(604, 29);
  unsigned long long other = lineaddr(605, 30);
  line_t v0 = initial(l);
  line_t vw = pattern(64);
  line_t va = vw;
  uint64_t opnd[4] = {5, 0, 0, 0};
  uint64_t res[4] = {0, 0, 0, 0};
  hdr_t h;
  read_miss(0, RS, 1, 5, l);
  share_clean(0, 1, 2, 6, l, &v0);
  io_aw(3, l << 6, 1, 5, 1);
  tick();
  io_w(&vw.w[0], 0xffffffffu, 0);
  tick();
  if (!bad) {
    io_w(&vw.w[4], 0xffffffffu, 1);
    tick();
  }
  h = mk(AT, 2, 0, 4, 0, l);
  h.atom_op = 0;
  msg(2, HOME, h, opnd);
  for (int i = 0; i < 6; i++) tick();
  commit(l, I, 0, 0, 22);
  tick();
  snp_inv(0, 22, l);
  snp_inv(1, 22, l);
  snp_resp(1, 22, l);
  snp_resp(0, 22, l);
  tick();
  tick();
  read_miss(3, RS, 1, 22, other);
  if (bad) {
    io_w(&vw.w[4], 0xffffffffu, 1);
    tick();
  }
  res[0] = vw.w[0];
  msg(HOME, 2, mk(ATOMIC_RESULT, 0, 2, 4, 23, l), res);
  tick();
  va.w[0] += 5;
  mem_write(l, &vw, 0);
  mem_write(l, &va, 0);
  io_b(3, 0);
  tick();
  read_miss_v(4, RS, 3, 24, l, &va);
}

static void sc_io_write_tracker_reused(void) {
  io_write_tracker_reused(0);
}

static void bad_io_write_tracker_reused(void) {
  io_write_tracker_reused(1);
}

// A full-line I/O write and an Atomic wait on an uncached line, and the write
// looks up first without a snoop. Its memory write and B are held, so the
// old word of the AtomicResult is the first sign of it. With bad set, the old
// word is one that neither order gives.
static void io_write_before_atomic_miss(int bad) {
  unsigned long long l = lineaddr(603, 29);
  line_t vw = pattern(63);
  line_t va = vw;
  uint64_t opnd[4] = {5, 0, 0, 0};
  uint64_t res[4] = {0, 0, 0, 0};
  hdr_t h;
  io_aw(6, l << 6, 1, 5, 1);
  tick();
  io_write_line_data(&vw);
  h = mk(AT, 2, 0, 4, 0, l);
  h.atom_op = 0;
  msg(2, HOME, h, opnd);
  tick();
  tick();
  res[0] = bad ? vw.w[0] + 1 : vw.w[0];
  msg(HOME, 2, mk(ATOMIC_RESULT, 0, 2, 4, 25, l), res);
  tick();
  va.w[0] += 5;
  mem_write(l, &vw, 0);
  mem_write(l, &va, 0);
  io_b(6, 0);
  tick();
  read_miss_v(4, RS, 3, 26, l, &va);
}

static void sc_io_write_before_atomic_miss(void) {
  io_write_before_atomic_miss(0);
}

static void bad_io_write_before_atomic_miss(void) {
  io_write_before_atomic_miss(1);
}

// A ReadUnique accepted well before an I/O write to its line still waits in
// the inbound request buffer when the write takes the request port, so the
// write commits first and the ReadUnique then misses and reads its data.
static void io_write_overtakes(unsigned long long l, const line_t *vw, const line_t *seen) {
  line_t v0 = initial(l);
  read_miss(0, RS, 1, 5, l);
  share_clean(0, 1, 2, 6, l, &v0);
  request(2, RU, 3, l);
  tick();
  tick();
  tick();
  io_aw(3, l << 6, 1, 5, 1);
  tick();
  io_write_line_data(vw);
  commit(l, I, 0, 0, 22);
  tick();
  snp_inv(0, 22, l);
  snp_inv(1, 22, l);
  snp_resp(1, 22, l);
  snp_resp(0, 22, l);
  mem_write(l, vw, 0);
  io_b(3, 0);
  tick();
  commit(l, E, 0, 2, 23);
  tick();
  mem_read(l, vw, 0);
  tick();
  comp_data(2, 3, 23, l, E, seen);
  comp_ack(2, 3, 23, l);
}

static void sc_io_write_overtakes_request(void) {
  unsigned long long l = lineaddr(43, 27);
  line_t vw = pattern(43);
  io_write_overtakes(l, &vw, &vw);
}

// The same order, with the ReadUnique served the line as it was before the write
static void bad_io_overtaken_stale(void) {
  unsigned long long l = lineaddr(44, 27);
  line_t vw = pattern(44);
  line_t v0 = initial(l);
  io_write_overtakes(l, &vw, &v0);
}

// The first request of the run looks up, and an I/O write looks up on the
// same line once the request has ended. The two must carry different sequence
// numbers, because moving a lookup to an I/O operation clears the Retry marks
// that name the sequence number of the request that held it.
static void sc_io_lookup_first_request(void) {
  unsigned long long l = lineaddr(45, 28);
  line_t v0 = initial(l);
  line_t vw = pattern(45);
  long long first;
  long long io;
  request(4, RS, 1, l);
  request(5, RS, 1, l);
  commit(l, E, 0, 4, 40);
  tick();
  first = hkm_lookup_seq(l);
  mem_read(l, &v0, 0);
  tick();
  comp_data(4, 1, 40, l, E, &v0);
  msg(HOME, 5, mk(RETRY, 0, 5, 1, 0, l), NULL);
  comp_ack(4, 1, 40, l);

  // I/O write while agent 5 waits for its grant
  io_aw(3, l << 6, 1, 5, 1);
  tick();
  io_write_line_data(&vw);
  commit(l, I, 0, 0, 22);
  tick();
  io = hkm_lookup_seq(l);
  if (first < 0 || io < 0 || io == first) {
    printf("      lookup sequence numbers: first request %lld, I/O write %lld\n", first, io);
    errs++;
  }
  snp_inv(4, 22, l);
  snp_resp(4, 22, l);
  mem_write(l, &vw, 0);
  io_b(3, 0);
  tick();

  // The retried request misses and reads the written line
  {
    hdr_t r = mk(RS, 5, 0, 1, 0, l);
    r.credit = 1;
    msg(HOME, 5, mk(GRANT, 0, 5, 0, 0, 0), NULL);
    msg(5, HOME, r, NULL);
  }
  commit(l, E, 0, 5, 41);
  tick();
  mem_read(l, &vw, 0);
  tick();
  comp_data(5, 1, 41, l, E, &vw);
  comp_ack(5, 1, 41, l);
}

static void bad_io_stale_read(void) {
  unsigned long long l = lineaddr(38, 24);
  line_t v1 = pattern(38);
  line_t v0 = initial(l);
  read_miss(0, RU, 1, 5, l);
  store(0, l, &v1);
  request(0, WB, 2, l);
  commit(l, I, 0, 0, 6);
  tick();
  home_comp(0, COMP_DBID, 2, 6, l);
  write_data(0, 2, 6, l, M, &v1);
  mem_write(l, &v1, 0);
  tick();
  io_read_line(1, l, &v0, 0);
}

// The younger read returns the first copy.
static void bad_io_read_order(void) {
  unsigned long long l = lineaddr(41, 25);
  line_t v1 = pattern(42);
  line_t v2 = pattern(43);
  io_two_copies(l, &v1, &v2);
  io_r_line(2, &v1, 0);
  io_r_line(1, &v2, 0);
}

// The owner stored before the copy, so the older read took the copy and the
// younger one has no data of its own to return it again
static void bad_io_copy_twice(void) {
  unsigned long long l = lineaddr(43, 26);
  line_t v1 = pattern(44);
  line_t v2 = pattern(45);
  io_quiet_then_copy(l, &v1, &v1, &v2);
}

static void bad_io_b_before_acks(void) {
  unsigned long long l = lineaddr(39, 24);
  line_t vw = pattern(39);
  read_miss(0, RS, 1, 5, l);
  io_aw(3, l << 6, 1, 5, 1);
  tick();
  io_write_line_data(&vw);
  commit(l, I, 0, 0, 22);
  tick();
  msg(HOME, 0, mk(SNP_INV, 0, 0, 0, 22, l), NULL);
  io_b(3, 0);
  tick();
  snp_resp(0, 22, l);
  mem_write(l, &vw, 0);
}

static void bad_io_same_id_order(void) {
  unsigned long long la = lineaddr(40, 25);
  unsigned long long lb = lineaddr(41, 25);
  line_t va = pattern(40);
  line_t vb = pattern(41);
  // Two writes with one ID: the second one's data shows first
  io_aw(6, la << 6, 1, 5, 1);
  tick();
  io_write_line_data(&va);
  io_aw(6, lb << 6, 1, 5, 1);
  tick();
  io_write_line_data(&vb);
  mem_write(lb, &vb, 0);
  tick();
  mem_write(la, &va, 0);
  io_b(6, 0);
  tick();
  io_b(6, 0);
  tick();
}

// ---- Stashing writes ------------------------------------------------------------------------

#define STASH_CTRL     0x050
#define STASH_ACCEPTED 0x054
#define STASH_DECLINED 0x058
#define STASH_DROPPED  0x05C

static void stash_ctrl(int value) {
  errs += hkm_apb(cyc, 1, STASH_CTRL, value);
  tick();
}

// Reads of the three counts, late enough for every outcome so far to count
static void stash_counts(int accepted, int declined, int dropped) {
  for (int i = 0; i < 40; i++) tick();
  errs += hkm_apb(cyc, 0, STASH_ACCEPTED, accepted);
  errs += hkm_apb(cyc, 0, STASH_DECLINED, declined);
  errs += hkm_apb(cyc, 0, STASH_DROPPED, dropped);
  tick();
}

static void io_aw_stash(int id, unsigned long long addr, int len, int size, int target) {
  errs += hkm_io_aw(cyc, id, (long long)addr, len, size, 1, 0, 1, target, 0);
}

static void stash_data(int a, int tid, unsigned long long line, const line_t *v) {
  hdr_t h = mk(STASH_DATA, 0, (unsigned)a, 0, (unsigned)tid, line);
  h.state = E;
  msg(HOME, a, h, v->w);
}

static void stash_ack(int a, int tid, unsigned long long line, int st) {
  hdr_t h = mk(STASH_ACK, (unsigned)a, 0, 0, (unsigned)tid, line);
  h.state = (unsigned)st;
  msg(a, HOME, h, NULL);
}

// A full-line stashing write to a line no agent holds, for agent target
static void stash_miss(int id, unsigned long long l, int target, int tid, const line_t *vw) {
  io_aw_stash(id, l << 6, 1, 5, target);
  tick();
  io_write_line_data(vw);
  commit(l, E, 0, target, tid);
  tick();
  mem_write(l, vw, 0);
  io_b(id, 0);
  tick();
}

// Accepted on a miss, then a ReadShared forwarded by the target
static void sc_stash_accept_forward(void) {
  unsigned long long l = lineaddr(40, 24);
  line_t vw = pattern(40);
  stash_ctrl(1);
  stash_miss(3, l, 1, 22, &vw);
  stash_data(1, 22, l, &vw);
  stash_ack(1, 22, l, E);
  share_clean(1, 2, 1, 23, l, &vw);
  stash_counts(1, 0, 0);
}

// A hit on an E line: the old owner is invalidated, the target declines, and
// the release pass writes I before a read misses on the line
static void stash_hit_declined(int release) {
  unsigned long long l = lineaddr(41, 24);
  line_t vw = pattern(41);
  stash_ctrl(1);
  read_miss(0, RS, 1, 5, l);
  io_aw_stash(3, l << 6, 1, 5, 1);
  tick();
  io_write_line_data(&vw);
  commit(l, E, 0, 1, 22);
  tick();
  snp_inv(0, 22, l);
  snp_resp(0, 22, l);
  mem_write(l, &vw, 0);
  io_b(3, 0);
  tick();
  stash_data(1, 22, l, &vw);
  stash_ack(1, 22, l, I);
  if (release) commit(l, I, 0, 0, 22);
  tick();
  read_miss_v(2, RS, 2, 23, l, &vw);
  stash_counts(0, 1, 0);
}

static void sc_stash_hit_declined(void) {
  stash_hit_declined(1);
}

static void bad_stash_no_release(void) {
  stash_hit_declined(0);
}

// A partial stashing write merges into poisoned memory: B gets SLVERR, no
// StashData is sent, and the release pass follows the stash commit.
static void stash_poisoned_merge(int send_data) {
  unsigned long long l = lineaddr(42, 24);
  line_t junk = pattern(42);
  line_t st = pattern(43);
  line_t vm = st;
  uint64_t beat[4] = {0, UINT64_C(0x1122334455667788), 0, 0};
  hdr_t h;
  request(8, RU, 1, l);
  commit(l, E, 0, 8, 60);
  mem_read(l, &junk, 1);
  tick();
  h = mk(COMP_DATA, 0, 8, 1, 60, l);
  h.state = E;
  h.poison = 1;
  msg(HOME, 8, h, junk.w);
  comp_ack(8, 1, 60, l);
  store(8, l, &st);
  tick();
  request(8, WB, 2, l);
  commit(l, I, 0, 0, 61);
  tick();
  home_comp(8, COMP_DBID, 2, 61, l);
  h = mk(WRITE_DATA, 8, 0, 2, 61, l);
  h.state = M;
  h.poison = 1;
  msg(8, HOME, h, st.w);
  mem_write(l, &st, 1);
  tick();

  stash_ctrl(1);
  io_aw_stash(4, (l << 6) + 8, 0, 3, 1);
  tick();
  io_w(beat, 0xff00u, 1);
  commit(l, E, 0, 1, 30);
  tick();
  mem_read(l, &st, 1);
  tick();
  vm.w[1] = beat[1];
  mem_write(l, &vm, 1);
  io_b(4, 2);
  tick();
  if (send_data) {
    stash_data(1, 30, l, &vm);
    stash_ack(1, 30, l, I);
  }
  commit(l, I, 0, 0, 30);
  tick();
  stash_counts(0, 0, 1);
}

static void sc_stash_poisoned_merge(void) {
  stash_poisoned_merge(0);
}

static void bad_stash_data_poisoned(void) {
  stash_poisoned_merge(1);
}

// A partial stashing write to a line no agent holds, whose memory read fails
// after the write has looked up. The model learns of the poison only from
// the memory write, the B or the release pass. Order 0 gives the memory
// write and B first, order 1 the release pass first, order 2 a StashData,
// which a poisoned merge must not send, and order 3 a release pass after an
// OKAY B.
static void stash_read_error(int order) {
  unsigned long long l = lineaddr(52, 24);
  line_t junk = initial(l);
  line_t vm = junk;
  uint64_t beat[4] = {0, UINT64_C(0x99aabbccddeeff00), 0, 0};
  stash_ctrl(1);
  io_aw_stash(4, (l << 6) + 8, 0, 3, 1);
  tick();
  io_w(beat, 0xff00u, 1);
  commit(l, E, 0, 1, 30);
  tick();
  tick();
  mem_read(l, &junk, order != 3);
  tick();
  vm.w[1] = beat[1];
  if (order == 1) {
    commit(l, I, 0, 0, 30);
    tick();
  }
  if (order == 2) {
    stash_data(1, 30, l, &vm);
    stash_ack(1, 30, l, I);
  }
  mem_write(l, &vm, order != 3);
  io_b(4, order == 3 ? 0 : 2);
  tick();
  if (order != 1) commit(l, I, 0, 0, 30);
  tick();
  stash_counts(0, order == 2, order != 2);
}

static void sc_stash_read_error_b_first(void) {
  stash_read_error(0);
}

static void sc_stash_read_error_release_first(void) {
  stash_read_error(1);
}

static void bad_stash_data_read_error(void) {
  stash_read_error(2);
}

static void bad_stash_release_unpoisoned(void) {
  stash_read_error(3);
}

// A stash hit on a line that agent 0 owns, for agent 2, whose ReadUnique for
// the line waits. Both commit E for agent 2, so only the SnpInv to agent 0 in
// place of SnpFwdUnique shows that the stash looked up. Agent 2 declines, and
// its ReadUnique misses after the release pass.
static void sc_stash_hit_as_request(void) {
  unsigned long long l = lineaddr(53, 24);
  line_t vw = pattern(53);
  stash_ctrl(1);
  read_miss(0, RU, 1, 5, l);
  request(2, RU, 1, l);
  io_aw_stash(3, l << 6, 1, 5, 2);
  tick();
  io_write_line_data(&vw);
  commit(l, E, 0, 2, 22);
  tick();
  snp_inv(0, 22, l);
  snp_resp(0, 22, l);
  mem_write(l, &vw, 0);
  io_b(3, 0);
  tick();
  stash_data(2, 22, l, &vw);
  stash_ack(2, 22, l, I);
  commit(l, I, 0, 0, 22);
  tick();
  commit(l, E, 0, 2, 23);
  tick();
  mem_read(l, &vw, 0);
  tick();
  comp_data(2, 1, 23, l, E, &vw);
  comp_ack(2, 1, 23, l);
  stash_counts(0, 1, 0);
}

// A StashAck that no tracker waits for, and a second one after the first,
// are dropped: the line and the counts do not change.
static void sc_stash_stray_ack(void) {
  unsigned long long l = lineaddr(44, 24);
  unsigned long long other = lineaddr(45, 24);
  line_t vw = pattern(44);
  stash_ctrl(1);
  errs += hkm_expect_agent_fault(cyc, 5);
  flits(0, 5, HOME, mk(STASH_ACK, 5, 0, 0, 40, other), NULL);
  tick();
  flits(1, 5, HOME, mk(STASH_ACK, 5, 0, 0, 40, other), NULL);
  tick();
  stash_miss(3, l, 2, 22, &vw);
  stash_data(2, 22, l, &vw);
  stash_ack(2, 22, l, E);
  errs += hkm_expect_agent_fault(cyc, 2);
  {
    hdr_t h = mk(STASH_ACK, 2, 0, 0, 22, l);
    h.state = E;
    flits(0, 2, HOME, h, NULL);
    tick();
    flits(1, 2, HOME, h, NULL);
    tick();
  }
  share_clean(2, 1, 1, 23, l, &vw);
  stash_counts(1, 0, 0);
}

// With ENABLE clear at its AW handshake the write is ordinary and counts as
// dropped, even when ENABLE is set before its data.
static void stash_disabled(int commit_e) {
  unsigned long long l = lineaddr(46, 24);
  line_t vw = pattern(46);
  io_aw_stash(3, l << 6, 1, 5, 2);
  stash_ctrl(1);
  io_write_line_data(&vw);
  if (commit_e) commit(l, E, 0, 2, 22);
  tick();
  mem_write(l, &vw, 0);
  io_b(3, 0);
  tick();
  if (commit_e) {
    stash_data(2, 22, l, &vw);
    stash_ack(2, 22, l, E);
  }
  stash_counts(0, 0, 1);
}

static void sc_stash_disabled(void) {
  stash_disabled(0);
}

static void bad_stash_disabled_commit(void) {
  stash_disabled(1);
}

// Same-ID stashing writes: the second looks up once the first is visible,
// while the first still waits for its StashAck.
static void sc_stash_same_id(void) {
  unsigned long long la = lineaddr(47, 24);
  unsigned long long lb = lineaddr(48, 25);
  line_t va = pattern(47);
  line_t vb = pattern(48);
  stash_ctrl(1);
  io_aw_stash(3, la << 6, 1, 5, 1);
  tick();
  io_aw_stash(3, lb << 6, 1, 5, 2);
  tick();
  io_write_line_data(&va);
  io_write_line_data(&vb);
  commit(la, E, 0, 1, 22);
  tick();
  commit(lb, E, 0, 2, 23);
  tick();
  mem_write(la, &va, 0);
  io_b(3, 0);
  tick();
  stash_data(2, 23, lb, &vb);
  mem_write(lb, &vb, 0);
  io_b(3, 0);
  tick();
  stash_data(1, 22, la, &va);
  stash_ack(2, 23, lb, I);
  commit(lb, I, 0, 0, 23);
  tick();
  stash_ack(1, 22, la, E);
  stash_counts(1, 1, 0);
}

// The target accepts while its own ReadUnique for the line waits.
static void bad_stash_accept_with_request(void) {
  unsigned long long l = lineaddr(49, 24);
  line_t vw = pattern(49);
  stash_ctrl(1);
  stash_miss(3, l, 2, 22, &vw);
  request(2, RU, 1, l);
  stash_data(2, 22, l, &vw);
  stash_ack(2, 22, l, E);
}

static void bad_stash_data_value(void) {
  unsigned long long l = lineaddr(50, 24);
  line_t vw = pattern(50);
  line_t other = pattern(51);
  stash_ctrl(1);
  stash_miss(3, l, 2, 22, &vw);
  stash_data(2, 22, l, &other);
  stash_ack(2, 22, l, I);
  commit(l, I, 0, 0, 22);
  tick();
}

static void bad_stash_count(void) {
  unsigned long long l = lineaddr(51, 24);
  line_t vw = pattern(51);
  stash_ctrl(1);
  stash_miss(3, l, 2, 22, &vw);
  stash_data(2, 22, l, &vw);
  stash_ack(2, 22, l, E);
  stash_counts(0, 1, 0);
}

// ---- Runner ---------------------------------------------------------------------------------

// ---- QoS classes and the partition --------------------------------------------------------

#define QOS_MAP_REG   0x100
#define QOS_PART_REG  0x110
#define QOS_HELD_REG  0x120
#define QOS_CTRL_REG  0x124
#define QOS_RETRY_REG 0x130

static void qos_map(unsigned map) {
  errs += hkm_apb(cyc, 1, QOS_MAP_REG, (int)map);
  tick();
}

static void qos_part(int c, int reserve, int limit) {
  errs += hkm_apb(cyc, 1, QOS_PART_REG + 4 * c, limit << 16 | reserve);
  tick();
}

static hdr_t qos_req(unsigned op, int a, unsigned txn, unsigned long long line, unsigned qos) {
  hdr_t h = mk(op, (unsigned)a, 0, txn, 0, line);
  h.qos = qos;
  return h;
}

static hdr_t qos_retry(int a, unsigned txn, unsigned long long line, unsigned cls) {
  hdr_t h = mk(RETRY, 0, (unsigned)a, txn, 0, line);
  h.cls = cls;
  return h;
}

static hdr_t qos_grant(int a, unsigned cls) {
  hdr_t h = mk(GRANT, 0, (unsigned)a, 0, 0, 0);
  h.cls = cls;
  return h;
}

static hdr_t qos_resend(unsigned op, int a, unsigned txn, unsigned long long line, unsigned qos,
                        unsigned cls) {
  hdr_t h = qos_req(op, a, txn, line, qos);
  h.credit = 1;
  h.cls = cls;
  return h;
}

static void qos_mem(int write, unsigned long long line, int qos) {
  errs += hkm_mem_qos(cyc, write, (long long)line, qos);
}

// A ReadShared miss served after its resend, with the memory read at qos
static void qos_serve(int a, unsigned txn, int tid, unsigned long long line, int qos) {
  line_t v = initial(line);
  commit(line, E, 0, a, tid);
  qos_mem(0, line, qos);
  tick();
  mem_read(line, &v, 0);
  tick();
  comp_data(a, txn, tid, line, E, &v);
  comp_ack(a, txn, tid, line);
}

// QoS value 5 maps to class 2: the Retry names class 2, the grant of class
// 2 is spent by the resend with its own QoS value, and memory sees that value.
static void sc_qos_class_retry(void) {
  unsigned long long l = lineaddr(70, 40);
  qos_map(2u << 10);
  tick();
  msg(6, HOME, qos_req(RS, 6, 1, l, 5), NULL);
  msg(HOME, 6, qos_retry(6, 1, l, 2), NULL);
  msg(HOME, 6, qos_grant(6, 2), NULL);
  msg(6, HOME, qos_resend(RS, 6, 1, l, 5, 2), NULL);
  qos_serve(6, 1, 12, l, 5);
  for (int i = 0; i < 20; i++) tick();
  errs += hkm_apb(cyc, 0, QOS_RETRY_REG + 8, 1);
  errs += hkm_apb(cyc, 0, QOS_RETRY_REG, 0);
  errs += hkm_apb(cyc, 0, QOS_HELD_REG, 0);
  errs += hkm_apb(cyc, 0, QOS_MAP_REG, (int)(2u << 10));
  tick();
}

// The Retry names class 1 for a request whose QoS value maps to class 2
static void bad_qos_retry_class(void) {
  unsigned long long l = lineaddr(71, 40);
  qos_map(2u << 10);
  tick();
  msg(6, HOME, qos_req(RS, 6, 1, l, 5), NULL);
  msg(HOME, 6, qos_retry(6, 1, l, 1), NULL);
  msg(HOME, 6, qos_grant(6, 1), NULL);
  msg(6, HOME, qos_resend(RS, 6, 1, l, 5, 1), NULL);
  qos_serve(6, 1, 12, l, 5);
}

// A request accepted in the cycle in which a map write ends may take either
// map; one accepted later takes the new one only
static void sc_qos_map_window(void) {
  unsigned long long la = lineaddr(72, 40);
  unsigned long long lb = lineaddr(73, 40);
  flits(0, 6, HOME, qos_req(RS, 6, 1, la, 5), NULL);
  tick();
  errs += hkm_apb(cyc, 1, QOS_MAP_REG, (int)(3u << 10));
  flits(1, 6, HOME, qos_req(RS, 6, 1, la, 5), NULL);
  tick();
  msg(7, HOME, qos_req(RS, 7, 1, lb, 5), NULL);
  msg(HOME, 6, qos_retry(6, 1, la, 0), NULL);
  msg(HOME, 7, qos_retry(7, 1, lb, 3), NULL);
  msg(HOME, 6, qos_grant(6, 0), NULL);
  msg(HOME, 7, qos_grant(7, 3), NULL);
  msg(6, HOME, qos_resend(RS, 6, 1, la, 5, 0), NULL);
  msg(7, HOME, qos_resend(RS, 7, 1, lb, 5, 3), NULL);
  qos_serve(6, 1, 12, la, 5);
  qos_serve(7, 1, 13, lb, 5);
}

// Two requests retried in class 0; the grant goes to the younger one
static void bad_qos_grant_order_in_class(void) {
  unsigned long long la = lineaddr(74, 40);
  unsigned long long lb = lineaddr(75, 40);
  msg(3, HOME, qos_req(RS, 3, 1, la, 0), NULL);
  msg(4, HOME, qos_req(RS, 4, 1, lb, 0), NULL);
  msg(HOME, 3, qos_retry(3, 1, la, 0), NULL);
  msg(HOME, 4, qos_retry(4, 1, lb, 0), NULL);
  msg(HOME, 4, qos_grant(4, 0), NULL);
}

// Grants in two classes: each class keeps its own order, and the younger
// class-1 head may go first because class 0 has no reserve
static void sc_qos_grants_two_classes(void) {
  unsigned long long la = lineaddr(76, 40);
  unsigned long long lb = lineaddr(77, 40);
  qos_map(1u << 2);
  tick();
  msg(3, HOME, qos_req(RS, 3, 1, la, 0), NULL);
  msg(4, HOME, qos_req(RS, 4, 1, lb, 1), NULL);
  msg(HOME, 3, qos_retry(3, 1, la, 0), NULL);
  msg(HOME, 4, qos_retry(4, 1, lb, 1), NULL);
  msg(HOME, 4, qos_grant(4, 1), NULL);
  msg(HOME, 3, qos_grant(3, 0), NULL);
  msg(4, HOME, qos_resend(RS, 4, 1, lb, 1, 1), NULL);
  msg(3, HOME, qos_resend(RS, 3, 1, la, 0, 0), NULL);
  qos_serve(4, 1, 14, lb, 1);
  qos_serve(3, 1, 15, la, 0);
}

// Class 1 holds a reserve of 4 and nothing, and its head is older, so the
// grant to the class-0 head came first although class 1 kept a tracker
static void bad_qos_grant_order_reserved(void) {
  unsigned long long la = lineaddr(78, 40);
  unsigned long long lb = lineaddr(79, 40);
  qos_map(1u << 2);
  qos_part(1, 4, 56);
  tick();
  msg(4, HOME, qos_req(RS, 4, 1, lb, 1), NULL);
  msg(3, HOME, qos_req(RS, 3, 1, la, 0), NULL);
  msg(HOME, 4, qos_retry(4, 1, lb, 1), NULL);
  msg(HOME, 3, qos_retry(3, 1, la, 0), NULL);
  msg(HOME, 3, qos_grant(3, 0), NULL);
  msg(HOME, 4, qos_grant(4, 1), NULL);
  msg(3, HOME, qos_resend(RS, 3, 1, la, 0, 0), NULL);
  msg(4, HOME, qos_resend(RS, 4, 1, lb, 1, 1), NULL);
  qos_serve(3, 1, 15, la, 0);
  qos_serve(4, 1, 14, lb, 1);
}

// The same grants in age order
static void sc_qos_grant_order_reserved(void) {
  unsigned long long la = lineaddr(78, 40);
  unsigned long long lb = lineaddr(79, 40);
  qos_map(1u << 2);
  qos_part(1, 4, 56);
  tick();
  msg(4, HOME, qos_req(RS, 4, 1, lb, 1), NULL);
  msg(3, HOME, qos_req(RS, 3, 1, la, 0), NULL);
  msg(HOME, 4, qos_retry(4, 1, lb, 1), NULL);
  msg(HOME, 3, qos_retry(3, 1, la, 0), NULL);
  msg(HOME, 4, qos_grant(4, 1), NULL);
  msg(HOME, 3, qos_grant(3, 0), NULL);
  msg(3, HOME, qos_resend(RS, 3, 1, la, 0, 0), NULL);
  msg(4, HOME, qos_resend(RS, 4, 1, lb, 1, 1), NULL);
  qos_serve(3, 1, 15, la, 0);
  qos_serve(4, 1, 14, lb, 1);
}

// An agent sends a credited request that it holds no grant for, and no
// fault was announced
static void bad_qos_credit_no_grant(void) {
  unsigned long long l = lineaddr(80, 40);
  msg(5, HOME, qos_resend(RS, 5, 1, l, 0, 1), NULL);
  msg(HOME, 5, mk(COMP, 0, 5, 1, 0, l), NULL);
}

static hdr_t comp_err(int a, unsigned txn, unsigned long long line) {
  hdr_t h = mk(COMP, 0, (unsigned)a, txn, 0, line);
  h.err = 1;
  return h;
}

// The same request announced as a fault: the home answers with Comp err and
// no tracker
static void sc_qos_credit_fault(void) {
  unsigned long long l = lineaddr(80, 40);
  errs += hkm_expect_agent_fault(cyc, 5);
  msg(5, HOME, qos_resend(RS, 5, 1, l, 0, 1), NULL);
  msg(HOME, 5, comp_err(5, 1, l), NULL);
  for (int i = 0; i < 20; i++) tick();
  errs += hkm_apb(cyc, 0, QOS_HELD_REG, 0);
  tick();
}

// A grant-less credited request that the home serves as if credited
static void bad_qos_credit_served(void) {
  unsigned long long l = lineaddr(80, 40);
  errs += hkm_expect_agent_fault(cyc, 5);
  msg(5, HOME, qos_resend(RS, 5, 1, l, 0, 1), NULL);
  qos_serve(5, 1, 16, l, 0);
}

// The agent holds a class-1 grant and resends in class 2: the home answers
// with Comp err and spends the class-1 grant, so nothing is held after.
static void sc_qos_credit_wrong_class(void) {
  unsigned long long l = lineaddr(81, 40);
  qos_map(1u << 8 | 2u << 10);
  tick();
  msg(5, HOME, qos_req(RS, 5, 1, l, 4), NULL);
  msg(HOME, 5, qos_retry(5, 1, l, 1), NULL);
  msg(HOME, 5, qos_grant(5, 1), NULL);
  errs += hkm_expect_agent_fault(cyc, 5);
  msg(5, HOME, qos_resend(RS, 5, 1, l, 4, 2), NULL);
  msg(HOME, 5, comp_err(5, 1, l), NULL);
  for (int i = 0; i < 20; i++) tick();
  errs += hkm_apb(cyc, 0, QOS_HELD_REG, 0);
  errs += hkm_apb(cyc, 0, QOS_RETRY_REG + 4, 1);
  tick();
}

// As above, but the spent grant is still counted as held
static void bad_qos_error_spend(void) {
  unsigned long long l = lineaddr(81, 40);
  qos_map(1u << 8 | 2u << 10);
  tick();
  msg(5, HOME, qos_req(RS, 5, 1, l, 4), NULL);
  msg(HOME, 5, qos_retry(5, 1, l, 1), NULL);
  msg(HOME, 5, qos_grant(5, 1), NULL);
  errs += hkm_expect_agent_fault(cyc, 5);
  msg(5, HOME, qos_resend(RS, 5, 1, l, 4, 2), NULL);
  msg(HOME, 5, comp_err(5, 1, l), NULL);
  for (int i = 0; i < 20; i++) tick();
  errs += hkm_apb(cyc, 0, QOS_HELD_REG, 1 << 8);
  tick();
}

// After the error spent the class-1 grant, a second credited request of
// class 1 from the agent is served as credited
static void bad_qos_error_spend_reused(void) {
  unsigned long long l = lineaddr(81, 40);
  unsigned long long l2 = lineaddr(82, 40);
  qos_map(1u << 8 | 2u << 10);
  tick();
  msg(5, HOME, qos_req(RS, 5, 1, l, 4), NULL);
  msg(HOME, 5, qos_retry(5, 1, l, 1), NULL);
  msg(HOME, 5, qos_grant(5, 1), NULL);
  errs += hkm_expect_agent_fault(cyc, 5);
  msg(5, HOME, qos_resend(RS, 5, 1, l, 4, 2), NULL);
  msg(HOME, 5, comp_err(5, 1, l), NULL);
  errs += hkm_expect_agent_fault(cyc, 5);
  msg(5, HOME, qos_resend(RS, 5, 2, l2, 4, 1), NULL);
  qos_serve(5, 2, 17, l2, 4);
}

// The memory read of a QoS-3 request goes out with ARQOS 0
static void bad_qos_arqos(void) {
  unsigned long long l = lineaddr(83, 40);
  msg(2, HOME, qos_req(RS, 2, 1, l, 3), NULL);
  qos_serve(2, 1, 18, l, 0);
}

static void sc_qos_arqos(void) {
  unsigned long long l = lineaddr(83, 40);
  line_t v1 = pattern(83);
  msg(2, HOME, qos_req(RS, 2, 1, l, 3), NULL);
  qos_serve(2, 1, 18, l, 3);
  store(2, l, &v1);
  tick();
  msg(2, HOME, qos_req(WB, 2, 2, l, 9), NULL);
  commit(l, I, 0, 0, 19);
  tick();
  home_comp(2, COMP_DBID, 2, 19, l);
  write_data(2, 2, 19, l, M, &v1);
  for (int i = 0; i < 10; i++) tick();
  qos_mem(1, l, 9);
  mem_write(l, &v1, 0);
  tick();
}

// Partition writes: refused ones change nothing, and a read shows the rest
static void sc_qos_part_writes(void) {
  errs += hkm_apb_err(cyc, 1, QOS_PART_REG, 0);
  tick();
  errs += hkm_apb_err(cyc, 1, QOS_PART_REG + 4, 4 << 16 | 5);
  tick();
  errs += hkm_apb_err(cyc, 1, QOS_PART_REG + 8, 57 << 16 | 5);
  tick();
  qos_part(0, 26, 40);
  qos_part(1, 26, 40);
  errs += hkm_apb_err(cyc, 1, QOS_PART_REG + 8, 10 << 16 | 1);
  tick();
  qos_part(2, 0, 10);
  errs += hkm_apb(cyc, 0, QOS_PART_REG, 40 << 16 | 26);
  errs += hkm_apb(cyc, 0, QOS_PART_REG + 8, 10 << 16);
  errs += hkm_apb(cyc, 0, QOS_PART_REG + 12, 56 << 16);
  errs += hkm_apb(cyc, 1, QOS_CTRL_REG, 0x107);
  tick();
  errs += hkm_apb(cyc, 0, QOS_CTRL_REG, 7);
  tick();
  errs += hkm_apb_err(cyc, 1, QOS_HELD_REG, 5);
  errs += hkm_apb_err(cyc, 1, QOS_RETRY_REG + 4, 5);
  tick();
}

// A write to the read-only QOS_HELD is accepted
static void bad_qos_held_written(void) {
  errs += hkm_apb(cyc, 1, QOS_HELD_REG, 5);
  tick();
}

// A write that breaks the reserve sum is accepted
static void bad_qos_part_accepted(void) {
  qos_part(0, 26, 40);
  qos_part(1, 26, 40);
  qos_part(2, 1, 10);
}

// A legal write refused
static void bad_qos_part_refused(void) {
  errs += hkm_apb_err(cyc, 1, QOS_PART_REG, 10 << 16 | 2);
  tick();
}

// Class 0 limited to one tracker holds two unspent grants
static void bad_qos_over_limit(void) {
  unsigned long long la = lineaddr(84, 40);
  unsigned long long lb = lineaddr(85, 40);
  qos_part(0, 0, 1);
  tick();
  tick();
  msg(3, HOME, qos_req(RS, 3, 1, la, 0), NULL);
  msg(4, HOME, qos_req(RS, 4, 1, lb, 0), NULL);
  msg(HOME, 3, qos_retry(3, 1, la, 0), NULL);
  msg(HOME, 4, qos_retry(4, 1, lb, 0), NULL);
  msg(HOME, 3, qos_grant(3, 0), NULL);
  msg(HOME, 4, qos_grant(4, 0), NULL);
  msg(3, HOME, qos_resend(RS, 3, 1, la, 0, 0), NULL);
  msg(4, HOME, qos_resend(RS, 4, 1, lb, 0, 0), NULL);
  qos_serve(3, 1, 15, la, 0);
  qos_serve(4, 1, 14, lb, 0);
}

// The same with the limit raised before the second grant
static void sc_qos_limit_raised(void) {
  unsigned long long la = lineaddr(84, 40);
  unsigned long long lb = lineaddr(85, 40);
  qos_part(0, 0, 1);
  tick();
  tick();
  msg(3, HOME, qos_req(RS, 3, 1, la, 0), NULL);
  msg(4, HOME, qos_req(RS, 4, 1, lb, 0), NULL);
  msg(HOME, 3, qos_retry(3, 1, la, 0), NULL);
  msg(HOME, 4, qos_retry(4, 1, lb, 0), NULL);
  msg(HOME, 3, qos_grant(3, 0), NULL);
  qos_part(0, 0, 2);
  tick();
  tick();
  msg(HOME, 4, qos_grant(4, 0), NULL);
  msg(3, HOME, qos_resend(RS, 3, 1, la, 0, 0), NULL);
  msg(4, HOME, qos_resend(RS, 4, 1, lb, 0, 0), NULL);
  qos_serve(3, 1, 15, la, 0);
  qos_serve(4, 1, 14, lb, 0);
}

// A Retry counted after CLEAR shows in QOS_RETRY0 while idle
static void bad_qos_retry_count(void) {
  unsigned long long l = lineaddr(86, 40);
  msg(3, HOME, qos_req(RS, 3, 1, l, 0), NULL);
  msg(HOME, 3, qos_retry(3, 1, l, 0), NULL);
  msg(HOME, 3, qos_grant(3, 0), NULL);
  msg(3, HOME, qos_resend(RS, 3, 1, l, 0, 0), NULL);
  qos_serve(3, 1, 15, l, 0);
  for (int i = 0; i < 20; i++) tick();
  errs += hkm_apb(cyc, 0, QOS_RETRY_REG, 0);
  tick();
}

typedef struct {
  const char *name;
  void (*run)(void);
  int legal;
  int agents;
} scenario_t;

static const scenario_t scenarios[] = {
  {"read_miss_writeback",           sc_read_miss_writeback,           1, 32},
  {"forward_shared_dirty",          sc_forward_shared_dirty,          1, 32},
  {"readunique_invalidate",         sc_readunique_invalidate,         1, 32},
  {"cleanunique_lost_copy",         sc_cleanunique,                   1, 32},
  {"cleanunique_hit",               sc_cleanunique_hit,               1, 32},
  {"writeback_crossing_forward",    sc_writeback_crossing_forward,    1, 32},
  {"writeback_crossing_fwd_shared", sc_writeback_crossing_fwd_shared, 1, 32},
  {"evict_crossing_inv",            sc_evict_crossing_inv,            1, 32},
  {"atomic_on_dirty_owner",         sc_atomic_on_dirty_owner,         1, 32},
  {"atomic_miss",                   sc_atomic_miss,                   1, 32},
  {"retry_grant",                   sc_retry_grant_finish,            1, 32},
  {"retry_after_later_commit",      sc_retry_after_later_commit,      1, 32},
  {"victim_recall",                 sc_victim_recall_full,            1, 32},
  {"owner_error",                   sc_owner_error,                   1, 32},
  {"bad_opcode",                    sc_bad_opcode,                    1, 32},
  {"fenced_miss",                   sc_fenced_miss,                   1, 32},
  {"same_cycle",                    sc_same_cycle,                    1, 32},
  {"read_error_poison",             sc_read_error_poison,             1, 32},
  {"poison_kept_in_memory",         sc_poison_kept_in_memory,         1, 32},
  {"evict_holders",                 sc_evict_holders,                 1, 32},
  {"atomic_ops",                    sc_atomic_ops,                    1, 32},
  {"atomic_poisoned",               sc_atomic_poisoned,               1, 32},
  {"wrong_slice",                   sc_wrong_slice,                   1, 32},
  {"claim_recall",                  sc_claim_recall,                  1, 32},
  {"duplicate_commit",              sc_duplicate_commit,              1, 32},
  {"install_shared_tid",            sc_install_shared_tid,            1, 32},
  {"txn_reuse",                     sc_txn_reuse,                     1, 32},
  {"stray_dropped",                 sc_stray_dropped,                 1, 32},
  {"poisoned_writes_merged",        sc_poisoned_writes_merged,        1, 32},
  {"bad_poisoned_write_lost",       bad_poisoned_write_lost,          0, 32},
  {"bad_coarse_atomic_early",       bad_coarse_atomic_early,          0, 64},
  {"lp64_coarse",                   sc_lp64_coarse,                   1, 64},
  {"lp64_io_coarse_write",          sc_lp64_io_coarse_write,          1, 64},
  {"bad_coarse_io_write_early",     bad_coarse_io_write_early,        0, 64},
  {"random_1",                      sc_random_1,                      1, 32},
  {"random_2",                      sc_random_2,                      1, 32},
  {"random_3",                      sc_random_3,                      1, 32},
  {"random_4",                      sc_random_4,                      1, 32},
  {"bad_random_data",               bad_random_data,                  0, 32},
  {"bad_random_snoop",              bad_random_snoop,                 0, 32},
  {"bad_retry_grant_unfinished",    sc_retry_grant,                   0, 32},
  {"bad_victim_unanswered",         bad_victim_unanswered,            0, 32},
  {"bad_commit_entry",              bad_commit_entry,                 0, 32},
  {"bad_stale_data",                bad_stale_data,                   0, 32},
  {"bad_data_before_acks",          bad_data_before_acks,             0, 32},
  {"bad_second_owner",              bad_second_owner,                 0, 32},
  {"bad_missing_poison",            bad_missing_poison,               0, 32},
  {"bad_grant_order",               bad_grant_order,                  0, 32},
  {"bad_retry_credited",            bad_retry_credited,               0, 32},
  {"bad_in_flight_at_end",          bad_in_flight_at_end,             0, 32},
  {"bad_memory_write",              bad_memory_write,                 0, 32},
  {"bad_snoop_target",              bad_snoop_target,                 0, 32},
  {"bad_commit_while_busy",         bad_commit_while_busy,            0, 32},
  {"bad_atomic_result",             bad_atomic_result,                0, 32},
  {"bad_forward_data",              bad_forward_data,                 0, 32},
  {"bad_phantom_delivery",          bad_phantom_delivery,             0, 32},
  {"bad_cleanunique_comp",          bad_cleanunique_comp_without_copy, 0, 32},
  {"bad_missing_victim",            bad_missing_victim,               0, 32},
  {"bad_agent_store_in_s",          bad_agent_store_in_s,             0, 32},
  {"bad_second_request_on_line",    bad_second_request_on_line,       0, 32},
  {"bad_fresh_credit",              bad_fresh_credit,                 0, 32},
  {"bad_evict_dirty",               bad_evict_dirty,                  0, 32},
  {"bad_tid_reuse",                 bad_tid_reuse,                    0, 32},
  {"bad_forward_txn",               bad_forward_txn,                  0, 32},
  {"bad_readunique_state_s",        bad_readunique_state_s,           0, 32},
  {"bad_too_many_requests",         bad_too_many_requests,            0, 32},
  {"bad_victim_busy_line",          bad_victim_busy_line,             0, 32},
  {"bad_fenced_without_notice",     bad_fenced_without_notice,        0, 32},
  {"bad_stray_unannounced",         bad_stray_unannounced,            0, 32},
  {"bad_stray_expected",            bad_stray_expected,               0, 32},
  {"bad_stray_answered",            bad_stray_answered,               0, 32},
  {"bad_stray_missing",             bad_stray_missing,                0, 32},
  {"io_read_memory",                sc_io_read_memory,                1, 32},
  {"io_read_copy",                  sc_io_read_copy,                  1, 32},
  {"io_reads_in_ar_order",          sc_io_reads_in_ar_order,          1, 32},
  {"io_quiet_read_before_copy",     sc_io_quiet_read_before_copy,     1, 32},
  {"io_quiet_read_half_agrees",     sc_io_quiet_read_half_agrees,     1, 32},
  {"io_copies_shift",               sc_io_copies_shift,               1, 32},
  {"bad_io_copy_out_of_order",      bad_io_copy_out_of_order,         0, 32},
  {"io_copy_past_quiet_reads",      sc_io_copy_past_quiet_reads,      1, 32},
  {"io_full_write_shared",          sc_io_full_write_shared,          1, 32},
  {"io_partial_dirty",              sc_io_partial_dirty,              1, 32},
  {"io_quiet_write",                sc_io_quiet_write,                1, 32},
  {"io_fenced_and_crossing",        sc_io_fenced_and_crossing,        1, 32},
  {"io_write_before_evict",         sc_io_write_before_evict,         1, 32},
  {"io_write_overtakes_request",    sc_io_write_overtakes_request,    1, 32},
  {"io_write_before_atomic",        sc_io_write_before_atomic,        1, 32},
  {"io_write_before_atomic_miss",   sc_io_write_before_atomic_miss,   1, 32},
  {"io_write_tracker_reused",       sc_io_write_tracker_reused,       1, 32},
  {"bad_io_write_tracker_reused",   bad_io_write_tracker_reused,      0, 32},
  {"bad_io_write_before_atomic_miss", bad_io_write_before_atomic_miss, 0, 32},
  {"io_lookup_first_request",       sc_io_lookup_first_request,       1, 32},
  {"io_same_id_unseen",             sc_io_same_id_unseen,             1, 32},
  {"bad_io_same_id_unseen_data",    bad_io_same_id_unseen_data,       0, 32},
  {"bad_io_stale_read",             bad_io_stale_read,                0, 32},
  {"bad_io_read_order",             bad_io_read_order,                0, 32},
  {"bad_io_copy_twice",             bad_io_copy_twice,                0, 32},
  {"bad_io_copy_past_owned_read",   bad_io_copy_past_owned_read,      0, 32},
  {"bad_io_b_before_acks",          bad_io_b_before_acks,             0, 32},
  {"bad_io_same_id_order",          bad_io_same_id_order,             0, 32},
  {"bad_io_overtaken_stale",        bad_io_overtaken_stale,           0, 32},
  {"stash_accept_forward",          sc_stash_accept_forward,          1, 32},
  {"stash_hit_declined",            sc_stash_hit_declined,            1, 32},
  {"stash_poisoned_merge",          sc_stash_poisoned_merge,          1, 32},
  {"stash_read_error_b_first",      sc_stash_read_error_b_first,      1, 32},
  {"stash_hit_as_request",          sc_stash_hit_as_request,          1, 32},
  {"stash_read_error_release_first", sc_stash_read_error_release_first, 1, 32},
  {"stash_stray_ack",               sc_stash_stray_ack,               1, 32},
  {"stash_disabled",                sc_stash_disabled,                1, 32},
  {"stash_same_id",                 sc_stash_same_id,                 1, 32},
  {"lp64_stash_accept_forward",     sc_stash_accept_forward,          1, 64},
  {"bad_stash_no_release",          bad_stash_no_release,             0, 32},
  {"bad_stash_data_poisoned",       bad_stash_data_poisoned,          0, 32},
  {"bad_stash_data_read_error",     bad_stash_data_read_error,        0, 32},
  {"bad_stash_release_unpoisoned",  bad_stash_release_unpoisoned,     0, 32},
  {"bad_stash_disabled_commit",     bad_stash_disabled_commit,        0, 32},
  {"bad_stash_accept_with_request", bad_stash_accept_with_request,    0, 32},
  {"bad_stash_data_value",          bad_stash_data_value,             0, 32},
  {"bad_stash_count",               bad_stash_count,                  0, 32},
  {"qos_class_retry",               sc_qos_class_retry,               1, 32},
  {"qos_map_window",                sc_qos_map_window,                1, 32},
  {"qos_grants_two_classes",        sc_qos_grants_two_classes,        1, 32},
  {"qos_grant_order_reserved",      sc_qos_grant_order_reserved,      1, 32},
  {"qos_credit_fault",              sc_qos_credit_fault,              1, 32},
  {"qos_credit_wrong_class",        sc_qos_credit_wrong_class,        1, 32},
  {"qos_arqos",                     sc_qos_arqos,                     1, 32},
  {"qos_part_writes",               sc_qos_part_writes,               1, 32},
  {"qos_limit_raised",              sc_qos_limit_raised,              1, 32},
  {"lp64_qos_class_retry",          sc_qos_class_retry,               1, 64},
  {"bad_qos_retry_class",           bad_qos_retry_class,              0, 32},
  {"bad_qos_grant_order_in_class",  bad_qos_grant_order_in_class,     0, 32},
  {"bad_qos_grant_order_reserved",  bad_qos_grant_order_reserved,     0, 32},
  {"bad_qos_credit_no_grant",       bad_qos_credit_no_grant,          0, 32},
  {"bad_qos_credit_served",         bad_qos_credit_served,            0, 32},
  {"bad_qos_error_spend",           bad_qos_error_spend,              0, 32},
  {"bad_qos_error_spend_reused",    bad_qos_error_spend_reused,       0, 32},
  {"bad_qos_arqos",                 bad_qos_arqos,                    0, 32},
  {"bad_qos_part_accepted",         bad_qos_part_accepted,            0, 32},
  {"bad_qos_part_refused",          bad_qos_part_refused,             0, 32},
  {"bad_qos_over_limit",            bad_qos_over_limit,               0, 32},
  {"bad_qos_retry_count",           bad_qos_retry_count,              0, 32},
  {"bad_qos_held_written",          bad_qos_held_written,             0, 32}
};

int main(int argc, char **argv) {
  int wrong = 0;
  int n = (int)(sizeof scenarios / sizeof scenarios[0]);
  const char *only = NULL;
  for (int i = 1; i < argc; i++) {
    if (strcmp(argv[i], "-v") == 0) {
      verbose = 1;
    } else if (strncmp(argv[i], "seed=", 5) == 0) {
      int seed = atoi(argv[i] + 5);
      hkm_init(32, seed, verbose);
      hkm_slice(SLICE);
      cyc = 300;
      errs = 0;
      random_run((uint64_t)seed * 7919u, 0);
      tick();
      errs += hkm_final(cyc);
      printf("seed %d: %lld errors\n", seed, errs);
      return errs != 0;
    } else if (strncmp(argv[i], "seeds=", 6) == 0) {
      // Sweep of random legal traffic, and of each fault, over many seeds
      int count = atoi(argv[i] + 6);
      for (int seed = 1; seed <= count; seed++) {
        for (int fault = 0; fault <= 2; fault++) {
          hkm_init(32, seed, verbose);
          hkm_slice(SLICE);
          cyc = 300;
          errs = 0;
          random_run((uint64_t)seed * 7919u, fault);
          tick();
          errs += hkm_final(cyc);
          if ((errs == 0) != (fault == 0 || !R.fault_done)) {
            printf("WRONG seed %d fault %d: %lld errors\n", seed, fault, errs);
            wrong++;
          }
        }
      }
      printf("%s: %d wrong verdicts over %d seeds\n", wrong ? "SWEEP FAILED" : "SWEEP PASSED", wrong, count);
      return wrong ? 1 : 0;
    } else {
      only = argv[i];
    }
  }
  for (int i = 0; i < n; i++) {
    const scenario_t *s = &scenarios[i];
    long long counted;
    if (only && strcmp(only, s->name) != 0) continue;
    home = s->agents ? s->agents : 32;
    agent_w = home > 32 ? 6 : 5;
    hkm_init(home, 1, verbose);
    hkm_slice(SLICE);
    cyc = 300;
    errs = 0;
    s->run();
    tick();
    errs += hkm_final(cyc);
    counted = hkm_stat(HKM_STAT_ERRORS);
    if (counted != errs) {
      printf("WRONG %s: returned %lld errors, counted %lld\n", s->name, errs, counted);
      wrong++;
    } else if ((errs == 0) != s->legal) {
      printf("WRONG %s: %s sequence gave %lld errors\n", s->name, s->legal ? "legal" : "illegal", errs);
      wrong++;
    } else {
      printf("ok    %-32s %s, %lld errors\n", s->name, s->legal ? "legal" : "illegal", errs);
    }
    if (verbose) hkm_report();
  }
  printf("%s: %d wrong verdicts\n", wrong ? "SELF-TEST FAILED" : "SELF-TEST PASSED", wrong);
  return wrong ? 1 : 0;
}
