# M39, the default second operand of the record loader's scalar multiplier
#
# The default is taken only in the sub-steps past the four scalar products of
# a level, whose product is never written. The operands, the multiplier, the
# normalization and the step tag that travels with them are left unmatched, so
# that they form one sequential partition from the step decode to the staging
# copy. Every other net, the staging copy and every port included, is matched.
# Registers start at zero on both sides, so that a matched register starts
# equal. Each matched net is proven as one partition rather than bit by bit,
# to keep the number of solver runs near the number of nets. Short SAT
# induction tries each partition first, and PDR the ones it leaves open, the
# partitions that hold the product pipeline among them. Part selects past the
# end of a vector read zero on both sides, because PDR takes no undefined
# bits.

[gold]
read_slang --std 1364-2005 -I rtl --top hmd_kbest_rec rtl/hmd_add_tree.v rtl/hmd_round_sat.v rtl/hmd_demap_mul.v rtl/hmd_kbest_rec.v
prep -top hmd_kbest_rec
flatten
memory_map
techmap -map +/techmap.v t:$shiftx
setundef -zero -init
opt_clean

[gate]
read_slang --std 1364-2005 -I @GATE@/rtl --top hmd_kbest_rec @GATE@/rtl/hmd_add_tree.v @GATE@/rtl/hmd_round_sat.v @GATE@/rtl/hmd_demap_mul.v @GATE@/rtl/hmd_kbest_rec.v
prep -top hmd_kbest_rec
flatten
memory_map
techmap -map +/techmap.v t:$shiftx
setundef -zero -init
opt_clean

[match hmd_kbest_rec]
gold-nomatch scalar_*
gold-nomatch u_scalar_mul.*
gold-nomatch norm_*
gold-nomatch product_*
gold-nomatch tag_pipe_reg
gold-nomatch write_level
gold-nomatch write_sub
gold-nomatch write_tri
gold-nomatch cs_next
gold-nomatch unused_inputs

[collect *]
group * \1

[strategy sat]
use sat
depth 2
timeout 20

[strategy pdr]
use sby
engine abc pdr
xprop off
