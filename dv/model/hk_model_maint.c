// ============================================================================
// hk_model_maint.c  Range clean, sweep and register header checks
// ============================================================================

#define HKM_INTERNAL
#include "hk_model.h"

#include <stdlib.h>
#include <string.h>

#if defined(__has_include)
#if __has_include("../../sw/hk_regs.h")
#include "../../sw/hk_regs.h"
#define HKM_HAVE_REGS 1
#endif
#endif

// ---- Walk state ------------------------------------------------------------------
enum { WALK_NONE = 0, WALK_RANGE = 1, WALK_SWEEP = 2 };

// A line the filter held when the command was written
typedef struct {
  int line;
  int left;
  int walk_recall;
  int atomic;
  int released;
  long long need;
} mt_item;

typedef struct {
  int       set;
  int       stamp;
  int       line;
} mt_fence;

typedef struct {
  int        kind;
  int        clear;
  uint64_t   first;
  uint64_t   last;
  long long  start_cycle;
  mt_item   *items;
  int        n_items;
  int        cap_items;
  int       *item_of;
  int        cap_item_of;
  long long *posted;
  long long *written;
  int        cap_count;
  mt_fence  *fences;
  int        n_fences;
  int        cap_fences;
  int        stamp;
  long long  walk_recalls;
  long long  ambiguous;
  int        atomic_line;
  long long  moves;
  long long  left_by_agents;
  long long  recalled_at_done;
  long long  cached_at_done;
  long long  fences_cleared;
} mt_state;

static mt_state mt;

// Set while a walk recall is being applied, so a filter victim is never taken
// for one
static int from_walk;

void hkm_maint_reset(void) {
  free(mt.items);
  free(mt.item_of);
  free(mt.posted);
  free(mt.written);
  free(mt.fences);
  memset(&mt, 0, sizeof mt);
}

// Per-line tables grow with the model's line table
static void grow(int line) {
  int cap = mt.cap_count;
  if (line < cap) return;
  while (cap <= line) cap = cap ? cap * 2 : 1024;
  mt.posted = (long long *)realloc(mt.posted, (size_t)cap * sizeof *mt.posted);
  mt.written = (long long *)realloc(mt.written, (size_t)cap * sizeof *mt.written);
  mt.item_of = (int *)realloc(mt.item_of, (size_t)cap * sizeof *mt.item_of);
  for (int i = mt.cap_count; i < cap; i++) {
    mt.posted[i] = 0;
    mt.written[i] = 0;
    mt.item_of[i] = -1;
  }
  mt.cap_count = cap;
  mt.cap_item_of = cap;
}

static mt_item *item(int line) {
  grow(line);
  return mt.item_of[line] >= 0 ? &mt.items[mt.item_of[line]] : NULL;
}

static int in_scope(int line) {
  uint64_t addr = hkm_line_addr(line);
  if (mt.kind == WALK_NONE) return 0;
  if (hkm.slice >= 0 && (int)(addr & 0xf) != hkm.slice) return 0;
  if (mt.kind == WALK_SWEEP) return 1;
  return addr >= mt.first && addr <= mt.last;
}

// ---- Hooks from the home rules ------------------------------------------------------

// A recall that leaves the filter without an install in the same write
int hkm_maint_recall_allowed(int line) {
  return from_walk && in_scope(line);
}

static int walk_recall(hkm_event *e) {
  int ok;
  from_walk = 1;
  ok = hkm_home_victim(e);
  from_walk = 0;
  return ok;
}

void hkm_maint_recall_taken(int line) {
  mt_item *it = item(line);
  mt.walk_recalls++;
  if (mt.atomic_line == line) mt.ambiguous++;
  if (it) {
    it->walk_recall = 1;
    it->atomic = mt.atomic_line == line;
    it->released = 0;
  }
  mt.atomic_line = -1;
}

void hkm_maint_recall_released(int line) {
  mt_item *it = item(line);
  if (it && it->walk_recall && !it->released) {
    it->released = 1;
    it->need = mt.posted[line];
  }
}

void hkm_maint_left(int line) {
  mt_item *it = item(line);
  if (it) it->left = 1;
}

void hkm_maint_posted(int line) {
  grow(line);
  mt.posted[line]++;
}

void hkm_maint_written(int line, int count) {
  grow(line);
  mt.written[line] += count;
}

// The design stamps a fence when a pass first finds the error, and the model
// stamps it when the testbench announces the upset. Tests therefore let a
// pass find each upset before the next FLUSH_DONE write.
void hkm_maint_fenced(int line) {
  mt_fence *f;
  if (mt.n_fences == mt.cap_fences) {
    mt.cap_fences = mt.cap_fences ? mt.cap_fences * 2 : 16;
    mt.fences = (mt_fence *)realloc(mt.fences, (size_t)mt.cap_fences * sizeof *mt.fences);
  }
  f = &mt.fences[mt.n_fences++];
  f->set = hkm_set_of(line);
  f->stamp = mt.stamp;
  f->line = line;
}

// During a walk, a commit of I that a waiting Atomic would explain is taken
// as the walk's recall. Both snoop every holder, and if it was the Atomic, its
// later miss writes the same line, which replaces the recall's write.
int hkm_maint_atomic_or_walk(const hkm_htxn *t) {
  if (t->op != OP_ATOMIC || !in_scope(t->line)) return 0;
  mt.atomic_line = t->line;
  return 1;
}

