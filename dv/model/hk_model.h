// ============================================================================
// hk_model.h  Transaction-level reference model and refinement checker
// ============================================================================

#ifndef HK_MODEL_H
#define HK_MODEL_H

#include <stddef.h>
#include <stdint.h>

// svdpi.h comes with the simulator. A plain C build (the self-test) defines
// HKM_NO_SVDPI or simply has no svdpi.h on its include path.
#if defined(HKM_NO_SVDPI)
#define HKM_HAVE_SVDPI 0
#elif defined(__has_include)
#if __has_include("svdpi.h")
#define HKM_HAVE_SVDPI 1
#else
#define HKM_HAVE_SVDPI 0
#endif
#else
#define HKM_HAVE_SVDPI 1
#endif

#if HKM_HAVE_SVDPI
#include "svdpi.h"
#else
typedef uint32_t svBitVecVal;
#endif

#ifdef __cplusplus
extern "C" {
#endif

// ---- Testbench calls ---------------------------------------------------------
// Every int result is the number of errors found by that call. Events are
// queued and checked by hkm_cycle, so most event calls return 0. The sharers
// of hkm_commit are the entry's raw sharer field, which the model decodes for
// the variant that num_agents selects (FM32 up to 32 agents, LP64 above).
void hkm_init(int num_agents, int seed, int verbose);
int  hkm_flit(int cycle, int where, int src_node, int dst_node,
              const svBitVecVal *hdr, const svBitVecVal *data);
int  hkm_store(int cycle, int agent, long long line, const svBitVecVal *value);
int  hkm_commit(int cycle, long long line, int state, const svBitVecVal *sharers,
                int owner, int tid);
int  hkm_victim(int cycle, long long line, int tid);
int  hkm_mem_read(int cycle, long long line, const svBitVecVal *value, int poison);
int  hkm_mem_write(int cycle, long long line, const svBitVecVal *value, int poison);
int  hkm_cycle(int cycle);
int  hkm_final(int cycle);

// ---- Optional calls ------------------------------------------------------------
// Slice strap of the block. Without it the slice is taken from the first commit.
void hkm_slice(int slice_id);
// An uncorrectable error was injected into the filter way that holds line (or
// into an empty way of line's set, when the model holds no entry for line).
int  hkm_fence(int cycle, long long line);
// The agent sends, in this cycle, a response or data message to the home that
// no tracker expects. The home must drop it without a change of state.
int  hkm_expect_agent_fault(int cycle, int agent);

// ---- Maintenance walks ----------------------------------------------------------
// A range clean (kind 1, lines first to last) or sweep (kind 2) was started in
// this cycle; done checks it at WALK_STATUS.DONE with the status bits seen.
int       hkm_maint_walk(int cycle, int kind, long long first, long long last, int clear);
int       hkm_maint_walk_done(int cycle, int fence_met, int cleared);
int       hkm_maint_flush(int cycle);
long long hkm_maint_count(int id);
int       hkm_maint_regs_check(void);
// ---- I/O port --------------------------------------------------------------------
// Handshakes seen at the I/O slave. W beats belong to the AW bursts in order.
// qos is the operation's ARQOS or AWQOS.
int  hkm_io_ar(int cycle, int id, long long addr, int len, int size, int burst, int lock, int qos);
// stash_valid and stash_target are the AWUSER fields of the write.
int  hkm_io_aw(int cycle, int id, long long addr, int len, int size, int burst, int lock,
               int stash_valid, int stash_target, int qos);
int  hkm_io_w(int cycle, const svBitVecVal *data, const svBitVecVal *strb, int last);
int  hkm_io_r(int cycle, int id, const svBitVecVal *data, int resp, int last);
int  hkm_io_b(int cycle, int id, int resp);

// ---- Register port ---------------------------------------------------------------
// An APB transfer that completed without PSLVERR. Writes of STASH_CTRL set the
// model's ENABLE and clear its counts; reads of the stash registers are checked.
int  hkm_apb(int cycle, int write, int addr, int data);
// An APB transfer that ended with PSLVERR. The QoS partition registers refuse
// some writes, and the model checks which.
int  hkm_apb_err(int cycle, int write, int addr, int data);

// ---- Memory QoS -------------------------------------------------------------------
// An AR (write 0) or AW (write 1) handshake at the memory port with its
// ARQOS or AWQOS.
int  hkm_mem_qos(int cycle, int write, long long line, int qos);

// ---- Statistics ----------------------------------------------------------------
enum {
  HKM_STAT_COMMITS,
  HKM_STAT_DUP_COMMITS,
  HKM_STAT_SILENT_LOOKUPS,
  HKM_STAT_VICTIMS,
  HKM_STAT_RETRIES,
  HKM_STAT_GRANTS,
  HKM_STAT_CREDITED,
  HKM_STAT_GRANT_BEFORE_RETRY,
  HKM_STAT_MAX_RETRY_WAIT,
  HKM_STAT_MAX_GRANT_QUEUE,
  HKM_STAT_RS_MISS,
  HKM_STAT_RS_SHARED,
  HKM_STAT_RS_FORWARD,
  HKM_STAT_RU_MISS,
  HKM_STAT_RU_SHARED,
  HKM_STAT_RU_FORWARD,
  HKM_STAT_CU_HIT,
  HKM_STAT_CU_AS_RU,
  HKM_STAT_WB_OWNER,
  HKM_STAT_WB_OWNER_DIRTY,
  HKM_STAT_WB_SHARER,
  HKM_STAT_WB_STALE,
  HKM_STAT_EVICT,
  HKM_STAT_EVICT_STALE,
  HKM_STAT_ATOMIC,
  HKM_STAT_OWNER_ERROR,
  HKM_STAT_BAD_REQUEST,
  HKM_STAT_FENCED_MISS,
  HKM_STAT_FWD_TO_PENDING_DROP,
  HKM_STAT_INV_TO_PENDING_DROP,
  HKM_STAT_COMPACK_BEFORE_FWDACK,
  HKM_STAT_ACKS_BEFORE_RESP,
  HKM_STAT_DIRTY_SNOOP_DATA,
  HKM_STAT_POISONED_RESP,
  HKM_STAT_MEM_READ_ERRORS,
  HKM_STAT_MEM_WRITES,
  HKM_STAT_COALESCED_WRITES,
  HKM_STAT_STORES,
  HKM_STAT_DROPPED_STRAYS,
  HKM_STAT_FLITS,
  HKM_STAT_MAX_RULES_PER_CYCLE,
  HKM_STAT_MAX_IN_FLIGHT,
  HKM_STAT_COARSE_CONVERSIONS,
  HKM_STAT_POINTER_RETURNS,
  HKM_STAT_COARSE_INVALIDATIONS,
  HKM_STAT_COARSE_ATOMICS,
  HKM_STAT_COARSE_RECALLS,
  HKM_STAT_CU_COARSE,
  HKM_STAT_EVICT_COARSE,
  HKM_STAT_WB_COARSE,
  HKM_STAT_COARSE_ACKS_BEFORE_DATA,
  HKM_STAT_MAX_ACKS,
  HKM_STAT_ERRORS,
  HKM_STAT_COUNT
};

// Current value of one statistic, and its printable name.
long long   hkm_stat(int id);
const char *hkm_stat_name(int id);
// Completions on its line that a request waited behind after its first Retry,
// the largest seen so far (the fairness figure).
int         hkm_max_retry_wait(void);
// Sequence number of the transaction that holds the lookup of a line, -1 when
// none does. Agent requests count from 1 and I/O entries carry 0.
long long   hkm_lookup_seq(long long line);
// One line per nonzero statistic.
void        hkm_report(void);

#ifdef __cplusplus
}
#endif

