# M35, the default of the Jacobi build's first active block
#
# The wrapper applies the push rule as an assumption: a taken mask always
# enables an antenna, because a push with fewer than eight enabled antennas is
# refused. Under it the default never reaches a register, so only the net
# that holds it is left unmatched and every other net is matched. Both sides
# start from their own reset state, and registers without one start at zero.

[gold]
read_slang --std 1364-2005 -I rtl --top hmd_jacobi_build_eqy -GNUM_ANT=32 -GNUM_LAYERS=2 rtl/hmd_chol_sat.v rtl/hmd_jacobi_pivot.v rtl/hmd_jacobi_rows.v rtl/hmd_jacobi_build.v dv/eqy/hmd_jacobi_build_eqy.v
prep -top hmd_jacobi_build_eqy
flatten
memory_map
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
setundef -zero -init
opt_clean

[gate]
read_slang --std 1364-2005 -I @GATE@/rtl --top hmd_jacobi_build_eqy -GNUM_ANT=32 -GNUM_LAYERS=2 @GATE@/rtl/hmd_chol_sat.v @GATE@/rtl/hmd_jacobi_pivot.v @GATE@/rtl/hmd_jacobi_rows.v @GATE@/rtl/hmd_jacobi_build.v dv/eqy/hmd_jacobi_build_eqy.v
prep -top hmd_jacobi_build_eqy
flatten
memory_map
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
setundef -zero -init
opt_clean

[match hmd_jacobi_build_eqy]
gold-nomatch u_build.first_block

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
xprop off
