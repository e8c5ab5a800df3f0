# ============================================================================
# hk_dir_entry.sby  Committed directory entry proofs on both shipped builds
# ============================================================================

[tasks]
fm32
lp64

[options]
timeout 480
mode prove
depth 1

[engines]
smtbmc yices

[script]
fm32: read_slang -f rtl/hk.f hk_dir_entry_fv.sv --top hk_dir_entry_fv
lp64: read_slang -D HK_LP64 -f rtl/hk.f hk_dir_entry_fv.sv --top hk_dir_entry_fv
prep -top hk_dir_entry_fv

[files]
rtl rtl
hk_dir_entry_fv.sv dv/formal/hk_dir_entry_fv.sv
