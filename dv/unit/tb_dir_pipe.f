rtl/hk_pkg.sv
rtl/if/hk_lookup_if.sv
rtl/if/hk_busy_if.sv
rtl/if/hk_decide_if.sv
rtl/if/hk_commit_if.sv
rtl/if/hk_mem_if.sv
rtl/if/hk_err_if.sv
rtl/if/hk_maint_if.sv
rtl/sim/fakeram7_256x256.sv
rtl/sim/fakeram7_64x256.sv
rtl/hk_sram.sv
rtl/hk_secded_enc.sv
rtl/hk_secded_dec.sv
rtl/hk_dir_match.sv
rtl/hk_dir_victim.sv
rtl/hk_dir_write.sv
rtl/hk_dir_pipe.sv
rtl/chk/hk_dir_pipe_chk.sv
dv/unit/tb_dir_pipe.sv
