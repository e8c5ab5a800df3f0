# ============================================================================
# hk_race_effect.sby  Read drop port proof at the reduced sizes
# ============================================================================
# The LP64 sharer helpers of the package index past the 4-bit sharer field of
# HK_FORMAL_SMALL in branches that this build never takes. slang reports them
# as out of range all the same, so those two checks are turned off.

[tasks]
drop

[options]
timeout 300
mode prove

[engines]
abc pdr

[script]
read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -f rtl/hk.f hk_race_effect_fv.sv --top hk_race_effect_fv
prep -top hk_race_effect_fv

[files]
rtl rtl
hk_race_effect_fv.sv dv/formal/hk_race_effect_fv.sv
