-f rtl/hk.f
-f rtl/sim.f
-f rtl/chk.f
+incdir+dv/tb
dv/tb/hk_tb_pkg.sv
dv/tb/hk_tb_regs_pkg.sv
dv/tb/hk_tb_mem.sv
dv/tb/hk_tb_io.sv
dv/tb/hk_tb_commit_mon.sv
dv/tb/hk_tb_ticket_mon.sv
dv/tb/hk_tb_cov_top.sv
dv/tb/hk_tb_cov_race.sv
dv/tb/hk_tb_cov_log.sv
dv/tb/hk_tb_cov_retry.sv
dv/tb/hk_tb_cov_trk.sv
dv/tb/hk_tb_cov_stash.sv
dv/tb/hk_tb_port_chk.sv
dv/tb/hk_tb_reset_chk.sv
dv/tb/hk_tb_io_turn_chk.sv
dv/tb/hk_tb_bind.sv
dv/tb/tb_top.sv
