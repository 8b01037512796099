dv/grd/tb_grd.sv
