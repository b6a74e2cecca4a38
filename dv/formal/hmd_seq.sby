# Proof of the sequencer with its shadow banks at 4 antennas and 2 layers.
# Every property is proven for all depths, and none is a bounded check. The
# three tasks run in parallel. The bank task (bank ownership and descriptors)
# is proven by 3-step induction. The order task (the order queues) and the
# release task (the release and progress of contexts) are proven by PDR,
# together with the invariants that tie the model's order queues to the
# sequencer's.

[tasks]
bank
order
release

[options]
mode prove
bank: depth 3

[engines]
bank: smtbmc yices
order: abc pdr
release: abc pdr

[script]
bank: read_slang --std 1800-2017 -I . -D HMD_FORMAL_SKIP_LEMMAS -D HMD_FORMAL_SKIP_ORDER -D HMD_FORMAL_SKIP_RELEASE --top hmd_seq_formal hmd_fifo.v hmd_seq.v hmd_seq_formal.sv
order: read_slang --std 1800-2017 -I . -D HMD_FORMAL_SKIP_BANK -D HMD_FORMAL_SKIP_RELEASE --top hmd_seq_formal hmd_fifo.v hmd_seq.v hmd_seq_formal.sv
release: read_slang --std 1800-2017 -I . -D HMD_FORMAL_SKIP_BANK -D HMD_FORMAL_SKIP_ORDER --top hmd_seq_formal hmd_fifo.v hmd_seq.v hmd_seq_formal.sv
prep -top hmd_seq_formal

[files]
../../rtl/hmd_defs.vh
../../rtl/hmd_fifo.v
../../rtl/hmd_seq.v
hmd_seq_formal.sv