// ============================================================================
// Model internals, shared by the model's own source files only
// ============================================================================
#ifdef HKM_INTERNAL

#include <stdio.h>

// ---- Protocol codes ----------------------------------------------------------
enum {
  OP_NONE             = 0x00,
  OP_READ_SHARED      = 0x01,
  OP_READ_UNIQUE      = 0x02,
  OP_CLEAN_UNIQUE     = 0x03,
  OP_WRITE_BACK       = 0x04,
  OP_EVICT            = 0x05,
  OP_ATOMIC           = 0x06,
  OP_SNP_RESP         = 0x08,
  OP_FWD_ACK          = 0x09,
  OP_COMP_ACK         = 0x0a,
  OP_STASH_ACK        = 0x0b,
  OP_SNP_RESP_DATA    = 0x0c,
  OP_FWD_ACK_DATA     = 0x0d,
  OP_WRITE_DATA       = 0x0e,
  OP_COMP             = 0x10,
  OP_COMP_DBID        = 0x11,
  OP_RETRY            = 0x12,
  OP_CREDIT_GRANT     = 0x13,
  OP_SNP_INV          = 0x14,
  OP_SNP_FWD_SHARED   = 0x15,
  OP_SNP_FWD_UNIQUE   = 0x16,
  OP_SNP_COPY         = 0x17,
  OP_COMP_DATA        = 0x18,
  OP_ATOMIC_RESULT    = 0x19,
  OP_STASH_DATA       = 0x1a,
  OP_FWD_DATA         = 0x1c
};

