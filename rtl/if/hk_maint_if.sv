// ============================================================================
// hk_maint_if.sv  Maintenance passes between hk_maint and the pipeline
// ============================================================================

// Issue: hk_maint offers one LK_MAINT pass; the pipeline takes it in P1 with
// take. urgent marks a pass that has waited out its slot wait, and init_done
// opens the pipeline after the filter initialization. range_lo, range_hi and
// seq are held stable while passes may use them.
// Fence view (pipeline, P5 of a maintenance pass, read with the result): a
// fenced way is left in the set (fence_left, lowest at fence_way) and whether
// the pass cleared any.
// Result (hk_race, P5 of a range or sweep set pass): the way taken and the
// recall tracker, or WR_NONE when the set has nothing left. Releases mirror
// the tracker release ports.
interface hk_maint_if;
  import hk_pkg::*;

  logic       valid;
  lk_op_t     op;
  logic       take;
  logic       urgent;
  logic       init_done;
  line_t      range_lo;
  line_t      range_hi;
  fence_seq_t seq;

  logic       fence_left;
  way_t       fence_way;
  logic       fence_cleared;

  logic       res_valid;
  walk_res_e  res;
  way_t       res_way;
  tid_t       res_tid;

  logic       rel_valid     [2];
  tid_t       rel_tid       [2];

  modport maint(
      output valid,
      output op,
      input take,
      output urgent,
      input init_done,
      output range_lo,
      output range_hi,
      output seq,
      input fence_left,
      input fence_way,
      input fence_cleared,
      input res_valid,
      input res,
      input res_way,
      input res_tid,
      input rel_valid,
      input rel_tid
  );
  modport pipe(
      input valid,
      input op,
      output take,
      input urgent,
      output init_done,
      input range_lo,
      input range_hi,
      input seq,
      output fence_left,
      output fence_way,
      output fence_cleared
  );
  modport race(
      output res_valid,
      output res,
      output res_way,
      output res_tid,
      output rel_valid,
      output rel_tid
  );
  modport mon(
      input valid,
      input op,
      input take,
      input urgent,
      input init_done,
      input range_lo,
      input range_hi,
      input seq,
      input fence_left,
      input fence_way,
      input fence_cleared,
      input res_valid,
      input res,
      input res_way,
      input res_tid,
      input rel_valid,
      input rel_tid
  );
endinterface
