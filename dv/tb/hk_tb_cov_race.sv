// ============================================================================
// hk_tb_cov_race.sv  Cover points on protocol decisions and trackers
// ============================================================================

module hk_tb_cov_race
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---- P5 decision ------------------------------------------------------------
    input logic        dec_valid,
    input lk_op_t      dec_op,
    input logic        dec_hit,
    input dir_entry_t  dec_hit_entry,
    input alloc_kind_e dec_alloc_kind,
    input logic        dec_fenced,
    input logic        wr_en,
    input dir_entry_t  wr_entry,
    input logic        replay,

    // ---- Tracker operations -------------------------------------------------------
    input tid_mask_t ent_valid,
    input line_t     ent_line  [NUM_TRK],
    input opcode_e   ent_opcode[NUM_TRK],
    input logic      rc_valid,
    input logic      rc_ok,
    input tid_t      rc_tid,
    input line_t     rc_line,
    input logic      cl_valid,
    input logic      cl_ok,
    input logic      inst_valid,
    input logic      wk_valid,
    input logic      wk_ok,
    input logic      wk_queued,
    input logic      rel0_valid,
    input tid_t      rel0_tid,
    input logic      rel1_valid,
    input tid_t      rel1_tid,

    // ---- Atomics and I/O ------------------------------------------------------------
    input logic     exec_valid,
    input logic     exec_ready,
    input atom_op_e exec_op,
    input logic     exec_fail,
    input logic     io_ev_valid,
    input logic     io_ev_fail,

    // ---- Memory reads and drops -------------------------------------------------------
    input tid_mask_t rd_live,
    input logic      rd_done,
    input tid_t      rd_done_tid,
    input tid_mask_t drop_waiting
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---- Entry state found by a request ---------------------------------------------
  // The LP64 mode bit is the top bit of the sharer field.
  logic req_dec;
  logic hit_coarse;
  logic wr_coarse;
  logic st_i;
  logic st_s;
  logic st_c;
  logic st_e;

  assign req_dec    = dec_valid && !replay && dec_op.kind == LK_REQ;
  assign hit_coarse = LP64 && dec_hit_entry.sharers[SHARER_W-1];
  assign wr_coarse  = LP64 && wr_entry.sharers[SHARER_W-1];
  assign st_i       = !dec_hit || dec_hit_entry.state == DIR_I;
  assign st_s       = dec_hit && dec_hit_entry.state == DIR_S && !hit_coarse;
  assign st_c       = dec_hit && dec_hit_entry.state == DIR_S && hit_coarse;
  assign st_e       = dec_hit && dec_hit_entry.state == DIR_E;

  logic rs;
  logic ru;
  logic cu;
  logic wb;
  logic ev;
  logic at;

  assign rs = req_dec && dec_op.opcode == OP_READ_SHARED;
  assign ru = req_dec && dec_op.opcode == OP_READ_UNIQUE;
  assign cu = req_dec && dec_op.opcode == OP_CLEAN_UNIQUE;
  assign wb = req_dec && dec_op.opcode == OP_WRITE_BACK;
  assign ev = req_dec && dec_op.opcode == OP_EVICT;
  assign at = req_dec && dec_op.opcode == OP_ATOMIC;

  // ---- Requests against entry states ----------------------------------------------
  c_read_shared_i :
  cover property (rs && st_i);
  c_read_shared_s :
  cover property (rs && st_s);
  c_read_shared_e :
  cover property (rs && st_e);
  c_read_unique_i :
  cover property (ru && st_i);
  c_read_unique_s :
  cover property (ru && st_s);
  c_read_unique_e :
  cover property (ru && st_e);
  c_clean_unique_i :
  cover property (cu && st_i);
  c_clean_unique_s :
  cover property (cu && st_s);
  c_clean_unique_e :
  cover property (cu && st_e);
  c_write_back_i :
  cover property (wb && st_i);
  c_write_back_s :
  cover property (wb && st_s);
  c_write_back_e :
  cover property (wb && st_e);
  c_evict_i :
  cover property (ev && st_i);
  c_evict_s :
  cover property (ev && st_s);
  c_evict_e :
  cover property (ev && st_e);
  c_atomic_i :
  cover property (at && st_i);
  c_atomic_s :
  cover property (at && st_s);
  c_atomic_e :
  cover property (at && st_e);

  // ---- Coarse entries and mode changes --------------------------------------------
  if (LP64) begin : g_coarse
    c_read_shared_coarse :
    cover property (rs && st_c);
    c_read_unique_coarse :
    cover property (ru && st_c);
    c_clean_unique_coarse :
    cover property (cu && st_c);
    c_write_back_coarse :
    cover property (wb && st_c);
    c_evict_coarse :
    cover property (ev && st_c);
    c_atomic_coarse :
    cover property (at && st_c);
    c_pointer_to_coarse :
    cover property (dec_valid && wr_en && st_s && wr_entry.state == DIR_S && wr_coarse);
    c_coarse_to_pointer :
    cover property (dec_valid && wr_en && st_c && wr_entry.state != DIR_S && !wr_coarse);
  end

  // ---- Victims, claims and fenced sets ----------------------------------------------
  c_victim :
  cover property (req_dec && !dec_hit && dec_alloc_kind == ALLOC_VICTIM && wr_en);
  c_set_full_claim :
  cover property (req_dec && !dec_hit && dec_alloc_kind == ALLOC_CLAIM);
  c_claim_queued :
  cover property (cl_valid && cl_ok);
  c_claim_install :
  cover property (inst_valid);
  c_fenced_miss :
  cover property (req_dec && !dec_hit && dec_fenced);
  c_walk_recall_queued :
  cover property (wk_valid && wk_ok && wk_queued);

  // ---- Victim recalls in progress ------------------------------------------------------
  // Only victim recalls are followed, so the count is a lower bound on the
  // recall trackers in use.
  tid_mask_t recall_on;
  line_t     recall_line [NUM_TRK];
  tid_mask_t ent_valid_q;
  tid_mask_t ent_new;
  logic      victim_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recall_on   <= '0;
      ent_valid_q <= '0;
    end else begin
      ent_valid_q <= ent_valid;
      if (rel0_valid) recall_on[rel0_tid] <= 1'b0;
      if (rel1_valid) recall_on[rel1_tid] <= 1'b0;
      if (rc_valid && rc_ok) begin
        recall_on[rc_tid]   <= 1'b1;
        recall_line[rc_tid] <= rc_line;
      end
    end
  end

  // A request that takes a tracker while its line is being recalled
  assign ent_new = ent_valid & ~ent_valid_q;

  always_comb begin
    victim_wait = 1'b0;
    for (int t = 0; t < NUM_TRK; t++) begin
      if (ent_new[t] && ent_opcode[t] inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_CLEAN_UNIQUE,
                                              OP_WRITE_BACK, OP_EVICT, OP_ATOMIC}) begin
        for (int r = 0; r < NUM_TRK; r++) begin
          if (recall_on[r] && r != t && recall_line[r] == ent_line[t]) victim_wait = 1'b1;
        end
      end
    end
  end

  c_victim_with_waiting_request :
  cover property (victim_wait);
  c_recall_trackers_busy :
  cover property ($countones(recall_on) >= NUM_RECALL_TRK);

  // ---- Atomic operations ------------------------------------------------------------
  logic exec_fire;

  assign exec_fire = exec_valid && exec_ready && !exec_fail;

  c_atomic_add :
  cover property (exec_fire && exec_op == ATOM_ADD);
  c_atomic_swap :
  cover property (exec_fire && exec_op == ATOM_SWAP);
  c_atomic_cas :
  cover property (exec_fire && exec_op == ATOM_CAS);
  c_atomic_smin :
  cover property (exec_fire && exec_op == ATOM_SMIN);
  c_atomic_smax :
  cover property (exec_fire && exec_op == ATOM_SMAX);
  c_atomic_umin :
  cover property (exec_fire && exec_op == ATOM_UMIN);
  c_atomic_umax :
  cover property (exec_fire && exec_op == ATOM_UMAX);
  c_atomic_fenced :
  cover property (exec_valid && exec_ready && exec_fail);

  // ---- I/O operations -----------------------------------------------------------------
  c_io_fenced_miss :
  cover property (io_ev_valid && io_ev_fail);

  // ---- Waiting read drops -------------------------------------------------------------
  // A drop waits for the port while a read ends, its own or another tracker's
  tid_mask_t wait_live;
  tid_mask_t done_bit;

  assign wait_live = drop_waiting & rd_live;
  assign done_bit  = tid_bit(rd_done, rd_done_tid);

  c_drop_wait_own_done :
  cover property ((wait_live & done_bit) != '0);
  c_drop_wait_other_done :
  cover property (rd_done && (wait_live & ~done_bit) != '0);

endmodule
