[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang kr_pkg.sv kr_sched_grant.sv kr_sched_rx.sv kr_sched_dec.sv kr_sched_bank.sv kr_sched_picks.sv kr_sched_engines.sv kr_sched_jobs.sv kr_sched_jobs_proof.sv --top kr_sched_jobs_proof
prep -top kr_sched_jobs_proof

[files]
../../rtl/pkg/kr_pkg.sv
../../rtl/sched/kr_sched_grant.sv
../../rtl/sched/kr_sched_rx.sv
../../rtl/sched/kr_sched_dec.sv
../../rtl/sched/kr_sched_bank.sv
../../rtl/sched/kr_sched_picks.sv
../../rtl/sched/kr_sched_engines.sv
../../rtl/sched/kr_sched_jobs.sv
kr_sched_jobs_proof.sv