// A commit of state I that no waiting request explains is a walk recall
int hkm_maint_walk_commit(hkm_event *e) {
  int line = hkm_line_get(e->line);
  if (e->state != DIR_I || !in_scope(line)) return 0;
  return walk_recall(e);
}

// The commit was taken for a waiting request whose decision also leaves the
// line I, and the recall's first SnpInv shows it was the walk's recall. The
// request goes back to waiting and the recall takes its place.
int hkm_maint_snoop_fix(const hkm_event *e) {
  int line = hkm_line_get(e->h.addr >> 6);
  hkm_line *ln = &hkm.lines[line];
  int ti = e->h.htid < HKM_NUM_TRK ? hkm.tid_map[e->h.htid] : -1;
  hkm_htxn *t;
  hkm_event v;
  if (e->h.op != OP_SNP_INV || ti < 0 || !in_scope(line)) return 0;
  t = &hkm.tx[ti];
  if (t->kind != K_REQ || t->state != H_ACTIVE || t->line != line || ln->active != ti) return 0;
  if (t->resp_sent || t->ack_wait || t->snp_todo != t->d.snp_to || t->applied) return 0;
  if (t->d.entry.st != DIR_I || !t->d.changed || t->pre.st == DIR_I) return 0;

  hkm.tid_map[t->tid] = -1;
  t->tid = -1;
  t->state = H_PENDING;
  memset(&t->d, 0, sizeof t->d);
  t->snp_todo = 0;
  t->compack_wait = 0;
  t->wdata_wait = 0;
  ln->active = -1;
  ln->dir = t->pre;
  hkm.set_count[hkm_set_of(line)]++;
  hkm.stat[HKM_STAT_COMMITS]--;

  memset(&v, 0, sizeof v);
  v.kind = EV_COMMIT;
  v.cycle = hkm.cycle;
  v.line = ln->addr;
  v.state = DIR_I;
  v.tid = (int)e->h.htid;
  mt.moves++;
  hkm_trace("home takes the commit on line %llx as the walk's recall, agent %d txn %d waits again",
            (unsigned long long)ln->addr, t->agent, t->txn);
  return walk_recall(&v);
}

// Writes still queued in the model that memory already holds. Two queued
// writes of the same value cannot be told apart, so the write buffer may have
// sent them as one.
int hkm_maint_pending_same(int line) {
  hkm_line *ln = &hkm.lines[line];
  for (int i = 0; i < ln->n_pw; i++) {
    if (!ln->pw[i].known || ln->pw[i].poison != ln->phys_poison ||
        !hkm_val_eq(&ln->pw[i].val, &ln->phys)) {
      return 0;
    }
  }
  return 1;
}

// ---- Testbench calls -------------------------------------------------------------------

int hkm_maint_walk(int cycle, int kind, long long first, long long last, int clear) {
  int errors = hkm_cycle(cycle);
  free(mt.items);
  mt.items = NULL;
  mt.n_items = 0;
  mt.cap_items = 0;
  for (int i = 0; i < mt.cap_item_of; i++) mt.item_of[i] = -1;
  mt.kind = kind;
  mt.clear = clear;
  mt.first = (uint64_t)first;
  mt.last = (uint64_t)last;
  mt.start_cycle = cycle;
  mt.walk_recalls = 0;
  mt.ambiguous = 0;
  mt.atomic_line = -1;
  mt.moves = 0;
  mt.left_by_agents = 0;
  mt.recalled_at_done = 0;
  mt.cached_at_done = 0;
  for (int l = 0; l < hkm.n_lines; l++) {
    mt_item *it;
    if (hkm.lines[l].dir.st == DIR_I || !in_scope(l)) continue;
    if (mt.n_items == mt.cap_items) {
      mt.cap_items = mt.cap_items ? mt.cap_items * 2 : 256;
      mt.items = (mt_item *)realloc(mt.items, (size_t)mt.cap_items * sizeof *mt.items);
    }
    grow(l);
    it = &mt.items[mt.n_items];
    memset(it, 0, sizeof *it);
    it->line = l;
    mt.item_of[l] = mt.n_items++;
  }
  hkm_trace("walk %d starts over %d held lines", kind, mt.n_items);
  return errors;
}

// A set the walk visits
static int visited(int set) {
  if (mt.kind == WALK_SWEEP) return 1;
  if (mt.last < mt.first) return 0;
  if (hkm.slice >= 0) {
    uint64_t lo = mt.first;
    uint64_t hi = mt.last;
    uint64_t count = 0;
    // Lines of this slice in the range, up to one per set
    uint64_t a = lo + (uint64_t)((hkm.slice - (int)(lo & 0xf)) & 0xf);
    if (a > hi) return 0;
    count = (hi - a) / 16 + 1;
    if (count >= HKM_NUM_SETS) return 1;
    for (uint64_t k = 0; k < count; k++) {
      if ((int)(((a + 16 * k) >> 4) & (HKM_NUM_SETS - 1)) == set) return 1;
    }
  }
  return 0;
}

