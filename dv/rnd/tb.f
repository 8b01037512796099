dv/rnd/tb_rnd.sv
