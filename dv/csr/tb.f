dv/csr/tb_csr.sv
