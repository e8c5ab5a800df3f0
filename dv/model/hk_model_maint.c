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
    {"HK_ID_VERSION", HK_ID_VERSION_MASK << 4 | HK_ID_VERSION_VALUE, 0x000FF002u},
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
