# M29, a constant bit of the Gram unit's lint sink, at the full size
#
# The mutant changes only rtl/hmd_gram.v, so the Gram unit's own logic is
# compared and its submodules (the sample RAMs, the stage, the array, the
# accumulators and the block exponent unit) are black boxes on both sides.
# eqy then proves that each black box sees the same inputs on both sides,
# and the two copies of one submodule, fed alike from reset, answer alike.
# The sink is left unmatched, and every other net is matched, so that a
# difference that reached any of them would fail the proof. Registers start
# at zero on both sides, so that a matched register starts equal. SAT
# induction proves the small partitions, and PDR the wide data partitions
# that it leaves open within its time limit.

[gold]
read_slang --std 1364-2005 -I rtl --top hmd_gram --blackboxed-module hmd_ram_sp --blackboxed-module hmd_gram_stage --blackboxed-module hmd_gram_array --blackboxed-module hmd_gram_acc --blackboxed-module hmd_gram_bfp rtl/hmd_cmul.v rtl/hmd_add_tree.v rtl/hmd_ram_sp.v rtl/hmd_gram_round.v rtl/hmd_gram_array.v rtl/hmd_gram_stage.v rtl/hmd_gram_acc.v rtl/hmd_gram_bfp.v rtl/hmd_gram.v
prep -top hmd_gram
flatten
memory_map
setundef -zero -init
opt_clean

[gate]
read_slang --std 1364-2005 -I @GATE@/rtl --top hmd_gram --blackboxed-module hmd_ram_sp --blackboxed-module hmd_gram_stage --blackboxed-module hmd_gram_array --blackboxed-module hmd_gram_acc --blackboxed-module hmd_gram_bfp @GATE@/rtl/hmd_cmul.v @GATE@/rtl/hmd_add_tree.v @GATE@/rtl/hmd_ram_sp.v @GATE@/rtl/hmd_gram_round.v @GATE@/rtl/hmd_gram_array.v @GATE@/rtl/hmd_gram_stage.v @GATE@/rtl/hmd_gram_acc.v @GATE@/rtl/hmd_gram_bfp.v @GATE@/rtl/hmd_gram.v
prep -top hmd_gram
flatten
memory_map
setundef -zero -init
opt_clean

[match hmd_gram]
gold-nomatch unused_inputs

[strategy sat]
use sat
depth 2
timeout 20

[strategy pdr]
use sby
engine abc pdr
xprop off
