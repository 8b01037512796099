dv/sched/tb_sched.sv
