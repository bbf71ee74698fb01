rtl/sched/kr_sched_descramble.sv
rtl/sched/kr_sched_read.sv
rtl/sched/kr_sched_check.sv
rtl/sched/kr_sched_rbuf.sv
rtl/sched/kr_sched_grant.sv
rtl/sched/kr_sched_dec.sv
rtl/sched/kr_sched_bank.sv
rtl/sched/kr_sched_rx.sv
rtl/sched/kr_sched_picks.sv
rtl/sched/kr_sched_engines.sv
rtl/sched/kr_sched_jobs.sv
rtl/sched/kr_sched.sv
