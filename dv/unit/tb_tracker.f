rtl/hk_pkg.sv
rtl/if/hk_req_if.sv
rtl/if/hk_lookup_if.sv
rtl/if/hk_busy_if.sv
rtl/if/hk_trk_if.sv
rtl/if/hk_atom_if.sv
rtl/if/hk_msg_if.sv
rtl/if/hk_retry_if.sv
rtl/if/hk_io_trk_if.sv
rtl/if/hk_qos_if.sv
rtl/if/hk_err_if.sv
rtl/hk_retry_queue.sv
rtl/hk_retry.sv
rtl/hk_tracker_issue.sv
rtl/hk_tracker_recall.sv
rtl/hk_tracker.sv
-f rtl/chk.f
dv/tb/hk_tb_cov_retry.sv
dv/unit/tb_tracker.sv
