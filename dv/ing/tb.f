dv/ing/tb_ing.sv
