dv/link/lc_link_tb_pkg.sv
dv/link/lc_link_tb_stack.sv
dv/link/lc_link_tb_phy.sv
dv/link/lc_link_tb_system.sv
dv/link/tb_link.sv
