dv/ram/tb_ram_sp_agent.sv
dv/ram/tb_ram_1r1w_agent.sv
dv/ram/tb_ram.sv
