rtl/hk_pkg.sv
rtl/if/hk_req_if.sv
rtl/if/hk_evt_if.sv
rtl/if/hk_dbuf_wr_if.sv
rtl/if/hk_dbuf_rd_if.sv
rtl/if/hk_lookup_if.sv
rtl/if/hk_busy_if.sv
rtl/if/hk_decide_if.sv
rtl/if/hk_commit_if.sv
rtl/if/hk_trk_if.sv
rtl/if/hk_retry_if.sv
rtl/if/hk_snpjob_if.sv
rtl/if/hk_msg_if.sv
rtl/if/hk_mem_if.sv
rtl/if/hk_atom_if.sv
rtl/if/hk_err_if.sv
rtl/if/hk_io_trk_if.sv
rtl/if/hk_ioev_if.sv
rtl/if/hk_maint_if.sv
rtl/if/hk_drain_if.sv
rtl/if/hk_stash_if.sv
rtl/if/hk_qos_if.sv
rtl/hk_sram.sv
rtl/hk_fifo.sv
rtl/hk_secded_enc.sv
rtl/hk_secded_dec.sv
rtl/hk_ingress.sv
rtl/hk_retry_queue.sv
rtl/hk_retry.sv
rtl/hk_tracker_issue.sv
rtl/hk_tracker_recall.sv
rtl/hk_tracker.sv
rtl/hk_dir_match.sv
rtl/hk_dir_victim.sv
rtl/hk_dir_write.sv
rtl/hk_dir_pipe.sv
rtl/hk_race_decide.sv
rtl/hk_race_pick.sv
rtl/hk_race_queue.sv
rtl/hk_race_slot.sv
rtl/hk_race_check.sv
rtl/hk_race_effect.sv
rtl/hk_race_progress.sv
rtl/hk_race_send.sv
rtl/hk_race.sv
rtl/hk_snoop.sv
rtl/hk_mem_rd.sv
rtl/hk_mem_wbuf.sv
rtl/hk_mem.sv
rtl/hk_dbuf.sv
rtl/hk_atomic_alu.sv
rtl/hk_atomic.sv
rtl/hk_egress.sv
rtl/hk_io_wr.sv
rtl/hk_io_rd.sv
rtl/hk_io.sv
rtl/hk_maint_apb.sv
rtl/hk_maint_log.sv
rtl/hk_maint_walk.sv
rtl/hk_maint_scrub.sv
rtl/hk_maint.sv
rtl/hk_reset.sv
rtl/hk_top.sv