enum { ST_I = 0, ST_S = 1, ST_E = 2, ST_M = 3 };
enum { DIR_I = 0, DIR_S = 1, DIR_E = 2 };

enum {
  ATOM_ADD  = 0,
  ATOM_SWAP = 1,
  ATOM_CAS  = 2,
  ATOM_SMIN = 3,
  ATOM_SMAX = 4,
  ATOM_UMIN = 5,
  ATOM_UMAX = 6
};

#define HKM_MAX_AGENTS    64
#define HKM_MAX_AGENT_REQ 8
#define HKM_NUM_TRK       64
#define HKM_NUM_SETS      2048
#define HKM_WAYS          12
#define HKM_NUM_TXN       256
#define HKM_NUM_CLS       4
#define HKM_NUM_QOS       16
#define HKM_GEN_TRK       56
#define HKM_RESERVE_SUM   52

// Cycles from a request's acceptance to its commit, at the least
#define HKM_COMMIT_MIN    5

// ---- Values and headers -------------------------------------------------------
// A line value: word w holds bytes 8w..8w+7, so beat 0 is words 0 to 3.
typedef struct {
  uint64_t w[8];
} hkm_val;

typedef struct {
  unsigned op;
  unsigned src;
  unsigned dst;
  unsigned txn;
  unsigned htid;
  uint64_t addr;
  unsigned fwd_id;
  unsigned fwd_txn;
  unsigned state;
  unsigned atom_op;
  unsigned beat;
  unsigned poison;
  unsigned qos;
  unsigned cls;
  unsigned credit;
  unsigned err;
} hkm_hdr;

// sh holds the agents the entry names (every agent of a set group in coarse
// mode). LP64 pointer mode also keeps the slot of each sharer, agent + 1 or 0
// for a free slot.
#define HKM_SLOTS 4

typedef struct {
  int      st;
  uint64_t sh;
  int      owner;
  int      coarse;
  uint8_t  slot[HKM_SLOTS];
} hkm_entry;

// ---- Agents ----------------------------------------------------------------------
// Per agent and line: the usable state, the copy kept for snoops while a drop
// is pending, and the value either one holds.
typedef struct {
  uint8_t st;
  uint8_t ret;
  uint8_t poison;
  int16_t txn;
  hkm_val val;
} hkm_copy;

enum { AR_FREE, AR_SENT, AR_RETRIED, AR_ANSWERED };

typedef struct {
  int       status;
  int       op;
  int       line;
  uint64_t  addr;
  int       credit;
  int       injected;
  long long retry_seq;
  int       retried_once;
  int       first_retry_lookups;
  long long first_retry_cycle;
  int       qos;
  int       cls;
} hkm_areq;

