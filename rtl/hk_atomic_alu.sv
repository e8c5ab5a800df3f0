// ============================================================================
// hk_atomic_alu.sv  Two-stage 64-bit atomic operation
// ============================================================================

module hk_atomic_alu
  import hk_pkg::*;
(
    input  logic           clk,
    input  logic           in_valid,
    input  atom_op_e       in_op,
    input  logic     [1:0] in_lane,
    input  beat_t          in_beat,
    input  opnd_t          in_opnd,
    output word_t          out_old,
    output beat_t          out_beat
);

  localparam int LANES = DATA_W / WORD_W;

  // ---- Stage 1: old word, sum and compares -------------------------------------
  word_t old_word;
  word_t arg;
  word_t sum;
  logic  arg_eq;
  logic  arg_slt;
  logic  arg_ult;

  always_comb begin
    old_word = '0;
    for (int l = 0; l < LANES; l++) begin
      if (int'(in_lane) == l) old_word = in_beat[l*WORD_W+:WORD_W];
    end
  end
  assign arg     = in_opnd[WORD_W-1:0];

  assign sum     = old_word + arg;
  assign arg_eq  = arg == old_word;
  assign arg_slt = $signed(arg) < $signed(old_word);
  assign arg_ult = arg < old_word;

  atom_op_e       s1_op;
  logic     [1:0] s1_lane;
  beat_t          s1_beat;
  word_t          s1_old;
  word_t          s1_arg;
  word_t          s1_swap;
  word_t          s1_sum;
  logic           s1_eq;
  logic           s1_slt;
  logic           s1_ult;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_op   <= in_op;
      s1_lane <= in_lane;
      s1_beat <= in_beat;
      s1_old  <= old_word;
      s1_arg  <= arg;
      s1_swap <= in_opnd[OPND_W-1:WORD_W];
      s1_sum  <= sum;
      s1_eq   <= arg_eq;
      s1_slt  <= arg_slt;
      s1_ult  <= arg_ult;
    end
  end

  // ---- Stage 2: new word and merge --------------------------------------------------
  word_t new_word;
  beat_t merged;

  always_comb begin
    case (s1_op)
      ATOM_ADD:  new_word = s1_sum;
      ATOM_SWAP: new_word = s1_arg;
      ATOM_CAS:  new_word = s1_eq ? s1_swap : s1_old;
      ATOM_SMIN: new_word = s1_slt ? s1_arg : s1_old;
      ATOM_SMAX: new_word = s1_slt ? s1_old : s1_arg;
      ATOM_UMIN: new_word = s1_ult ? s1_arg : s1_old;
      ATOM_UMAX: new_word = s1_ult ? s1_old : s1_arg;
      default:   new_word = s1_old;
    endcase
  end

  always_comb begin
    merged = s1_beat;
    for (int l = 0; l < LANES; l++) begin
      if (int'(s1_lane) == l) merged[l*WORD_W+:WORD_W] = new_word;
    end
  end

  assign out_old  = s1_old;
  assign out_beat = merged;

endmodule
