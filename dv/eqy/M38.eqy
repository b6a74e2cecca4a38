# M38, the unused Rs field of level 0's search constants
#
# The mutant changes only bits of the loader's constant outputs, so the proof
# takes the loader together with both readers of level 0's constants in the
# search: level 0 itself and the LLR stage. The wrapper passes the other
# levels' constants out, because in the search each of those levels reads only
# its own. Every submodule is kept, because a black box would take the default
# widths of its parameters. The constant buses, the fields that the LLR stage
# selects from them and the lint sinks are left unmatched, so that each of
# their readers is proven from the loader's entry registers, and every other
# net is matched. Every register is matched, so each partition is the logic
# between registers, and one step of SAT induction tries it, with PDR for the
# ones it leaves open. The LLR estimate's selects of its level's constants are
# mapped to logic first, with zero past the end of the bus, because its
# products of Rs need PDR, which takes no undefined bits. Registers start at zero on both sides, so that a
# matched register starts equal. Each matched net is proven as one partition
# rather than bit by bit.

[gold]
read_slang --std 1364-2005 -I rtl --top hmd_kbest_rec_eqy rtl/hmd_ram_1r1w.v rtl/hmd_add_tree.v rtl/hmd_round_sat.v rtl/hmd_demap_mul.v rtl/hmd_kbest_child_target.v rtl/hmd_kbest_child.v rtl/hmd_kbest_sel.v rtl/hmd_kbest_level.v rtl/hmd_kbest_rec.v rtl/hmd_kbest_llr_est.v rtl/hmd_kbest_llr_lane.v rtl/hmd_kbest_llr.v dv/eqy/hmd_kbest_rec_eqy.v
prep -top hmd_kbest_rec_eqy
flatten
memory_map
techmap -map +/techmap.v w:*u_estimate.q0_const %ci1 t:$shiftx %i
setundef -zero -init
opt_clean

[gate]
read_slang --std 1364-2005 -I @GATE@/rtl --top hmd_kbest_rec_eqy @GATE@/rtl/hmd_ram_1r1w.v @GATE@/rtl/hmd_add_tree.v @GATE@/rtl/hmd_round_sat.v @GATE@/rtl/hmd_demap_mul.v @GATE@/rtl/hmd_kbest_child_target.v @GATE@/rtl/hmd_kbest_child.v @GATE@/rtl/hmd_kbest_sel.v @GATE@/rtl/hmd_kbest_level.v @GATE@/rtl/hmd_kbest_rec.v @GATE@/rtl/hmd_kbest_llr_est.v @GATE@/rtl/hmd_kbest_llr_lane.v @GATE@/rtl/hmd_kbest_llr.v dv/eqy/hmd_kbest_rec_eqy.v
prep -top hmd_kbest_rec_eqy
flatten
memory_map
techmap -map +/techmap.v w:*u_estimate.q0_const %ci1 t:$shiftx %i
setundef -zero -init
opt_clean

[match hmd_kbest_rec_eqy]
gold-nomatch *c_levels
gold-nomatch *c_rows
gold-nomatch *.word
gold-nomatch *_const
gold-nomatch *unused_*

[collect *]
group * \1

[strategy sat]
use sat
depth 1
timeout 600

[strategy pdr]
use sby
engine abc pdr
xprop off
