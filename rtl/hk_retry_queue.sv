// ============================================================================
// hk_retry_queue.sv  Grant queue of retried requesters in Retry order
// ============================================================================

module hk_retry_queue
  import hk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ---- Retry ------------------------------------------------------------------
    input logic   push,
    input agent_t push_src,
    input cls_t   push_cls,

    // ---- Grant --------------------------------------------------------------------
    input  logic   elig      [NUM_CLS],
    input  logic   pop,
    output logic   pick_valid,
    output agent_t pick_src,
    output cls_t   pick_cls
);

  localparam int DEPTH = NUM_AGENTS * MAX_AGENT_REQ;

  typedef logic [DEPTH-1:0] ent_mask_t;

  function automatic ent_mask_t spread_up(ent_mask_t x);
    ent_mask_t r;
    r = x;
    for (int k = 1; k < DEPTH; k = k * 2) r = r | (r << k);
    return r;
  endfunction

  // ---- Entries ----------------------------------------------------------------
  // Entry 0 is the oldest. The valid entries are always the lowest ones, and
  // an entry that leaves from the middle is closed up by the entries above.
  ent_mask_t ent_v;
  agent_t    ent_src [DEPTH];
  cls_t      ent_cls [DEPTH];

  // ---- Pick -------------------------------------------------------------------
  // The first entry whose class is eligible is the oldest eligible head.
  ent_mask_t cand;
  ent_mask_t cand_up;
  ent_mask_t first_m;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) cand[i] = ent_v[i] & elig[ent_cls[i]];
  end

  assign cand_up = spread_up(cand);
  assign first_m = cand & ~(cand_up << 1);

  always_comb begin
    pick_src = '0;
    pick_cls = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (first_m[i]) begin
        pick_src = pick_src | ent_src[i];
        pick_cls = pick_cls | ent_cls[i];
      end
    end
  end

  assign pick_valid = |cand;

  // ---- Update -------------------------------------------------------------------
  // Entries at and above the pick take their upper neighbour. A Retry goes to
  // the tail as it stands after that move.
  ent_mask_t shift_m;
  ent_mask_t last_m;
  ent_mask_t free_m;
  ent_mask_t ins_m;

  assign shift_m = pop ? cand_up : '0;
  assign last_m  = ent_v & ~(ent_v >> 1);
  assign free_m  = ~ent_v & ((ent_v << 1) | ent_mask_t'(1));
  assign ins_m   = push ? (pop ? last_m : free_m) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) ent_v <= '0;
    else ent_v <= (pop ? ent_v >> 1 : ent_v) | ins_m;
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (ins_m[i]) begin
        ent_src[i] <= push_src;
        ent_cls[i] <= push_cls;
      end else if (shift_m[i]) begin
        ent_src[i] <= (i < DEPTH - 1) ? ent_src[(i+1)%DEPTH] : '0;
        ent_cls[i] <= (i < DEPTH - 1) ? ent_cls[(i+1)%DEPTH] : '0;
      end
    end
  end

endmodule