int hkm_maint_walk_done(int cycle, int fence_met, int cleared) {
  long long before;
  char seen[200];
  int expect_met = 0;
  int expect_cleared = 0;
  before = hkm.errors + hkm_cycle(cycle);
  hkm.cycle = cycle;

  // Fences: a sweep with CLEAR clears those stamped before the latest flush
  for (int i = 0; i < mt.n_fences;) {
    mt_fence *f = &mt.fences[i];
    if (!visited(f->set)) {
      i++;
      continue;
    }
    if (mt.kind == WALK_SWEEP && mt.clear && f->stamp != mt.stamp) {
      hkm_line *ln = &hkm.lines[f->line];
      expect_cleared = 1;
      hkm.fenced[f->set]--;
      ln->lost = 0;
      mt.fences_cleared++;
      mt.fences[i] = mt.fences[--mt.n_fences];
      continue;
    }
    expect_met = 1;
    i++;
  }
  if (fence_met != expect_met) {
    snprintf(seen, sizeof seen, "FENCE_MET=%d", fence_met);
    hkm_error("walk status", expect_met ? "FENCE_MET=1 (a visited set holds a fence)"
                                        : "FENCE_MET=0 (no visited set holds a fence)", seen);
  }
  if (cleared != expect_cleared) {
    snprintf(seen, sizeof seen, "CLEARED=%d", cleared);
    hkm_error("walk status", expect_cleared ? "CLEARED=1" : "CLEARED=0", seen);
  }

  // Every line held at the command left the filter, and a walk recall of it
  // ended with its dirty data in memory
  for (int i = 0; i < mt.n_items; i++) {
    mt_item *it = &mt.items[i];
    uint64_t addr = hkm_line_addr(it->line);
    if (!it->left) {
      snprintf(seen, sizeof seen, "line %llx held since the command", (unsigned long long)addr);
      hkm_error("walk done", "every line held at the command recalled", seen);
      continue;
    }
    if (it->walk_recall) {
      mt.recalled_at_done++;
      // A recall that a waiting Atomic's commit explains as well may be that
      // Atomic, which the walk does not wait for
      if (it->atomic && !it->released) continue;
      if (!it->released) {
        snprintf(seen, sizeof seen, "recall of line %llx still waiting for answers",
                 (unsigned long long)addr);
        hkm_error("walk done", "every recall of the walk ended", seen);
      } else if (mt.written[it->line] < it->need && !hkm_maint_pending_same(it->line)) {
        snprintf(seen, sizeof seen, "line %llx with %lld of %lld writes in memory",
                 (unsigned long long)addr, mt.written[it->line], it->need);
        hkm_error("walk done", "the recalled dirty data in memory", seen);
      }
    } else {
      mt.left_by_agents++;
    }
    if (hkm.lines[it->line].dir.st != DIR_I) mt.cached_at_done++;
  }
  printf("MODEL WALK kind=%d held=%d walk_recalls=%lld (%lld as likely Atomics) recalled=%lld "
         "dropped_by_agents=%lld cached_again=%lld moved=%lld fences_cleared=%lld\n",
         mt.kind, mt.n_items, mt.walk_recalls, mt.ambiguous, mt.recalled_at_done, mt.left_by_agents,
         mt.cached_at_done, mt.moves, mt.fences_cleared);
  mt.kind = WALK_NONE;
  return (int)(hkm.errors - before);
}

int hkm_maint_flush(int cycle) {
  int errors = hkm_cycle(cycle);
  mt.stamp++;
  return errors;
}

// Walk figures: 0 lines held at the command, 1 walk recalls, 2 lines recalled
// by the walk, 3 lines dropped by their agents first, 4 walk recalls that a
// waiting Atomic would also explain
long long hkm_maint_count(int id) {
  switch (id) {
    case 0:  return mt.n_items;
    case 1:  return mt.walk_recalls;
    case 2:  return mt.recalled_at_done;
    case 3:  return mt.left_by_agents;
    case 4:  return mt.ambiguous;
    default: return -1;
  }
}