// A message an agent owes: a snoop answer, CompAck or WriteData.
typedef struct {
  int      op;
  int      dst;
  int      txn;
  int      htid;
  int      line;
  int      state;
  int      poison;
  int      has_data;
  int      done_txn;
  hkm_val  val;
} hkm_owe;

typedef struct {
  hkm_areq  req[HKM_NUM_TXN];
  int       outstanding;
  int       unspent[HKM_NUM_CLS];
  long long retry_seq;
  hkm_owe  *owe;
  int       n_owe;
  int       cap_owe;
} hkm_agent;

// ---- Messages in flight ---------------------------------------------------------
typedef struct {
  int       used;
  int       src;
  int       dst;
  hkm_hdr   h;
  int       nbeats;
  unsigned  sent;
  unsigned  deliv;
  uint64_t  data[2][4];
  int       has_exp;
  int       exp_any;
  uint64_t  exp[2][4];
  int       line;
  int       tx;
  int       prev;
  int       next;
  long long cycle;
  int       fault;
} hkm_msg;

// ---- Home transactions ------------------------------------------------------------
enum { K_REQ, K_RECALL, K_BAD, K_IO };
enum { H_FREE, H_PENDING, H_MUSTRETRY, H_ACTIVE };

enum {
  D_NONE,
  D_RS_MISS,
  D_RS_SHARED,
  D_RS_FWD,
  D_RU_MISS,
  D_RU_SHARED,
  D_RU_FWD,
  D_CU_HIT,
  D_WB_OWNER,
  D_WB_SHARER,
  D_WB_STALE,
  D_EV_HOLDER,
  D_EV_STALE,
  D_AT_MISS,
  D_AT_HIT,
  D_OWNER_ERR,
  D_FENCED_READ,
  D_FENCED_ATOMIC,
  D_RECALL
};

typedef struct {
  int       dec;
  int       cu_as_ru;
  int       changed;
  int       needs_way;
  hkm_entry entry;
  int       snp_op;
  uint64_t  snp_to;
  int       resp_op;
  int       resp_state;
  int       resp_err;
  int       resp_after_acks;
  int       compack;
  int       fwdack;
  int       wdata;
} hkm_dec;

typedef struct {
  int       kind;
  int       state;
  int       line;
  int       op;
  int       agent;
  int       txn;
  int       credit;
  int       lenient;
  uint64_t  addr;
  unsigned  atom_op;
  uint64_t  opnd[2];
  int       tid;
  long long accept_cycle;
  long long seq;
  long long looked_cycle;
  hkm_entry pre;
  int       qprev;
  int       qnext;
  hkm_dec   d;
  uint64_t  snp_todo;
  uint64_t  ack_wait;
  int       resp_sent;
  int       resp_beats;
  int       compack_wait;
  int       fwdack_wait;
  int       wdata_wait;
  int       fwd_owner;
  int       dirty;
  int       dirty_poison;
  hkm_val   dirty_val;
  int       applied;
  hkm_val   at_base;
  uint64_t  at_old;
  int       at_poison;
  int       at_known;
  int       mem_read_seen;
  int       io;
  long long retry_cause;

  // QoS value and class; a class of -1 is not fixed yet (map window)
  int       qos;
  int       cls;
  int       credit_err;
  long long acq_lb;
  int       cls_mask;
  int       cls_regs;

  // Stashing write: its phase, target, the line it sends, the write's
  // sequence number on the I/O port, and whether its way was fenced
  int       stash_phase;
  int       stash_target;
  int       stash_rec;
  int       stash_known;
  hkm_val   stash_val;
  long long stash_seq;
  int       stash_fenced;
} hkm_htxn;

// ---- Lines ----------------------------------------------------------------------
typedef struct {
  hkm_val val;
  int     poison;
  int     known;
} hkm_pw;

