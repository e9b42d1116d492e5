rtl/lc_pkg.sv
rtl/ram/lc_ram_pkg.sv
rtl/ram/lc_ram_1rw.sv
rtl/ram/lc_ram_1r1w.sv
rtl/lc_sched_queue.sv
rtl/lc_sched.sv
rtl/lc_rply.sv
rtl/lc_trk_pick.sv
rtl/lc_trk_list.sv
rtl/lc_trk_answer.sv
rtl/lc_trk_dispatch.sv
rtl/lc_trk_keep.sv
rtl/lc_trk_alloc.sv
rtl/lc_trk_capture.sv
rtl/lc_trk_coh_rsp.sv
rtl/lc_trk_state.sv
rtl/lc_trk_respond.sv
rtl/lc_trk.sv
formal/lc_fv_pkg.sv
formal/lc_ni_tx.sv
formal/lc_ni_trk.sv
formal/lc_ni_harness.sv
formal/tb_ni.sv
