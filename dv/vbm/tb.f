dv/vbm/tb_vbm_env.sv
dv/vbm/tb_vbm.sv
