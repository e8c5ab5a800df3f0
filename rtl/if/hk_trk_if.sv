// ============================================================================
// hk_trk_if.sv  Transaction control between hk_race and hk_tracker
// ============================================================================

// Entry view (tracker to race and hk_snoop): the request fields of every
// tracker entry, the stash request of an I/O write and the QoS value that its
// memory accesses carry. hk_mem reads the lines of trackers with a queued read.
// Operations (race to tracker), each at most one per cycle unless noted.
// hold, park, replay and install arrive a cycle after the P5 decision:
//   hold     record that tid holds way hold_way of set hold_set
//   recall   allocate a recall tracker for rc_line in the same cycle; the
//            tracker has searched its CAM for rc_line, given a cycle earlier
//            as the pipeline's vic_line, and answers rc_ok with rc_tid, or
//            rc_ok = 0 (CAM hit or no tracker), which means replay
//   claim    tid claims way cl_way of set cl_set, held by line cl_line: queue
//            a recall tracker on cl_line directly behind its active
//            transaction, with an install pass for tid; cl_ok = 0 means replay
//   walk     allocate a recall tracker for wk_line for a maintenance walk:
//            at once when no tracker holds the line (wk_ok, wk_queued = 0),
//            or queued directly behind the line's head
//            (wk_queued), with an MNT_RECALL pass at the head; rc_tid names it
//   queue    tk_need: the P5 pass needs a recall tracker (victim, claim or
//            walk recall), whatever else refuses it. tk_park: the P5 pass
//            parks. rel_hold (tracker to race): no release may leave in the
//            next cycle, the decision cycle of a pass holding a recall tracker
//   park     tid waits for a claim in its set to resolve, then looks up again
//   replay   tid looks up again
//   install  the install pass of recall tracker tid has written the entry of
//            waiting request aux (inst_aux): aux continues without a lookup
//   rel_pass tid's stash was declined or its line poisoned: tid looks up
//            again for its release pass, which empties its held way
//   release  tid's transaction has ended (two ports, distinct tids)
//   ack_load tid expects ack_cnt acks; ack_dec[k] takes one off (two ports)
//   ack_zero[t] is registered state: tracker t's counter is zero
interface hk_trk_if;
  import hk_pkg::*;

  // Entry view
  tid_mask_t        ent_valid;
  line_t            ent_line       [NUM_TRK];
  opcode_e          ent_opcode     [NUM_TRK];
  agent_t           ent_src        [NUM_TRK];
  txn_t             ent_txn        [NUM_TRK];
  atom_op_e         ent_atom_op    [NUM_TRK];
  logic       [2:0] ent_word       [NUM_TRK];
  stash_req_t       ent_stash      [NUM_TRK];
  qos_t             ent_qos        [NUM_TRK];

  // Way holds
  logic             hold_valid;
  tid_t             hold_tid;
  set_t             hold_set;
  way_t             hold_way;

  // Victim recall
  logic             rc_valid;
  line_t            rc_line;
  logic             rc_ok;
  tid_t             rc_tid;

  // Claims
  logic             cl_valid;
  tid_t             cl_tid;
  set_t             cl_set;
  way_t             cl_way;
  line_t            cl_line;
  logic             cl_ok;

  // Walk recalls
  logic             wk_valid;
  line_t            wk_line;
  logic             wk_ok;
  logic             wk_queued;

  // Recall queue
  logic             tk_need;
  logic             tk_park;
  logic             rel_hold;

  // Parking, replay, install pass
  logic             park_valid;
  tid_t             park_tid;
  logic             replay_valid;
  tid_t             replay_tid;
  logic             inst_valid;
  tid_t             inst_tid;
  tid_t             inst_aux;

  // Release pass
  logic             rel_pass_valid;
  tid_t             rel_pass_tid;

  // Release
  logic             rel_valid      [      2];
  tid_t             rel_tid        [      2];

  // Ack counters
  logic             ack_load_valid;
  tid_t             ack_load_tid;
  ack_cnt_t         ack_cnt;
  logic             ack_dec_valid  [      2];
  tid_t             ack_dec_tid    [      2];
  tid_mask_t        ack_zero;

  modport trk(
      output ent_valid,
      output ent_line,
      output ent_opcode,
      output ent_src,
      output ent_txn,
      output ent_atom_op,
      output ent_word,
      output ent_stash,
      output ent_qos,
      input hold_valid,
      input hold_tid,
      input hold_set,
      input hold_way,
      input rc_valid,
      input rc_line,
      output rc_ok,
      output rc_tid,
      input cl_valid,
      input cl_tid,
      input cl_set,
      input cl_way,
      input cl_line,
      output cl_ok,
      input wk_valid,
      input wk_line,
      output wk_ok,
      output wk_queued,
      input tk_need,
      input tk_park,
      output rel_hold,
      input park_valid,
      input park_tid,
      input replay_valid,
      input replay_tid,
      input inst_valid,
      input inst_tid,
      input inst_aux,
      input rel_pass_valid,
      input rel_pass_tid,
      input rel_valid,
      input rel_tid,
      input ack_load_valid,
      input ack_load_tid,
      input ack_cnt,
      input ack_dec_valid,
      input ack_dec_tid,
      output ack_zero
  );
  modport race(
      input ent_valid,
      input ent_line,
      input ent_opcode,
      input ent_src,
      input ent_txn,
      input ent_atom_op,
      input ent_word,
      input ent_stash,
      output hold_valid,
      output hold_tid,
      output hold_set,
      output hold_way,
      output rc_valid,
      output rc_line,
      input rc_ok,
      input rc_tid,
      output cl_valid,
      output cl_tid,
      output cl_set,
      output cl_way,
      output cl_line,
      input cl_ok,
      output wk_valid,
      output wk_line,
      input wk_ok,
      input wk_queued,
      output tk_need,
      output tk_park,
      input rel_hold,
      output park_valid,
      output park_tid,
      output replay_valid,
      output replay_tid,
      output inst_valid,
      output inst_tid,
      output inst_aux,
      output rel_pass_valid,
      output rel_pass_tid,
      output rel_valid,
      output rel_tid,
      output ack_load_valid,
      output ack_load_tid,
      output ack_cnt,
      output ack_dec_valid,
      output ack_dec_tid,
      input ack_zero
  );
  modport snp(input ent_line, input ent_src, input ent_txn);
  modport mem(input ent_line, input ent_qos);
endinterface
