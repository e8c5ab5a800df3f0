// ============================================================================
// hk_dir_match.sv  Filter entry decode and tag compare
// ============================================================================

module hk_dir_match
  import hk_pkg::*;
(
    input  entry_raw_t [ WAYS-1:0] raw,
    input  tag_t                   lookup_tag,
    input  tag_t                   victim_tag,
    output entry_raw_t [ WAYS-1:0] fixed,
    output way_mask_t              corrected,
    output way_mask_t              uncorrectable,
    output way_mask_t              upset,
    output logic       [ECC_W-1:0] syndrome     [WAYS],
    output way_mask_t              empty,
    output way_mask_t              shared,
    output way_mask_t              exclusive,
    output way_mask_t              match,
    output way_mask_t              victim_match
);

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    logic       [ENTRY_W-1:0] data;
    dir_entry_t               entry;
    logic                     holds_line;

    // ---- Decode ------------------------------------------------------------
    hk_secded_dec #(
        .DATA_W (ENTRY_W),
        .CHECK_W(ECC_W)
    ) u_dec (
        .code         (raw[w]),
        .fixed        (fixed[w]),
        .data         (data),
        .corrected    (corrected[w]),
        .uncorrectable(upset[w]),
        .syndrome     (syndrome[w])
    );

    assign entry            = dir_entry_t'(data);

    // ---- Fence ---------------------------------------------------------------
    // A way is fenced by an uncorrectable error until the pass that finds it
    // rewrites it as a fence entry, and by that entry afterwards.
    assign uncorrectable[w] = upset[w] || (entry.state == DIR_X);

    // ---- State class -------------------------------------------------------
    assign empty[w]         = !uncorrectable[w] && (entry.state == DIR_I);
    assign shared[w]        = !uncorrectable[w] && (entry.state == DIR_S);
    assign exclusive[w]     = !uncorrectable[w] && (entry.state == DIR_E);
    assign holds_line       = shared[w] || exclusive[w];

    // ---- Tag compare -------------------------------------------------------
    assign match[w]         = holds_line && (entry.tag == lookup_tag);
    assign victim_match[w]  = holds_line && (entry.tag == victim_tag);

    logic unused_fields;
    assign unused_fields = ^{entry.sharers, entry.owner};
  end

endmodule