typedef struct {
  uint64_t  addr;
  hkm_entry dir;
  int       lost;
  hkm_val   mem;
  int       mem_poison;
  int       mem_known;
  hkm_val   phys;
  int       phys_poison;
  int       phys_written;
  int       phys_cover;
  hkm_val   cur;
  int       cur_known;
  hkm_pw   *pw;
  int       n_pw;
  int       cap_pw;
  int       rd_err_credit;
  int       qhead;
  int       qtail;
  int       active;
  int       lookups;
  int       mhead;
  hkm_copy *cp;

  // QoS values of the transactions that left the line last, for the memory
  // port check; a recall records -1 (QOS_CTRL.MEM_QOS)
  int8_t    qh_qos[16];
  long long qh_start[16];
  long long qh_end[16];
  int       qh_next;
} hkm_line;

// ---- Queued events ------------------------------------------------------------------
enum {
  EV_FENCE,
  EV_STORE,
  EV_DELIVER,
  EV_AGENT_SEND,
  EV_ACCEPT,
  EV_HOME_SEND,
  EV_COMMIT,
  EV_VICTIM,
  EV_MEM_READ,
  EV_MEM_WRITE,
  EV_IO_IN,
  EV_IO_OUT,
  EV_MEM_QOS,
  EV_KINDS
};

typedef struct {
  int       kind;
  long long cycle;
  int       where;
  int       src;
  int       dst;
  hkm_hdr   h;
  uint64_t  data[4];
  int       agent;
  uint64_t  line;
  hkm_val   val;
  int       poison;
  int       state;
  uint64_t  sh;
  int       owner;
  int       tid;
} hkm_event;

// ---- Deliberate agent faults ---------------------------------------------------------
#define HKM_MAX_FAULTS 64

typedef struct {
  long long cycle;
  int       agent;
} hkm_fault;

// ---- QoS classes and partition ------------------------------------------------------
// Register values after each accepted write, stamped with the last cycle of
// the write's access
typedef struct {
  long long cycle;
  uint32_t  map;
  int       reserve[HKM_NUM_CLS];
  int       limit[HKM_NUM_CLS];
  int       mem_qos;
} hkm_qos_regs;

// A grant queue entry: the Retry's agent, txn, port cycle and age
typedef struct {
  int       agent;
  int       txn;
  long long cycle;
  long long seq;
  long long accept;
} hkm_gq_entry;

#define HKM_UB_RING 1024

// QoS statistics, four per class where named so
enum {
  HKM_QS_RETRIES     = 0,
  HKM_QS_GRANTS      = 4,
  HKM_QS_WAIT        = 8,
  HKM_QS_G2R         = 12,
  HKM_QS_LIFE        = 16,
  HKM_QS_MAX_LIFE    = 20,
  HKM_QS_MAX_G2R     = 21,
  HKM_QS_CREDIT_ERR  = 22,
  HKM_QS_CREDIT_PAID = 23,
  HKM_QS_MEM         = 24,
  HKM_QS_COUNT       = 25
};

typedef struct {
  hkm_qos_regs *regs;
  int           n_regs;
  int           cap_regs;

  hkm_gq_entry *gq[HKM_NUM_CLS];
  int           gq_cap;
  int           gq_head[HKM_NUM_CLS];
  int           gq_len[HKM_NUM_CLS];
  long long     retry_seq;

  // Grants sent to each agent in each class and not yet spent, with the
  // port cycle of each for the resend time
  int           unspent[HKM_MAX_AGENTS][HKM_NUM_CLS];
  long long     grant_cycle[HKM_MAX_AGENTS][HKM_NUM_CLS][16];
  long long     grant_accept[HKM_MAX_AGENTS][HKM_NUM_CLS][16];
  int           grant_head[HKM_MAX_AGENTS][HKM_NUM_CLS];

  // Retries sent per class, in total and after the last CLEAR
  long long     retries[HKM_NUM_CLS];
  long long     retries_after_clear[HKM_NUM_CLS];
  long long     retries_near_clear[HKM_NUM_CLS];
  long long     clear_cycle;

  // Upper bound of the trackers held by each class's agent requests, per
  // cycle, and the model releases still inside the slack window
  int           ub[HKM_NUM_CLS][HKM_UB_RING];
  int           gsent[HKM_NUM_CLS][HKM_UB_RING];
  long long     ub_cycle;
  int           rel_n[HKM_NUM_CLS];
  int           held_dirty;
  int           part_set;
  int           over_limit[HKM_NUM_CLS];
  long long    *rel[HKM_NUM_CLS];
  int           rel_cap[HKM_NUM_CLS];

  long long     stat[HKM_QS_COUNT];
} hkm_qos_model;

