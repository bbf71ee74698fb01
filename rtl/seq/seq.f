rtl/seq/kr_seq_seed.sv
rtl/seq/kr_seq_parser.sv
rtl/seq/kr_seq_queue.sv
rtl/seq/kr_seq_gate.sv
rtl/seq/kr_seq_regs.sv
rtl/seq/kr_seq_cpl.sv
rtl/seq/kr_seq.sv
