dv/tb/lc_tb_sem_pkg.sv
dv/tb/lc_tb_pkg.sv
dv/tb/lc_tb_coh_pkg.sv
dv/tb/lc_tb_mem.sv
dv/tb/lc_tb_phy.sv
dv/tb/lc_tb_apb.sv
dv/tb/lc_tb_axi_master.sv
dv/tb/lc_tb_coh_cluster.sv
dv/tb/lc_tb_system.sv
dv/tb/lc_tb_tests.sv
dv/tb/lc_tb_sem_tests.sv
dv/tb/lc_tb_port_tests.sv
dv/tb/lc_tb_reconf_tests.sv
dv/tb/lc_tb_coh_tests.sv
dv/tb/lc_tb_reconf2_tests.sv
dv/tb/lc_tb_coh3_tests.sv
dv/tb/lc_tb_resume_tests.sv
dv/tb/lc_tb_retry_tests.sv
dv/tb/lc_tb_agree_tests.sv
dv/tb/lc_tb_coh4_tests.sv
dv/tb/lc_tb_resend_tests.sv
dv/tb/lc_tb_ctl_tests.sv
dv/tb/tb_top.sv
