// ============================================================================
// hk_dir_victim.sv  Hit select and way allocation choice
// ============================================================================

module hk_dir_victim
  import hk_pkg::*;
(
    input  lk_kind_e    kind,
    input  way_t        claim_way,
    input  way_t        start,
    input  way_mask_t   uncorrectable,
    input  way_mask_t   empty,
    input  way_mask_t   shared,
    input  way_mask_t   exclusive,
    input  way_mask_t   match,
    input  way_mask_t   victim_match,
    input  way_mask_t   busy,
    input  way_mask_t   claimed,
    input  logic        walk,
    input  way_mask_t   walk_candidates,
    output logic        hit,
    output way_mask_t   hit_select,
    output way_t        hit_way,
    output alloc_kind_e alloc_kind,
    output way_mask_t   alloc_select,
    output way_t        alloc_way,
    output logic        fenced
);

  // ---- Hit -----------------------------------------------------------------
  assign hit        = |match;
  assign hit_select = lowest_way(match);
  assign hit_way    = encode_way(hit_select);

  // ---- Candidate classes ---------------------------------------------------
  way_mask_t   usable;
  way_mask_t   held;
  way_mask_t   pool;
  way_mask_t   upper;
  way_mask_t   upper_pool;
  way_mask_t   choice;
  alloc_kind_e choice_kind;

  assign usable = ~busy & ~claimed & (empty | shared | exclusive);
  assign held   = busy & ~claimed;

  always_comb begin
    if ((usable & empty) != '0) begin
      choice_kind = ALLOC_EMPTY;
      pool        = usable & empty;
    end else if ((usable & shared) != '0) begin
      choice_kind = ALLOC_VICTIM;
      pool        = usable & shared;
    end else if ((usable & exclusive) != '0) begin
      choice_kind = ALLOC_VICTIM;
      pool        = usable & exclusive;
    end else if ((held & shared) != '0) begin
      choice_kind = ALLOC_CLAIM;
      pool        = held & shared;
    end else if ((held & exclusive) != '0) begin
      choice_kind = ALLOC_CLAIM;
      pool        = held & exclusive;
    end else begin
      choice_kind = ALLOC_NONE;
      pool        = '0;
    end
  end

  // ---- Rotating pick -------------------------------------------------------
  // The first candidate at or above start wins, wrapping to the lowest.
  assign upper      = way_mask_t'('1) << start;
  assign upper_pool = pool & upper;
  assign choice     = lowest_way((upper_pool != '0) ? upper_pool : pool);

  // ---- Install pass and walk pass -------------------------------------------
  // A walk set pass takes the lowest way it must recall as its victim.
  way_mask_t claim_select;
  way_mask_t walk_select;

  assign claim_select = way_mask_t'(1) << claim_way;
  assign walk_select  = lowest_way(walk_candidates);

  always_comb begin
    if (kind == LK_INSTALL) begin
      alloc_select = claim_select;
      alloc_way    = claim_way;
      alloc_kind   = ((victim_match & claim_select) != '0) ? ALLOC_VICTIM : ALLOC_EMPTY;
    end else if (walk) begin
      alloc_select = walk_select;
      alloc_way    = encode_way(walk_select);
      alloc_kind   = (walk_candidates != '0) ? ALLOC_VICTIM : ALLOC_NONE;
    end else begin
      alloc_select = choice;
      alloc_way    = encode_way(choice);
      alloc_kind   = choice_kind;
    end
  end

  assign fenced = |uncorrectable;

endmodule
