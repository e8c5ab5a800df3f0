// ============================================================================
// hk_maint_walk.sv  Range clean and sweep sequencer
// ============================================================================

module hk_maint_walk
  import hk_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input slice_t slice_id,

    // ---- Command --------------------------------------------------------------------
    input logic  cmd,
    input logic  cmd_range,
    input logic  cmd_clear,
    input addr_t start_addr,
    input addr_t end_addr,

    // ---- Pass issue -----------------------------------------------------------------
    output logic   pass_valid,
    output lk_op_t pass_op,
    input  logic   pass_take,
    output line_t  range_lo,
    output line_t  range_hi,

    // ---- Pass results ---------------------------------------------------------------
    input logic      res_valid,
    input walk_res_e res,
    input way_t      res_way,
    input tid_t      res_tid,
    input logic      fence_left,
    input way_t      fence_way,
    input logic      fence_cleared,
    input logic      rel_valid    [2],
    input tid_t      rel_tid      [2],

    // ---- Write buffer -----------------------------------------------------------------
    input logic [15:0] wb_pending,
    input logic [15:0] wb_retire,

    // ---- Status and fence report ------------------------------------------------------
    output logic     [31:0] status,
    output logic     [31:0] progress,
    output logic     [31:0] recalls,
    output logic            fence_report,
    output err_rec_t        fence_rec
);

  localparam int RECALLS_W = 24;
  localparam int SLICE_STEP_W = LINE_W - SLICE_W;

  typedef enum logic [3:0] {
    WS_IDLE   = 4'd0,
    WS_FIRST  = 4'd1,
    WS_SPAN   = 4'd2,
    WS_MODE   = 4'd3,
    WS_OFFER  = 4'd4,
    WS_RESULT = 4'd5,
    WS_NEXT   = 4'd6,
    WS_FINISH = 4'd7,
    WS_DRAIN  = 4'd8
  } walk_state_e;

  typedef enum logic [1:0] {
    OP_NONE_LAST  = 2'd0,
    OP_RANGE_LAST = 2'd1,
    OP_SWEEP_LAST = 2'd2
  } last_op_e;

  // ---- State ------------------------------------------------------------------------
  walk_state_e                    state;
  last_op_e                       last_op;
  mnt_op_e                        mop;
  logic                           done;
  logic                           fence_met;
  logic                           cleared;
  logic                           line_mode;
  logic        [   RECALLS_W-1:0] recall_count;
  line_t                          lo;
  line_t                          hi;
  line_t                          first_line;
  logic                           empty_range;
  logic                           no_lines;
  logic        [LINE_W-1:SLICE_W] span;
  line_t                          cur_line;
  line_t                          next_line;
  set_t                           cur_set;
  way_mask_t                      skip;
  tid_mask_t                      walk_trk;
  logic        [            15:0] drain_wait;

  // ---- Registered results -------------------------------------------------------------
  // The P5 result is taken a cycle late, which keeps the tracker CAM off the
  // walk's state.
  logic                           res_q;
  walk_res_e                      res_kind_q;
  way_t                           res_way_q;
  tid_t                           res_tid_q;
  logic                           fence_left_q;
  way_t                           fence_way_q;
  logic                           fence_cleared_q;

  always_ff @(posedge clk) begin
    if (!rst_n) res_q <= 1'b0;
    else res_q <= res_valid;
  end

  always_ff @(posedge clk) begin
    res_kind_q      <= res;
    res_way_q       <= res_way;
    res_tid_q       <= res_tid;
    fence_left_q    <= fence_left;
    fence_way_q     <= fence_way;
    fence_cleared_q <= fence_cleared;
  end

  // ---- Cursor -------------------------------------------------------------------------
  // Set mode counts sets 0 to 2,047. Line mode steps through this slice's
  // lines of the range, 16 lines apart.
  // The range set-up and the line step take one add or compare per cycle.
  // next_line trails cur_line by a cycle, and at least two cycles pass
  // between a step and the next use of it.
  set_t pass_set;
  logic last_set;
  logic more_lines;

  assign pass_set   = line_mode ? line_set(cur_line) : cur_set;
  assign last_set   = cur_set == set_t'(NUM_SETS - 1);
  assign more_lines = next_line <= hi && next_line > cur_line;

  always_ff @(posedge clk) begin
    next_line <= {cur_line[LINE_W-1:SLICE_W] + SLICE_STEP_W'(1), slice_id};
  end

  // ---- Releases ---------------------------------------------------------------------------
  tid_mask_t rel_m;
  tid_mask_t res_m;
  logic      res_taken;

  assign res_taken = res_q && (res_kind_q == WR_RECALLED || res_kind_q == WR_QUEUED);

  always_comb begin
    rel_m = '0;
    for (int k = 0; k < 2; k++) begin
      if (rel_valid[k]) rel_m = rel_m | (tid_mask_t'(1) << rel_tid[k]);
    end
    res_m = res_taken ? (tid_mask_t'(1) << res_tid_q) : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) walk_trk <= '0;
    else walk_trk <= (walk_trk & ~rel_m) | res_m;
  end

  // ---- Sequencer ----------------------------------------------------------------------------
  logic fence_now;

  assign fence_now = state == WS_RESULT && res_q && res_kind_q == WR_NONE && fence_left_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= WS_IDLE;
      last_op      <= OP_NONE_LAST;
      mop          <= MNT_RANGE;
      done         <= 1'b0;
      fence_met    <= 1'b0;
      cleared      <= 1'b0;
      line_mode    <= 1'b0;
      recall_count <= '0;
      lo           <= '0;
      hi           <= '0;
      first_line   <= '0;
      empty_range  <= 1'b0;
      no_lines     <= 1'b0;
      span         <= '0;
      cur_line     <= '0;
      cur_set      <= '0;
      skip         <= '0;
      drain_wait   <= '0;
    end else begin
      unique case (state)
        WS_IDLE: begin
          if (cmd) begin
            state        <= WS_FIRST;
            last_op      <= cmd_range ? OP_RANGE_LAST : OP_SWEEP_LAST;
            mop          <= cmd_range ? MNT_RANGE : cmd_clear ? MNT_CLEAR : MNT_SWEEP;
            done         <= 1'b0;
            fence_met    <= 1'b0;
            cleared      <= 1'b0;
            line_mode    <= 1'b0;
            recall_count <= '0;
            lo           <= cmd_range ? addr_line(start_addr) : '0;
            hi           <= cmd_range ? addr_line(end_addr) : '1;
            cur_set      <= '0;
            skip         <= '0;
          end
        end

        // First line of this slice at or above the start
        WS_FIRST: begin
          state       <= WS_SPAN;
          empty_range <= hi < lo;
          if (line_slice(lo) <= slice_id) first_line <= {lo[LINE_W-1:SLICE_W], slice_id};
          else first_line <= {lo[LINE_W-1:SLICE_W] + SLICE_STEP_W'(1), slice_id};
        end

        WS_SPAN: begin
          state    <= WS_MODE;
          no_lines <= first_line > hi || first_line < lo;
          span     <= hi[LINE_W-1:SLICE_W] - first_line[LINE_W-1:SLICE_W];
        end

        // Fewer than 2,048 lines of this slice: walk the lines
        WS_MODE: begin
          cur_line <= first_line;
          if (mop != MNT_RANGE) begin
            state <= WS_OFFER;
          end else if (empty_range || no_lines) begin
            state <= WS_FINISH;
          end else begin
            state     <= WS_OFFER;
            line_mode <= span < SLICE_STEP_W'(NUM_SETS - 1);
          end
        end

        WS_OFFER: begin
          if (pass_take) state <= WS_RESULT;
        end

        WS_RESULT: begin
          if (res_q) begin
            if (fence_cleared_q) cleared <= 1'b1;
            unique case (res_kind_q)
              WR_RECALLED, WR_QUEUED: begin
                state        <= WS_OFFER;
                skip         <= skip | (way_mask_t'(1) << res_way_q);
                recall_count <= recall_count + RECALLS_W'(1);
              end
              // The reissued pass keeps the walk's recall ticket
              WR_REFUSED: state <= WS_OFFER;
              default: begin
                state <= WS_NEXT;
                if (fence_left_q) fence_met <= 1'b1;
              end
            endcase
          end
        end

        WS_NEXT: begin
          skip <= '0;
          // The cursor stays on the last set, which WALK_PROGRESS then shows
          if (line_mode) begin
            if (more_lines) cur_line <= next_line;
            state <= more_lines ? WS_OFFER : WS_FINISH;
          end else begin
            if (!last_set) cur_set <= cur_set + set_t'(1);
            state <= last_set ? WS_FINISH : WS_OFFER;
          end
        end

        // Every recall tracker released, then every write then buffered
        WS_FINISH: begin
          if (walk_trk == '0 && !res_q) begin
            state      <= WS_DRAIN;
            drain_wait <= wb_pending & ~wb_retire;
          end
        end

        WS_DRAIN: begin
          drain_wait <= drain_wait & ~wb_retire;
          if ((drain_wait & ~wb_retire) == '0) begin
            state <= WS_IDLE;
            done  <= 1'b1;
          end
        end

        default: state <= WS_IDLE;
      endcase
    end
  end

  // ---- Pass -----------------------------------------------------------------------------------
  always_comb begin
    pass_op      = '0;
    pass_op.kind = LK_MAINT;
    pass_op.mop  = mop;
    pass_op.line = make_line('0, pass_set, slice_id);
    pass_op.skip = skip;
  end

  assign pass_valid = state == WS_OFFER;
  assign range_lo   = lo;
  assign range_hi   = hi;

  // ---- Fence report -----------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) fence_report <= 1'b0;
    else fence_report <= fence_now;
  end

  always_ff @(posedge clk) begin
    if (fence_now) begin
      fence_rec           <= '0;
      fence_rec.cls       <= ERR_FENCE;
      fence_rec.line      <= make_line('0, pass_set, slice_id);
      fence_rec.set       <= pass_set;
      fence_rec.way       <= fence_way_q;
      fence_rec.loc_valid <= 1'b1;
    end
  end

  // ---- Status -------------------------------------------------------------------------------------
  logic busy;

  assign busy     = state != WS_IDLE;
  assign status   = {25'd0, line_mode, last_op, cleared, fence_met, done, busy};
  assign progress = 32'(pass_set);
  assign recalls  = 32'(recall_count);

endmodule