// ---- Whole model ----------------------------------------------------------------------
typedef struct {
  int        num_agents;
  int        agent_w;
  int        home;
  int        verbose;
  int        seed;
  long long  cycle;
  long long  errors;
  int        slice;

  hkm_line  *lines;
  int        n_lines;
  int        cap_lines;
  int       *hash;
  int        hash_cap;

  hkm_agent *agents;

  hkm_msg   *msgs;
  int        n_msgs;
  int        cap_msgs;
  int        free_msg;
  int        in_flight;

  hkm_htxn  *tx;
  int        cap_tx;
  int        free_tx;
  int        tid_map[HKM_NUM_TRK];
  int        home_req[HKM_MAX_AGENTS][HKM_NUM_TXN];

  long long  accept_seq;
  long long  last_event;

  int        fenced[HKM_NUM_SETS];
  int        set_count[HKM_NUM_SETS];
  int        installs[HKM_NUM_SETS];
  int        touched_sets[64];
  int        n_touched_sets;

  hkm_event *ev;
  int        n_ev;
  int        cap_ev;

  hkm_fault  faults[HKM_MAX_FAULTS];
  int        n_faults;

  hkm_qos_model qos;

  char       why[512];
  long long  stat[HKM_STAT_COUNT];
} hkm_model;

extern hkm_model hkm;

// ---- Shared helpers ------------------------------------------------------------------
void        hkm_error(const char *rule, const char *expected, const char *seen);
void        hkm_field(const char *rule, const char *name, unsigned long long want,
                      unsigned long long seen);
void        hkm_trace(const char *fmt, ...);
void        hkm_why(const char *fmt, ...);
int         hkm_line_get(uint64_t addr_line);
hkm_copy   *hkm_copy_of(int agent, int line);
uint64_t    hkm_line_addr(int line);
const char *hkm_op_name(int op);
const char *hkm_state_name(int st);
void        hkm_val_initial(uint64_t addr_line, hkm_val *v);
int         hkm_val_eq(const hkm_val *a, const hkm_val *b);
int         hkm_beat_eq(const hkm_val *v, int beat, const uint64_t *data);
void        hkm_val_str(const hkm_val *v, char *buf, size_t len);
void        hkm_beat_str(const uint64_t *data, char *buf, size_t len);
int         hkm_nbeats(int op);
uint64_t    hkm_all_agents(void);
int         hkm_popcount(uint64_t x);

int         hkm_msg_new(int src, int dst, const hkm_hdr *h, int line);
int         hkm_msg_sent(int src, int dst, const hkm_hdr *h, int line, const uint64_t *data);
int         hkm_msg_find(int src, int dst, const hkm_hdr *h, int beat, int want_sent,
                         const uint64_t *data);
void        hkm_msg_free(int m);

void        hkm_check_swmr(int line, const char *rule);
void        hkm_check_cover(int line, const char *rule);

// Agent rules
int         hkm_agent_send(hkm_event *e);
int         hkm_agent_deliver(hkm_event *e);
int         hkm_agent_store(hkm_event *e);
int         hkm_agent_fault(hkm_event *e);
void        hkm_agent_final(void);

// Home rules
int         hkm_home_accept(hkm_event *e);
int         hkm_home_send(hkm_event *e);
int         hkm_home_commit(hkm_event *e);
void        hkm_commit_check(const hkm_event *e);
int         hkm_home_victim(hkm_event *e);
int         hkm_home_mem_read(hkm_event *e);
int         hkm_home_mem_write(hkm_event *e);
int         hkm_home_fence(hkm_event *e);
void        hkm_home_final(void);
void        hkm_home_end_cycle(void);
int         hkm_set_of(int line);

