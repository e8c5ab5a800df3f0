// ============================================================================
// hk_stash_chk.sv  Assertions and cover points for I/O stashing
// ============================================================================

module hk_stash_chk
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---- P5 decision ------------------------------------------------------------
    input logic       dec_valid,
    input lk_op_t     dec_op,
    input logic       dec_hit,
    input way_t       dec_hit_way,
    input stash_way_e stash_way,
    input logic       snp_ready,
    input logic       stash_rc,
    input logic       rc_ok,
    input logic       rc_hit,
    input logic       set_req,
    input tid_t       req_tid,
    input logic       plan_stash,
    input logic       lookup_drop,
    input way_t       wr_way,

    // ---- Pipeline write of the pass ----------------------------------------------
    input logic       pipe_wr_en,
    input way_t       pipe_wr_way,
    input dir_entry_t pipe_wr_entry,

    // ---- Progress -----------------------------------------------------------------
    input tid_mask_t take_vis,
    input tid_mask_t stash_bad,
    input logic      ack_take,
    input tid_t      ack_tid,
    input logic      ack_acc,
    input logic      dat_valid,
    input logic      dat_ready,
    input flit_hdr_t dat_hdr,
    input logic      rel_valid     [2],
    input tid_t      rel_tid       [2],
    input tid_mask_t line_poison,
    input logic      stash_acc,
    input logic      stash_dec,
    input logic      stash_drop,
    input logic      drop_owed_full,

    // ---- Busy-way mask ------------------------------------------------------------
    input tid_mask_t hold_v,
    input set_t      hold_set[NUM_TRK],
    input way_t      hold_way[NUM_TRK]
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---- Shadow state per tracker ----------------------------------------------------
  // live: a stash committed and not yet released. sent: StashData left and
  // its StashAck is not yet taken. pass_ok: declined or poisoned, so its
  // release pass may run.
  tid_mask_t live;
  tid_mask_t sent;
  tid_mask_t pass_ok;
  tid_mask_t held;
  tid_mask_t rel_m;
  set_t      rec_set      [NUM_TRK];
  way_t      rec_way      [NUM_TRK];
  logic      commit_q     [      2];
  tid_t      commit_tid_q [      2];

  logic      stash_commit;
  logic      data_sent;
  logic      is_pass;
  logic      poison_drop;

  assign stash_commit = set_req && plan_stash;
  assign data_sent    = dat_valid && dat_ready && dat_hdr.opcode == OP_STASH_DATA;
  assign is_pass      = dec_valid && dec_op.kind == LK_RELEASE;
  assign poison_drop  = (take_vis & stash_bad) != '0;

  always_comb begin
    rel_m = '0;
    for (int k = 0; k < 2; k++) if (rel_valid[k]) rel_m = rel_m | (tid_mask_t'(1) << rel_tid[k]);
  end

  tid_mask_t commit_m;
  tid_mask_t held_m;
  tid_mask_t sent_m;
  tid_mask_t ack_m;
  tid_mask_t refuse_m;
  tid_mask_t pass_m;

  assign commit_m = stash_commit ? tid_mask_t'(1) << req_tid : '0;
  assign held_m   = commit_q[1] ? tid_mask_t'(1) << commit_tid_q[1] : '0;
  assign sent_m   = data_sent ? tid_mask_t'(1) << dat_hdr.htid : '0;
  assign ack_m    = ack_take ? tid_mask_t'(1) << ack_tid : '0;
  assign refuse_m = (take_vis & stash_bad) | (ack_acc ? '0 : ack_m);
  assign pass_m   = is_pass ? tid_mask_t'(1) << dec_op.tid : '0;

  // The hold reaches the trackers two cycles after the decision
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live        <= '0;
      sent        <= '0;
      pass_ok     <= '0;
      held        <= '0;
      commit_q[0] <= 1'b0;
      commit_q[1] <= 1'b0;
    end else begin
      commit_q[0] <= stash_commit;
      commit_q[1] <= commit_q[0];
      live        <= (live | commit_m) & ~rel_m;
      held        <= (held | held_m) & ~rel_m;
      sent        <= (sent | sent_m) & ~ack_m;
      pass_ok     <= (pass_ok | refuse_m) & ~commit_m & ~pass_m & ~rel_m;
    end
  end

  always_ff @(posedge clk) begin
    commit_tid_q[0] <= req_tid;
    commit_tid_q[1] <= commit_tid_q[0];
    if (stash_commit) begin
      rec_set[req_tid] <= line_set(dec_op.line);
      rec_way[req_tid] <= wr_way;
    end
  end

  // ---- StashData and StashAck ------------------------------------------------------
  a_data_once :
  assert property (data_sent |-> live[dat_hdr.htid] && !sent[dat_hdr.htid])
  else $error("StashData for tracker %0d without a live stash or sent twice", dat_hdr.htid);

  a_data_fields :
  assert property (data_sent |-> dat_hdr.state == ST_E && !dat_hdr.poison && dat_hdr.txn == '0)
  else $error("StashData header fields");

  a_ack_once :
  assert property (ack_take |-> sent[ack_tid])
  else $error("StashAck taken for tracker %0d with no StashData outstanding", ack_tid);

  for (genvar k = 0; k < 2; k++) begin : g_rel
    a_release_answered :
    assert property (rel_valid[k] |-> !sent[rel_tid[k]] && !pass_ok[rel_tid[k]])
    else $error("tracker %0d released with its StashAck or release pass outstanding", rel_tid[k]);
  end

  // ---- Release pass -----------------------------------------------------------------
  a_pass_cause :
  assert property (is_pass |-> live[dec_op.tid] && pass_ok[dec_op.tid])
  else $error("release pass of tracker %0d without a decline or a poisoned line", dec_op.tid);

  a_pass_way :
  assert property (is_pass |-> dec_op.claim_way == rec_way[dec_op.tid] && line_set(
      dec_op.line
  ) == rec_set[dec_op.tid])
  else $error("release pass of tracker %0d names another way", dec_op.tid);

  a_pass_write :
  assert property (is_pass && pipe_wr_en |-> pipe_wr_way == dec_op.claim_way
                   && pipe_wr_entry == '0 && dec_hit && dec_hit_way == dec_op.claim_way)
  else $error("release pass of tracker %0d writes another way or entry", dec_op.tid);

  // ---- Busy-way mask ----------------------------------------------------------------
  for (genvar t = 0; t < NUM_TRK; t++) begin : g_held
    a_way_held :
    assert property (live[t] && held[t] && !rel_m[t] |-> hold_v[t] && hold_way[t] == rec_way[t]
                     && hold_set[t] == rec_set[t])
    else $error("stash way of tracker %0d left the busy-way mask before its release", t);
  end

  // ---- Poison agrees with the data buffer ----------------------------------------------
  // The decision is compared with the line as the data buffer holds it, which
  // is written apart from the merge report that the decision is taken from.
  a_poison_agrees :
  assert property ((take_vis & (stash_bad ^ line_poison)) == '0)
  else $error("stash poison differs from the buffered line for trackers %h", take_vis);

  a_data_clean :
  assert property (data_sent |-> !line_poison[dat_hdr.htid])
  else $error("StashData for tracker %0d reads a poisoned line", dat_hdr.htid);

  a_drop_room :
  assert property (!drop_owed_full)
  else $error("stash drop count overflow");

  a_outcome_pulses :
  assert property ($onehot0({stash_acc, stash_dec}));

  // ---- Coverage -----------------------------------------------------------------------
  logic dec_drop;

  assign dec_drop = lookup_drop;

  c_accept :
  cover property (stash_acc);

  c_decline :
  cover property (stash_dec);

  c_commit_victim :
  cover property (stash_commit && stash_rc && rc_ok);

  c_drop_no_way :
  cover property (dec_drop && stash_way == STASH_NO_WAY);

  c_drop_busy :
  cover property (dec_drop && stash_way == STASH_BUSY);

  c_drop_recall :
  cover property (dec_drop && stash_way == STASH_VICTIM && !(stash_rc && rc_hit));

  c_drop_cam :
  cover property (dec_drop && stash_way == STASH_VICTIM && stash_rc && rc_hit);

  c_drop_fenced :
  cover property (dec_drop && stash_way == STASH_FENCED);

  c_drop_poison :
  cover property (poison_drop);

  c_release_pass :
  cover property (is_pass && pipe_wr_en);

  logic unused_inputs;
  assign unused_inputs = ^{snp_ready, stash_drop, dec_op, dat_hdr};

endmodule
