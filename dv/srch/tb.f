dv/srch/tb_srch_build.sv
dv/srch/tb_srch.sv
