[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang kr_cdc_sync.sv kr_async_fifo.sv kr_async_fifo_proof.sv --top kr_async_fifo_proof
prep -top kr_async_fifo_proof

[files]
../../rtl/common/kr_cdc_sync.sv
../../rtl/common/kr_async_fifo.sv
kr_async_fifo_proof.sv
