rtl/chk/hk_ingress_chk.sv
rtl/chk/hk_snoop_chk.sv
rtl/chk/hk_egress_chk.sv
rtl/chk/hk_mem_chk.sv
rtl/chk/hk_dbuf_chk.sv
rtl/chk/hk_atomic_chk.sv
rtl/chk/hk_dir_pipe_chk.sv
rtl/chk/hk_tracker_ref.sv
rtl/chk/hk_tracker_chk.sv
rtl/chk/hk_retry_chk.sv
rtl/chk/hk_race_chk.sv
rtl/chk/hk_race_effect_chk.sv
rtl/chk/hk_stash_chk.sv
rtl/chk/hk_io_chk.sv
rtl/chk/hk_maint_chk.sv
rtl/chk/hk_chk_arm.sv
rtl/chk/hk_top_chk.sv
rtl/chk/hk_bind.sv
