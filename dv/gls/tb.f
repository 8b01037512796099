dv/bfm/mps_apb_master.sv
dv/gls/tb_gls.sv
