[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang kr_pkg.sv kr_seq_queue.sv kr_seq_queue_proof.sv --top kr_seq_queue_proof
prep -top kr_seq_queue_proof

[files]
../../rtl/pkg/kr_pkg.sv
../../rtl/seq/kr_seq_queue.sv
kr_seq_queue_proof.sv
