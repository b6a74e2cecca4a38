# M29, a constant bit of the Gram unit's lint sink, at 4 antennas and 2 layers
#
# The sink is left unmatched. Every other net is matched, so that a difference
# that reached any of them would fail the proof. Registers start at zero on
# both sides, so that a matched register starts equal.

[gold]
read_slang --std 1364-2005 -I rtl --top hmd_gram -GNUM_ANT=4 -GNUM_LAYERS=2 rtl/hmd_cmul.v rtl/hmd_add_tree.v rtl/hmd_ram_sp.v rtl/hmd_gram_round.v rtl/hmd_gram_array.v rtl/hmd_gram_stage.v rtl/hmd_gram_acc.v rtl/hmd_gram_bfp.v rtl/hmd_gram.v
prep -top hmd_gram
flatten
memory_map
setundef -zero -init
opt_clean

[gate]
read_slang --std 1364-2005 -I @GATE@/rtl --top hmd_gram -GNUM_ANT=4 -GNUM_LAYERS=2 @GATE@/rtl/hmd_cmul.v @GATE@/rtl/hmd_add_tree.v @GATE@/rtl/hmd_ram_sp.v @GATE@/rtl/hmd_gram_round.v @GATE@/rtl/hmd_gram_array.v @GATE@/rtl/hmd_gram_stage.v @GATE@/rtl/hmd_gram_acc.v @GATE@/rtl/hmd_gram_bfp.v @GATE@/rtl/hmd_gram.v
prep -top hmd_gram
flatten
memory_map
setundef -zero -init
opt_clean

[match hmd_gram]
gold-nomatch unused_inputs

[collect *]
group *

[strategy pdr]
use sby
engine abc pdr
xprop off