// ---- Register header -----------------------------------------------------------------
// The software header against the register tables of the specification. The
// result is the number of differences, or -1 when the header is missing.
int hkm_maint_regs_check(void) {
#ifdef HKM_HAVE_REGS
  int bad = 0;
  struct {
    const char   *name;
    unsigned long header;
    unsigned long spec;
  } rows[] = {
    {"HK_ID", HK_ID, 0x000},
    {"HK_CONFIG", HK_CONFIG, 0x004},
    {"HK_SCRUB_CTRL", HK_SCRUB_CTRL, 0x010},
    {"HK_SCRUB_INTERVAL", HK_SCRUB_INTERVAL, 0x014},
    {"HK_SCRUB_STATUS", HK_SCRUB_STATUS, 0x018},
    {"HK_WALK_START_LO", HK_WALK_START_LO, 0x020},
    {"HK_WALK_START_HI", HK_WALK_START_HI, 0x024},
    {"HK_WALK_END_LO", HK_WALK_END_LO, 0x028},
    {"HK_WALK_END_HI", HK_WALK_END_HI, 0x02C},
    {"HK_WALK_CMD", HK_WALK_CMD, 0x030},
    {"HK_WALK_STATUS", HK_WALK_STATUS, 0x034},
    {"HK_WALK_PROGRESS", HK_WALK_PROGRESS, 0x038},
    {"HK_WALK_RECALLS", HK_WALK_RECALLS, 0x03C},
    {"HK_FENCE_SEQ", HK_FENCE_SEQ, 0x040},
    {"HK_FLUSH_DONE", HK_FLUSH_DONE, 0x044},
    {"HK_ERR_STATUS", HK_ERR_STATUS, 0x080},
    {"HK_ERR_ENABLE", HK_ERR_ENABLE, 0x084},
    {"HK_ERR_QUEUE", HK_ERR_QUEUE, 0x088},
    {"HK_ERR_POP", HK_ERR_POP, 0x08C},
    {"HK_ERR_CLEAR", HK_ERR_CLEAR, 0x090},
    {"HK_ERR_HEAD_INFO", HK_ERR_HEAD_INFO, 0x0A0},
    {"HK_ERR_HEAD_ADDR_LO", HK_ERR_HEAD_ADDR_LO, 0x0A4},
    {"HK_ERR_HEAD_ADDR_HI", HK_ERR_HEAD_ADDR_HI, 0x0A8},
    {"HK_ERR_HEAD_CODE", HK_ERR_HEAD_CODE, 0x0AC},
    {"HK_ERR_COUNT(0)", HK_ERR_COUNT(0), 0x0C0},
    {"HK_ERR_COUNT(6)", HK_ERR_COUNT(6), 0x0D8},
    {"HK_STASH_CTRL", HK_STASH_CTRL, 0x050},
    {"HK_STASH_ACCEPTED", HK_STASH_ACCEPTED, 0x054},
    {"HK_STASH_DECLINED", HK_STASH_DECLINED, 0x058},
    {"HK_STASH_DROPPED", HK_STASH_DROPPED, 0x05C},
    {"HK_ID_MAGIC", HK_ID_MAGIC_MASK >> HK_ID_MAGIC_SHIFT << 16 | HK_ID_MAGIC_VALUE, 0xFFFF484Eu},
#if defined(HK_QOS_MAP) && defined(HK_QOS_PART) && defined(HK_QOS_HELD) && defined(HK_QOS_CTRL) && \
    defined(HK_QOS_RETRY)
    {"HK_ID_VERSION", HK_ID_VERSION_MASK << 4 | HK_ID_VERSION_VALUE, 0x000FF003u},
    {"HK_QOS_MAP", HK_QOS_MAP, 0x100},
    {"HK_QOS_PART(0)", HK_QOS_PART(0), 0x110},
    {"HK_QOS_PART(3)", HK_QOS_PART(3), 0x11C},
    {"HK_QOS_HELD", HK_QOS_HELD, 0x120},
    {"HK_QOS_CTRL", HK_QOS_CTRL, 0x124},
    {"HK_QOS_RETRY(0)", HK_QOS_RETRY(0), 0x130},
    {"HK_QOS_RETRY(3)", HK_QOS_RETRY(3), 0x13C},
#else
    {"HK_ID_VERSION", HK_ID_VERSION_MASK << 4 | HK_ID_VERSION_VALUE, 0x000FF002u},
#endif
    {"HK_ID_VARIANT", HK_ID_VARIANT_MASK << 8 | HK_VARIANT_FM32 << 4 | HK_VARIANT_LP64, 0x101u},
    {"HK_CONFIG_LOG_DEPTH", HK_CONFIG_LOG_DEPTH_MASK, 0xF0000000u},
    {"HK_CONFIG_RECALL_TRK", HK_CONFIG_RECALL_TRK_MASK, 0x0F000000u},
    {"HK_CONFIG_TRACKERS", HK_CONFIG_TRACKERS_MASK, 0x00FF0000u},
    {"HK_CONFIG_SET_BITS", HK_CONFIG_SET_BITS_MASK, 0x0000F000u},
    {"HK_CONFIG_WAYS", HK_CONFIG_WAYS_MASK, 0x00000F00u},
    {"HK_CONFIG_AGENTS", HK_CONFIG_AGENTS_MASK, 0x000000FFu},
    {"HK_SCRUB_CTRL_ENABLE", HK_SCRUB_CTRL_ENABLE_MASK, 0x1u},
    {"HK_SCRUB_INTERVAL_CYCLES", HK_SCRUB_INTERVAL_CYCLES_MASK, 0x00FFFFFFu},
    {"HK_SCRUB_INTERVAL_MIN", HK_SCRUB_INTERVAL_MIN, 16u},
    {"HK_SCRUB_STATUS_ROUNDS", HK_SCRUB_STATUS_ROUNDS_MASK, 0xFFFF0000u},
    {"HK_SCRUB_STATUS_NEXT_SET", HK_SCRUB_STATUS_NEXT_SET_MASK, 0x000007FFu},
    {"HK_WALK_ADDR_LO_MASK", HK_WALK_ADDR_LO_MASK, 0xFFFFFFC0u},
    {"HK_WALK_ADDR_HI_MASK", HK_WALK_ADDR_HI_MASK, 0x0000FFFFu},
    {"HK_WALK_CMD", HK_WALK_CMD_RANGE | HK_WALK_CMD_SWEEP << 4 | HK_WALK_CMD_CLEAR << 8, 0x421u},
    {"HK_WALK_STATUS bits", HK_WALK_STATUS_BUSY | HK_WALK_STATUS_DONE | HK_WALK_STATUS_FENCE_MET |
                            HK_WALK_STATUS_CLEARED | HK_WALK_STATUS_LINE_MODE, 0x4Fu},
    {"HK_WALK_STATUS_OP", HK_WALK_STATUS_OP_MASK | HK_WALK_OP_SWEEP << 8 | HK_WALK_OP_RANGE << 12,
     0x1230u},
    {"HK_WALK_PROGRESS_SET", HK_WALK_PROGRESS_SET_MASK, 0x7FFu},
    {"HK_WALK_RECALLS_COUNT", HK_WALK_RECALLS_COUNT_MASK, 0x00FFFFFFu},
    {"HK_FENCE_SEQ_FLUSHED", HK_FENCE_SEQ_FLUSHED_MASK, 0xFFFF0000u},
    {"HK_FENCE_SEQ_CURRENT", HK_FENCE_SEQ_CURRENT_MASK, 0x0000FFFFu},
    {"HK_ERR_CLASS codes", HK_ERR_CLASS_CORR | HK_ERR_CLASS_UNCORR << 4 | HK_ERR_CLASS_MEM_RD << 8 |
                           HK_ERR_CLASS_MEM_WR << 12 | HK_ERR_CLASS_POISON << 16 |
                           HK_ERR_CLASS_PROTO << 20 | HK_ERR_CLASS_FENCE << 24, 0x06543210u},
    {"HK_ERR_NUM_CLASSES", HK_ERR_NUM_CLASSES, 7u},
    {"HK_ERR_CLASS_ALL", HK_ERR_CLASS_ALL, 0x7Fu},
    {"HK_PROTO codes", HK_PROTO_OPCODE | HK_PROTO_SLICE << 4 | HK_PROTO_OWNER << 8 |
                       HK_PROTO_STRAY << 12 | HK_PROTO_SENDER << 16, 0x43210u},
    {"HK_ERR_QUEUE_OVERFLOW", HK_ERR_QUEUE_OVERFLOW_MASK, 0xFFFF0000u},
    {"HK_ERR_QUEUE_COUNT", HK_ERR_QUEUE_COUNT_MASK, 0x0000000Fu},
    {"HK_ERR_LOG_DEPTH", HK_ERR_LOG_DEPTH, 8u},
    {"HK_ERR_CLEAR", HK_ERR_CLEAR_OVERFLOW | HK_ERR_CLEAR_COUNTERS_MASK, 0x0001007Fu},
    {"HK_ERR_HEAD_INFO flags", HK_ERR_HEAD_INFO_VALID | HK_ERR_HEAD_INFO_SRC_VALID |
                               HK_ERR_HEAD_INFO_LOC_VALID, 0xE0000000u},
    {"HK_ERR_HEAD_INFO_SET", HK_ERR_HEAD_INFO_SET_MASK, 0x07FF0000u},
    {"HK_ERR_HEAD_INFO_WAY", HK_ERR_HEAD_INFO_WAY_MASK, 0x00000F00u},
    {"HK_ERR_HEAD_INFO_DETAIL", HK_ERR_HEAD_INFO_DETAIL_MASK, 0x00000070u},
    {"HK_ERR_HEAD_INFO_CLASS", HK_ERR_HEAD_INFO_CLASS_MASK, 0x00000007u},
    {"HK_ERR_HEAD_ADDR_LO_MASK", HK_ERR_HEAD_ADDR_LO_MASK, 0xFFFFFFC0u},
    {"HK_ERR_HEAD_ADDR_HI_MASK", HK_ERR_HEAD_ADDR_HI_MASK, 0x0000FFFFu},
    {"HK_ERR_HEAD_CODE_SRC", HK_ERR_HEAD_CODE_SRC_MASK, 0x00FF0000u},
    {"HK_ERR_HEAD_CODE_SYNDROME", HK_ERR_HEAD_CODE_SYNDROME_MASK, 0x000000FFu},
    {"HK_ERR_COUNT_MASK", HK_ERR_COUNT_MASK, 0x0000FFFFu},
    {"HK_STASH_CTRL bits", HK_STASH_CTRL_ENABLE | HK_STASH_CTRL_CLEAR << 4, 0x21u},
    {"HK_STASH_COUNT_MASK", HK_STASH_COUNT_MASK, 0x0000FFFFu},
  };
  // Every mask must agree with its shift
  struct {
    const char   *name;
    unsigned long mask;
    unsigned long shift;
  } fields[] = {
    {"HK_ID_MAGIC", HK_ID_MAGIC_MASK, HK_ID_MAGIC_SHIFT},
    {"HK_ID_VERSION", HK_ID_VERSION_MASK, HK_ID_VERSION_SHIFT},
    {"HK_CONFIG_LOG_DEPTH", HK_CONFIG_LOG_DEPTH_MASK, HK_CONFIG_LOG_DEPTH_SHIFT},
    {"HK_CONFIG_RECALL_TRK", HK_CONFIG_RECALL_TRK_MASK, HK_CONFIG_RECALL_TRK_SHIFT},
    {"HK_CONFIG_TRACKERS", HK_CONFIG_TRACKERS_MASK, HK_CONFIG_TRACKERS_SHIFT},
    {"HK_CONFIG_SET_BITS", HK_CONFIG_SET_BITS_MASK, HK_CONFIG_SET_BITS_SHIFT},
    {"HK_CONFIG_WAYS", HK_CONFIG_WAYS_MASK, HK_CONFIG_WAYS_SHIFT},
    {"HK_SCRUB_STATUS_ROUNDS", HK_SCRUB_STATUS_ROUNDS_MASK, HK_SCRUB_STATUS_ROUNDS_SHIFT},
    {"HK_WALK_STATUS_OP", HK_WALK_STATUS_OP_MASK, HK_WALK_STATUS_OP_SHIFT},
    {"HK_FENCE_SEQ_FLUSHED", HK_FENCE_SEQ_FLUSHED_MASK, HK_FENCE_SEQ_FLUSHED_SHIFT},
    {"HK_ERR_QUEUE_OVERFLOW", HK_ERR_QUEUE_OVERFLOW_MASK, HK_ERR_QUEUE_OVERFLOW_SHIFT},
    {"HK_ERR_HEAD_INFO_SET", HK_ERR_HEAD_INFO_SET_MASK, HK_ERR_HEAD_INFO_SET_SHIFT},
    {"HK_ERR_HEAD_INFO_WAY", HK_ERR_HEAD_INFO_WAY_MASK, HK_ERR_HEAD_INFO_WAY_SHIFT},
    {"HK_ERR_HEAD_INFO_DETAIL", HK_ERR_HEAD_INFO_DETAIL_MASK, HK_ERR_HEAD_INFO_DETAIL_SHIFT},
    {"HK_ERR_HEAD_CODE_SRC", HK_ERR_HEAD_CODE_SRC_MASK, HK_ERR_HEAD_CODE_SRC_SHIFT},
  };
  for (size_t i = 0; i < sizeof rows / sizeof rows[0]; i++) {
    if (rows[i].header == rows[i].spec) continue;
    printf("REGS header %s is 0x%lx, the specification gives 0x%lx\n", rows[i].name,
           rows[i].header, rows[i].spec);
    bad++;
  }
  for (size_t i = 0; i < sizeof fields / sizeof fields[0]; i++) {
    if (fields[i].mask != 0 && ((fields[i].mask >> fields[i].shift) & 1u)) continue;
    printf("REGS header %s mask 0x%lx does not start at its shift %lu\n", fields[i].name,
           fields[i].mask, fields[i].shift);
    bad++;
  }
  printf("REGS header checked: %zu values, %zu fields, %d differences\n",
         sizeof rows / sizeof rows[0], sizeof fields / sizeof fields[0], bad);
  return bad;
#else
  printf("REGS the software register header was not found\n");
  return -1;
#endif
}

