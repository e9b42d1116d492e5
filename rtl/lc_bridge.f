rtl/lc_pkg.sv
rtl/lc_region_pkg.sv
rtl/lc_label_pkg.sv
rtl/lc_cfg_pkg.sv
rtl/lc_port_pkg.sv
rtl/lc_home_pkg.sv
rtl/ram/lc_ram_pkg.sv
rtl/ram/lc_ram_1rw.sv
rtl/ram/lc_ram_1r1w.sv
rtl/lc_sf_pkg.sv
rtl/lc_sf_decide.sv
rtl/lc_sf_start.sv
rtl/lc_sf_act.sv
rtl/lc_sf_hold.sv
rtl/lc_sf_table.sv
rtl/lc_sf_filter.sv
rtl/lc_sf_sweep.sv
rtl/lc_sf_issue.sv
rtl/lc_sf_drain.sv
rtl/lc_sf.sv
rtl/lc_port_stage.sv
rtl/lc_port_stall.sv
rtl/lc_port_classify.sv
rtl/lc_port_coh.sv
rtl/lc_port_snp.sv
rtl/lc_port_rdq.sv
rtl/lc_port_rsp.sv
rtl/lc_port_wstage.sv
rtl/lc_port.sv
rtl/lc_trk_pick.sv
rtl/lc_trk_list.sv
rtl/lc_trk_keep.sv
rtl/lc_trk_answer.sv
rtl/lc_trk_dispatch.sv
rtl/lc_trk_alloc.sv
rtl/lc_trk_capture.sv
rtl/lc_trk_coh_rsp.sv
rtl/lc_trk_state.sv
rtl/lc_trk_respond.sv
rtl/lc_trk.sv
rtl/lc_sem_tx.sv
rtl/lc_sem.sv
rtl/lc_home_fifo.sv
rtl/lc_home_local.sv
rtl/lc_home_remote.sv
rtl/lc_home_rdbuf.sv
rtl/lc_home_wrpath.sv
rtl/lc_home_rsp.sv
rtl/lc_home_recover.sv
rtl/lc_home_orphan.sv
rtl/lc_home_held.sv
rtl/lc_home_check.sv
rtl/lc_home_coh_snoop.sv
rtl/lc_home_coh_wb.sv
rtl/lc_home_coh_answer.sv
rtl/lc_home_coh_tx.sv
rtl/lc_home_coh_confirm.sv
rtl/lc_home_coh_hold.sv
rtl/lc_home_coh.sv
rtl/lc_home_recall.sv
rtl/lc_home_pick.sv
rtl/lc_home.sv
rtl/lc_label_table.sv
rtl/lc_label.sv
rtl/lc_sched_queue.sv
rtl/lc_sched.sv
rtl/lc_rply.sv
rtl/lc_link.sv
rtl/lc_lctl_sum.sv
rtl/lc_lctl_switch.sv
rtl/lc_lctl.sv
rtl/lc_cfg_stage.sv
rtl/lc_cfg_arm.sv
rtl/lc_cfg_revoke.sv
rtl/lc_cfg_log.sv
rtl/lc_cfg_read.sv
rtl/lc_cfg_regs.sv
rtl/lc_cfg.sv
rtl/lc_bridge.sv
