# ============================================================================
# hk_tracker.sby  Tracker and Retry proofs at the reduced sizes
# ============================================================================
# HK_FORMAL_SMALL builds 4 agents and 4 trackers, one of them a recall
# tracker. The LP64 sharer helpers of the package index past the 4-bit sharer
# field of that build, which slang reports as out of range although the
# trackers never call them, so those two checks are turned off.

[tasks]
alloc
grant_wait
grant_order
order
head

[options]
timeout 480
alloc: mode prove
grant_wait: mode bmc
grant_wait: depth 30
grant_order: mode bmc
grant_order: depth 12
order: mode bmc
order: depth 10
head: mode bmc
head: depth 20

[engines]
alloc: abc pdr
grant_wait: abc bmc3
grant_order: abc bmc3
order: abc bmc3
head: abc bmc3

[script]
alloc: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_ALLOC -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_fv.sv --top hk_tracker_fv
grant_wait: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_GRANT_WAIT -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_fv.sv --top hk_tracker_fv
grant_order: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_GRANT_ORDER -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_fv.sv --top hk_tracker_fv
order: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_ORDER -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_fv.sv --top hk_tracker_fv
head: read_slang -Wno-range-oob -Wno-index-oob -D HK_FORMAL_SMALL -D FV_HEAD -f rtl/hk.f rtl/chk/hk_tracker_ref.sv hk_tracker_fv.sv --top hk_tracker_fv
prep -top hk_tracker_fv

[files]
rtl rtl
hk_tracker_fv.sv dv/formal/hk_tracker_fv.sv
