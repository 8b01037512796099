dv/xbar/tb_xbar.sv
