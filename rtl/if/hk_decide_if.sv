// ============================================================================
// hk_decide_if.sv  P5 lookup result and decision
// ============================================================================

// The pipeline presents an operation in P5 with its lookup result. hk_race
// answers in the same cycle. wr_en commits wr_entry into wr_way in P6. replay
// drops the operation with no write (its tracker issues it again). When a
// write into the alloc way evicts the line held there (ALLOC_VICTIM taken),
// vic_tid names the recall tracker that now covers it.
//
// hit: the operation's line (op.line, or op.aux_line for LK_INSTALL) is in a
// readable way. alloc_*: the way a miss would take (ALLOC_EMPTY, ALLOC_VICTIM
// with the entry and line it holds, ALLOC_CLAIM a held way to claim, or
// ALLOC_NONE). For LK_INSTALL the pipeline reports the claimed way in alloc_*
// as ALLOC_VICTIM when it still holds op.line, else ALLOC_EMPTY. fenced: the
// set has a way with an uncorrectable error. stash_way: the way a stashing
// I/O write takes, or why its stash is dropped. An LK_RELEASE pass writes
// its recorded way as I in the pipeline itself, and hk_race writes nothing.
interface hk_decide_if;
  import hk_pkg::*;

  logic        valid;
  lk_op_t      op;
  logic        hit;
  way_t        hit_way;
  dir_entry_t  hit_entry;
  alloc_kind_e alloc_kind;
  way_t        alloc_way;
  dir_entry_t  alloc_entry;
  line_t       alloc_line;
  logic        fenced;
  stash_way_e  stash_way;

  logic        wr_en;
  way_t        wr_way;
  dir_entry_t  wr_entry;
  logic        replay;
  tid_t        vic_tid;

  modport pipe(
      output valid,
      output op,
      output hit,
      output hit_way,
      output hit_entry,
      output alloc_kind,
      output alloc_way,
      output alloc_entry,
      output alloc_line,
      output fenced,
      output stash_way,
      input wr_en,
      input wr_way,
      input wr_entry,
      input replay,
      input vic_tid
  );
  modport race(
      input valid,
      input op,
      input hit,
      input hit_way,
      input hit_entry,
      input alloc_kind,
      input alloc_way,
      input alloc_entry,
      input alloc_line,
      input fenced,
      input stash_way,
      output wr_en,
      output wr_way,
      output wr_entry,
      output replay,
      output vic_tid
  );
  modport mon(
      input valid,
      input op,
      input hit,
      input hit_way,
      input hit_entry,
      input alloc_kind,
      input alloc_way,
      input alloc_entry,
      input alloc_line,
      input fenced,
      input stash_way,
      input wr_en,
      input wr_way,
      input wr_entry,
      input replay,
      input vic_tid
  );
endinterface
