[options]
mode prove

[engines]
abc pdr

[script]
read_slang --std 1800-2017 -I . --top hmd_seq_formal hmd_fifo.v hmd_seq.v hmd_seq_formal.sv
prep -top hmd_seq_formal

[files]
../../rtl/hmd_defs.vh
../../rtl/hmd_fifo.v
../../rtl/hmd_seq.v
hmd_seq_formal.sv
