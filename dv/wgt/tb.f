dv/wgt/tb_wgt.sv