// ============================================================================
// QoS registers, memory QoS and QoS statistics
// ============================================================================

enum {
  R_QOS_MAP   = 0x100,
  R_QOS_PART  = 0x110,
  R_QOS_HELD  = 0x120,
  R_QOS_CTRL  = 0x124,
  R_QOS_RETRY = 0x130
};

#define QOS_CTRL_CLEAR   0x100u
#define QOS_CTRL_MEM_QOS 0xfu
#define QOS_RETRY_MAX    0xffff
#define QOS_MEM_WINDOW   4096
#define QOS_CLEAR_SLACK  64

void hkm_qos_init(void) {
  hkm_qos_model *q = &hkm.qos;
  hkm_qos_regs *r;
  q->cap_regs = 16;
  q->regs = (hkm_qos_regs *)calloc((size_t)q->cap_regs, sizeof *q->regs);
  q->n_regs = 1;
  r = &q->regs[0];
  r->cycle = -(1LL << 40);
  for (int c = 0; c < HKM_NUM_CLS; c++) r->limit[c] = HKM_GEN_TRK;
  q->gq_cap = hkm.num_agents * HKM_MAX_AGENT_REQ;
  for (int c = 0; c < HKM_NUM_CLS; c++) {
    q->gq[c] = (hkm_gq_entry *)calloc((size_t)q->gq_cap, sizeof *q->gq[c]);
  }
  q->clear_cycle = -(1LL << 40);
  q->ub_cycle = -1;
}

