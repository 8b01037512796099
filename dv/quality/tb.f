dv/quality/tb_quality.sv