// Walk hooks (hk_model_maint.c)
void        hkm_maint_reset(void);
int         hkm_maint_recall_allowed(int line);
void        hkm_maint_recall_taken(int line);
void        hkm_maint_recall_released(int line);
void        hkm_maint_left(int line);
void        hkm_maint_posted(int line);
void        hkm_maint_written(int line, int count);
void        hkm_maint_fenced(int line);
int         hkm_maint_walk_commit(hkm_event *e);
int         hkm_maint_atomic_or_walk(const hkm_htxn *t);
int         hkm_maint_pending_same(int line);
int         hkm_maint_snoop_fix(const hkm_event *e);
hkm_event  *hkm_event_add(int kind, int cycle);

// Home entry points for the I/O rules
int         hkm_tx_new(void);
void        hkm_tx_claim(int ti, int tid);
void        hkm_tx_release(int ti);
int         hkm_tx_waiting(int ti);
void        hkm_tx_unbind(int ti);
uint64_t    hkm_entry_holders(const hkm_entry *e);
void        hkm_entry_write(int line, const hkm_entry *e);
void        hkm_entry_text(const hkm_entry *e, char *buf, size_t len);
void        hkm_post_write(int line, const hkm_val *v, int poison, int known);

// Stash rules (hk_model_stash.c)
enum { SP_NONE, SP_LOOKED, SP_DATA, SP_ACK, SP_RELEASE, SP_DONE };
enum { SO_OPEN, SO_ACCEPTED, SO_DECLINED, SO_DROPPED };
void        hkm_stash_init(void);
int         hkm_stash_enabled_at(long long cycle);
int         hkm_stash_open(long long aw_cycle);
void        hkm_stash_resolve(int rec, int outcome);
int         hkm_stash_hold(int ti);
int         hkm_stash_data(hkm_event *e);
void        hkm_stash_ack(int a, const hkm_hdr *h, int line);
int         hkm_stash_expects(int a, const hkm_hdr *h, int line);
int         hkm_stash_commit(int line, const hkm_entry *seen, int tid);
int         hkm_io_open(void);
void        hkm_stash_fenced(int line);
void        hkm_stash_final(void);
long long   hkm_stash_stat(int id);
const char *hkm_stash_stat_name(int id);

// QoS rules (hk_model_home.c and hk_model_maint.c)
void        hkm_qos_init(void);
uint32_t    hkm_qos_map_at(long long cycle);
int         hkm_qos_class_set(int qos, long long accept);
const hkm_qos_regs *hkm_qos_now(void);
int         hkm_qos_mem_check(hkm_event *e);
int         hkm_qos_apb(int cycle, int write, int addr, int data, int err);
void        hkm_qos_retry_counted(int c);
void        hkm_qos_released(int line, int qos, long long start);
long long   hkm_qos_stat(int id);
const char *hkm_qos_stat_name(int id);
int         hkm_io_qos_on_line(int line, int qos);

// I/O rules
void        hkm_io_init(void);
int         hkm_io_event(hkm_event *e);
int         hkm_io_may_release(int ti);
void        hkm_io_released(int ti);
int         hkm_io_snoop_bind(int line, int agent, const hkm_hdr *h);
int         hkm_io_commit_bind(int line, const hkm_entry *seen, int tid);
int         hkm_io_take_lookup(int ta);
int         hkm_io_tid_reused(int ta);
int         hkm_io_mem_write_bind(int line, const hkm_event *e);
int         hkm_io_explain(int line, int beat, const uint64_t *data);
int         hkm_io_explain_word(int line, int word, uint64_t value);
int         hkm_io_stash_commit_bind(int line, const hkm_entry *seen, int tid);
int         hkm_io_stash_take(int line, int target, int tid);
int         hkm_io_stash_poisoned(int ti);
void        hkm_io_stash_sent(int ti);
void        hkm_io_end_cycle(void);
void        hkm_io_final(void);
long long   hkm_io_stat(int id);
const char *hkm_io_stat_name(int id);

#endif  // HKM_INTERNAL

#endif  // HK_MODEL_H
