+define+MPS_SCHED_NO_BLOCK
dv/sched/tb_sched.sv
