dv/tb/tb_home_coh.sv
