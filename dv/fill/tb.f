dv/fill/tb_fill.sv
