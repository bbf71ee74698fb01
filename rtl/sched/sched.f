rtl/sched/kr_sched.sv
