rtl/pkg/kr_pkg.sv
-f rtl/seq/seq.f
rtl/seq/kr_seq_checker.sv
rtl/seq/kr_seq_bind.sv
dv/unit/seq/kr_seq_tb.sv
