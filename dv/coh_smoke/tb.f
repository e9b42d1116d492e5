dv/coh_smoke/tb_coh_smoke.sv