const hkm_qos_regs *hkm_qos_now(void) {
  return &hkm.qos.regs[hkm.qos.n_regs - 1];
}

static unsigned map_class(uint32_t map, int qos) {
  return (map >> (2 * (qos & 0xf))) & 3u;
}

// The map a request accepted in this cycle takes: that of every write whose
// access ended in an earlier cycle
uint32_t hkm_qos_map_at(long long cycle) {
  uint32_t map = hkm.qos.regs[0].map;
  for (int i = 0; i < hkm.qos.n_regs && hkm.qos.regs[i].cycle < cycle; i++) map = hkm.qos.regs[i].map;
  return map;
}

// Classes a request accepted in cycle accept may have: the map at its
// acceptance or that of any later write
int hkm_qos_class_set(int qos, long long accept) {
  int mask = 1 << map_class(hkm_qos_map_at(accept), qos);
  for (int i = 0; i < hkm.qos.n_regs; i++) {
    if (hkm.qos.regs[i].cycle >= accept) mask |= 1 << map_class(hkm.qos.regs[i].map, qos);
  }
  return mask;
}

static hkm_qos_regs *regs_push(int cycle) {
  hkm_qos_model *q = &hkm.qos;
  if (q->n_regs == q->cap_regs) {
    q->cap_regs *= 2;
    q->regs = (hkm_qos_regs *)realloc(q->regs, (size_t)q->cap_regs * sizeof *q->regs);
  }
  q->regs[q->n_regs] = q->regs[q->n_regs - 1];
  q->regs[q->n_regs].cycle = cycle;
  return &q->regs[q->n_regs++];
}

// A QOS_PARTc write is refused for a zero limit, a reserve above the limit, a
// limit above the general trackers or reserves summing past their maximum.
static int part_refused(int c, unsigned value) {
  int limit = (int)((value >> 16) & 0x3f);
  int reserve = (int)(value & 0x3f);
  int sum = reserve;
  const hkm_qos_regs *r = hkm_qos_now();
  for (int d = 0; d < HKM_NUM_CLS; d++) {
    if (d != c) sum += r->reserve[d];
  }
  return limit == 0 || reserve > limit || limit > HKM_GEN_TRK || sum > HKM_RESERVE_SUM;
}

