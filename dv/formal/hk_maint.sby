# ============================================================================
# hk_maint.sby  Maintenance count and QoS register proofs
# ============================================================================
# An unbounded proof by induction, on the FM32 build and on the reduced build
# with two classes. The reduced build reads as hk_race_effect.sby does.

[tasks]
fm32
small

[options]
timeout 480
mode prove
depth 4

[engines]
smtbmc yices

[script]
fm32: read_slang -f rtl/hk.f hk_maint_fv.sv --top hk_maint_fv
small: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -f rtl/hk.f hk_maint_fv.sv --top hk_maint_fv
prep -top hk_maint_fv

[files]
rtl rtl
hk_maint_fv.sv dv/formal/hk_maint_fv.sv
