[tasks]
safe_trk bmc
ni_trk bmc
safe_trk_wr bmc
safe_tx bmc
ni_tx bmc
cover
cal_trk prove
cal_tx prove
win_tx prove

[options]
bmc: mode bmc
cover: mode cover
prove: mode prove
ni_tx: depth 50
ni_trk: depth 45
safe_tx: depth 50
safe_trk: depth 50
safe_trk_wr: depth 40
cover: depth 40
cover: vcd off
multiclock off
timeout 3600

[engines]
~prove: smtbmc --nopresat bitwuzla
prove: abc pdr

[script]
ni_trk: read_slang -D FORMAL -D LC_FV_B_IDLE -D LC_FV_START=15 -D LC_FV_RX_OFFSET=12 lc_pkg.sv lc_ram_pkg.sv lc_ram_1rw.sv lc_ram_1r1w.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x256.sv fakeram7_64x28.sv fakeram_256x128.sv fakeram_256x64.sv fakeram_32x46.sv fakeram_512x8.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv lc_sched_queue.sv lc_sched.sv lc_rply.sv lc_trk_pick.sv lc_trk_list.sv lc_trk_answer.sv lc_trk_dispatch.sv lc_trk_keep.sv lc_trk_alloc.sv lc_trk_capture.sv lc_trk_coh_rsp.sv lc_trk_state.sv lc_trk_respond.sv lc_trk.sv lc_fv_pkg.sv lc_ni_tx.sv lc_ni_trk.sv lc_ni_harness.sv --top lc_ni_harness
~ni_trk: read_slang -D FORMAL -D LC_FV_START=15 -D LC_FV_RX_OFFSET=12 lc_pkg.sv lc_ram_pkg.sv lc_ram_1rw.sv lc_ram_1r1w.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x256.sv fakeram7_64x28.sv fakeram_256x128.sv fakeram_256x64.sv fakeram_32x46.sv fakeram_512x8.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv lc_sched_queue.sv lc_sched.sv lc_rply.sv lc_trk_pick.sv lc_trk_list.sv lc_trk_answer.sv lc_trk_dispatch.sv lc_trk_keep.sv lc_trk_alloc.sv lc_trk_capture.sv lc_trk_coh_rsp.sv lc_trk_state.sv lc_trk_respond.sv lc_trk.sv lc_fv_pkg.sv lc_ni_tx.sv lc_ni_trk.sv lc_ni_harness.sv --top lc_ni_harness
prep -top lc_ni_harness
ni_tx: chformal -remove c:u_trk.* c:u_tx.*a_sched_* c:u_tx.*a_rply_* c:u_tx.c_*
ni_trk: chformal -remove c:u_tx.* c:u_trk.*a_trk_* c:u_trk.c_*
safe_tx: chformal -remove c:u_trk.* c:u_tx.a_ni_* c:u_tx.c_*
safe_trk: chformal -remove c:u_tx.* c:u_trk.a_ni_* c:u_trk.c_* c:u_trk.a_trk_wr
safe_trk_wr: chformal -remove c:u_tx.* c:u_trk.a_ni_* c:u_trk.c_* c:u_trk.*a_trk_rd* c:u_trk.a_trk_home_* c:u_trk.a_trk_tx_* c:u_trk.a_trk_ready_cycle c:u_trk.a_trk_out_cycle c:u_trk.a_trk_session_quiet
cover: chformal -assert -remove
cal_trk: chformal -remove c:u_tx.* c:u_trk.a_ni_* c:u_trk.c_* c:u_trk.a_trk_wr c:u_trk.a_trk_rd c:u_trk.*a_trk_rd_progress c:u_trk.a_trk_home_one c:u_trk.a_trk_tx_one c:u_trk.a_trk_tx_pair
cal_tx: chformal -remove c:u_trk.* c:u_tx.c_* c:u_tx.a_sched_open c:u_tx.a_sched_follow c:u_tx.a_sched_build c:u_tx.a_sched_ack c:u_tx.a_sched_resent c:u_tx.*a_rply_* c:u_tx.a_ni_ready c:u_tx.a_ni_beat c:u_tx.a_ni_replay c:u_tx.a_ni_store c:u_tx.a_ni_load c:u_tx.a_ni_resent
win_tx: chformal -remove c:u_trk.* c:u_tx.c_* c:u_tx.a_ni_* c:u_tx.a_sched_open c:u_tx.a_sched_follow c:u_tx.a_sched_build c:u_tx.a_sched_ack c:u_tx.a_sched_nak_sent c:u_tx.a_rply_data c:u_tx.a_rply_stored c:u_tx.a_rply_load c:u_tx.*a_rply_progress c:u_tx.a_rply_nak
opt_clean
memory_map
opt_clean
setundef -init -zero
opt -full
opt_clean

[files]
# The RAM wrappers name the macros in branches the small configuration never
# builds, and slang resolves every module name, so the macro models come along
rtl/lc_pkg.sv
rtl/ram/lc_ram_pkg.sv
rtl/ram/lc_ram_1rw.sv
rtl/ram/lc_ram_1r1w.sv
syn/models/fakeram7_128x64.sv
syn/models/fakeram7_2048x39.sv
syn/models/fakeram7_256x256.sv
syn/models/fakeram7_256x32.sv
syn/models/fakeram7_256x34.sv
syn/models/fakeram7_64x21.sv
syn/models/fakeram7_64x25.sv
syn/models/fakeram7_64x256.sv
syn/models/fakeram7_64x28.sv
syn/models/fakeram_256x128.sv
syn/models/fakeram_256x64.sv
syn/models/fakeram_32x46.sv
syn/models/fakeram_512x8.sv
syn/models/fakeregfile_128x64.sv
syn/models/fakeregfile_32x46.sv
syn/models/fakeregfile_64x64.sv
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