static int is_qos_reg(int addr) {
  return addr == R_QOS_MAP || (addr >= R_QOS_PART && addr < R_QOS_PART + 4 * HKM_NUM_CLS) ||
         addr == R_QOS_HELD || addr == R_QOS_CTRL ||
         (addr >= R_QOS_RETRY && addr < R_QOS_RETRY + 4 * HKM_NUM_CLS);
}

// Quiet: no transaction live, no I/O burst open, nothing in flight and no
// event for 16 cycles, so every count the registers hold has settled
static int qos_idle(int cycle) {
  if (hkm.in_flight != 0 || hkm.last_event > cycle - 16 || hkm_io_open() != 0) return 0;
  for (int i = 0; i < hkm.n_ev; i++) {
    if (hkm.ev[i].cycle > cycle - 16) return 0;
  }
  for (int i = 0; i < hkm.cap_tx; i++) {
    if (hkm.tx[i].state != H_FREE) return 0;
  }
  return 1;
}

static void reg_mismatch(const char *name, int cycle, unsigned want, unsigned seen_value) {
  char w[48];
  char s[96];
  snprintf(w, sizeof w, "%s=%08x", name, want);
  snprintf(s, sizeof s, "%s=%08x in cycle %d", name, seen_value, cycle);
  hkm_error("QoS register read", w, s);
}

static void qos_read(int cycle, int addr, unsigned value) {
  hkm_qos_model *q = &hkm.qos;
  const hkm_qos_regs *r = hkm_qos_now();
  char name[24];
  if (addr == R_QOS_MAP) {
    if (value != r->map) reg_mismatch("QOS_MAP", cycle, r->map, value);
  } else if (addr >= R_QOS_PART && addr < R_QOS_PART + 4 * HKM_NUM_CLS) {
    int c = (addr - R_QOS_PART) / 4;
    unsigned want = (unsigned)r->limit[c] << 16 | (unsigned)r->reserve[c];
    snprintf(name, sizeof name, "QOS_PART%d", c);
    if (value != want) reg_mismatch(name, cycle, want, value);
  } else if (addr == R_QOS_CTRL) {
    if (value != (unsigned)r->mem_qos) reg_mismatch("QOS_CTRL", cycle, (unsigned)r->mem_qos, value);
  } else if (addr == R_QOS_HELD) {
    unsigned want = 0;
    if (!qos_idle(cycle)) return;
    // Idle: only grants promised and not yet spent are held
    for (int c = 0; c < HKM_NUM_CLS; c++) {
      int held = 0;
      for (int a = 0; a < hkm.num_agents; a++) held += q->unspent[a][c];
      want |= (unsigned)held << (8 * c);
    }
    if (value != want) reg_mismatch("QOS_HELD", cycle, want, value);
  } else if (addr >= R_QOS_RETRY && addr < R_QOS_RETRY + 4 * HKM_NUM_CLS) {
    int c = (addr - R_QOS_RETRY) / 4;
    long long hi = q->retries_after_clear[c];
    long long lo = hi - q->retries_near_clear[c];
    if (!qos_idle(cycle)) return;
    if (hi > QOS_RETRY_MAX) hi = QOS_RETRY_MAX;
    if (lo > QOS_RETRY_MAX) lo = QOS_RETRY_MAX;
    if ((long long)value < lo || (long long)value > hi) {
      char w[96];
      char s[64];
      snprintf(w, sizeof w, "QOS_RETRY%d between %lld and %lld", c, lo, hi);
      snprintf(s, sizeof s, "%u in cycle %d", value, cycle);
      hkm_error("QoS register read", w, s);
    }
  }
}

int hkm_qos_apb(int cycle, int write, int addr, int data, int err) {
  long long before = hkm.errors;
  unsigned value = (unsigned)data;
  char seen[96];
  if (!is_qos_reg(addr)) return 0;
  hkm.cycle = cycle;

  if (write && addr >= R_QOS_PART && addr < R_QOS_PART + 4 * HKM_NUM_CLS) {
    int c = (addr - R_QOS_PART) / 4;
    int refused = part_refused(c, value);
    if (refused != err) {
      snprintf(seen, sizeof seen, "QOS_PART%d write of %08x %s", c, value, err ? "refused" : "accepted");
      hkm_error("QoS partition write", refused ? "PSLVERR" : "no PSLVERR", seen);
    }
    if (!err) {
      hkm_qos_regs *r = regs_push(cycle);
      r->limit[c] = (int)((value >> 16) & 0x3f);
      r->reserve[c] = (int)(value & 0x3f);
      hkm_trace("QOS_PART%d reserve %d limit %d", c, r->reserve[c], r->limit[c]);
    }
    return (int)(hkm.errors - before);
  }
  // QOS_HELD and QOS_RETRYc are read-only: a write is refused
  if (write && (addr == R_QOS_HELD || addr >= R_QOS_RETRY)) {
    if (!err) {
      snprintf(seen, sizeof seen, "write of %08x to read-only 0x%03x accepted", value, addr);
      hkm_error("QoS register access", "PSLVERR", seen);
    }
    return (int)(hkm.errors - before);
  }
  if (err) {
    snprintf(seen, sizeof seen, "PSLVERR on a %s of 0x%03x", write ? "write" : "read", addr);
    hkm_error("QoS register access", "no PSLVERR", seen);
    return (int)(hkm.errors - before);
  }
  if (!write) {
    qos_read(cycle, addr, value);
  } else if (addr == R_QOS_MAP) {
    hkm_qos_regs *r = regs_push(cycle);
    r->map = value;
    hkm_trace("QOS_MAP %08x", value);
  } else if (addr == R_QOS_CTRL) {
    hkm_qos_regs *r = regs_push(cycle);
    r->mem_qos = (int)(value & QOS_CTRL_MEM_QOS);
    if (value & QOS_CTRL_CLEAR) {
      hkm.qos.clear_cycle = cycle;
      for (int c = 0; c < HKM_NUM_CLS; c++) {
        hkm.qos.retries_after_clear[c] = 0;
        hkm.qos.retries_near_clear[c] = 0;
      }
    }
  }
  return (int)(hkm.errors - before);
}

