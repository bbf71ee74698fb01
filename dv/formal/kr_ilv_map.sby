[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang kr_pkg.sv kr_code_pkg.sv kr_ilv_pkg.sv kr_ilv_media_map.sv kr_ilv_map_proof.sv --top kr_ilv_map_proof
prep -top kr_ilv_map_proof

[files]
../../rtl/pkg/kr_pkg.sv
../../rtl/pkg/kr_code_pkg.sv
../../rtl/ilv/kr_ilv_pkg.sv
../../rtl/ilv/kr_ilv_media_map.sv
kr_ilv_map_proof.sv
