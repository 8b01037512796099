dv/egr/tb_egr.sv