int hkm_apb_err(int cycle, int write, int addr, int data) {
  return hkm_qos_apb(cycle, write, addr, data, 1);
}

// A Retry of class c left the home: counted, and marked as one that may
// have been counted before a CLEAR that ended shortly before it
void hkm_qos_retry_counted(int c) {
  hkm_qos_model *q = &hkm.qos;
  q->retries[c]++;
  q->retries_after_clear[c]++;
  if (hkm.cycle <= q->clear_cycle + QOS_CLEAR_SLACK) q->retries_near_clear[c]++;
}

// ---- Memory QoS -------------------------------------------------------------------
void hkm_qos_released(int line, int qos, long long start) {
  hkm_line *ln = &hkm.lines[line];
  int k = ln->qh_next;
  ln->qh_qos[k] = (int8_t)qos;
  ln->qh_start[k] = start;
  ln->qh_end[k] = hkm.cycle;
  ln->qh_next = (k + 1) % 16;
}

// MEM_QOS values in effect at some cycle from from to now
static int mem_qos_fits(int qos, long long from) {
  const hkm_qos_model *q = &hkm.qos;
  int in_effect = q->regs[0].mem_qos;
  for (int i = 0; i < q->n_regs; i++) {
    if (q->regs[i].cycle < from) {
      in_effect = q->regs[i].mem_qos;
    } else if (q->regs[i].mem_qos == qos) {
      return 1;
    }
  }
  return in_effect == qos;
}

// Every memory read or write carries the QoS value of a transaction on its
// line: a live one, one that left the line lately (writes wait in the write
// buffer), or MEM_QOS for a recall
int hkm_qos_mem_check(hkm_event *e) {
  int line = hkm_line_get(e->line);
  hkm_line *ln = &hkm.lines[line];
  int qos = e->state;
  char seen[160];
  hkm.qos.stat[HKM_QS_MEM]++;
  for (int i = 0; i < hkm.cap_tx; i++) {
    hkm_htxn *t = &hkm.tx[i];
    if (t->state == H_FREE || t->line != line) continue;
    if (t->kind == K_RECALL ? mem_qos_fits(qos, t->accept_cycle - 4) : t->qos == qos) return 1;
  }
  if (hkm_io_qos_on_line(line, qos)) return 1;
  for (int k = 0; k < 16; k++) {
    if (ln->qh_end[k] == 0 && ln->qh_start[k] == 0) continue;
    if (ln->qh_end[k] < hkm.cycle - QOS_MEM_WINDOW) continue;
    if (ln->qh_qos[k] < 0 ? mem_qos_fits(qos, ln->qh_start[k] - 4) : ln->qh_qos[k] == qos) return 1;
  }
  snprintf(seen, sizeof seen, "%sQOS=%d for line %llx", e->where ? "AW" : "AR", qos,
           (unsigned long long)ln->addr);
  hkm_error("memory QoS", "the QoS value of a transaction on the line, or MEM_QOS for a recall", seen);
  return 1;
}

int hkm_mem_qos(int cycle, int write, long long line, int qos) {
  hkm_event *e = hkm_event_add(EV_MEM_QOS, cycle);
  e->line = (uint64_t)line;
  e->where = write != 0;
  e->state = qos;
  return 0;
}

// ---- QoS statistics -----------------------------------------------------------------
static const char *const qos_stat_names[HKM_QS_COUNT] = {
  "retries_class0", "retries_class1", "retries_class2", "retries_class3",
  "grants_class0", "grants_class1", "grants_class2", "grants_class3",
  "max_retry_wait_cycles_class0", "max_retry_wait_cycles_class1",
  "max_retry_wait_cycles_class2", "max_retry_wait_cycles_class3",
  "max_grant_to_resend_class0", "max_grant_to_resend_class1",
  "max_grant_to_resend_class2", "max_grant_to_resend_class3",
  "max_tracker_life_class0", "max_tracker_life_class1",
  "max_tracker_life_class2", "max_tracker_life_class3",
  "max_tracker_life", "max_grant_to_resend", "credit_errors", "credit_error_spends",
  "memory_qos_checked"
};

long long hkm_qos_stat(int id) {
  return (id >= 0 && id < HKM_QS_COUNT) ? hkm.qos.stat[id] : 0;
}

const char *hkm_qos_stat_name(int id) {
  return (id >= 0 && id < HKM_QS_COUNT) ? qos_stat_names[id] : "";
}
