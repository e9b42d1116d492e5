dv/sf/lc_sf_tb_pkg.sv
dv/sf/lc_sf_tb_bench.sv
dv/sf/tb_sf.sv
