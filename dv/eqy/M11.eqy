# M11, the reset value of the channel-estimate gate's pending drop context
#
# Both sides start from their own reset state, which the simulation step
# writes back as the initial value of every register with a reset. Registers
# without one start at zero on both sides, so that a matched register starts
# equal. The pending flag and its context are left unmatched, so that they are
# proven together as one sequential partition, and every other net is matched.
# Each wide data net is proven as one partition rather than bit by bit.

[gold]
read_slang --std 1364-2005 -I rtl --top hmd_ce_gate rtl/hmd_ce_gate.v rtl/hmd_skid.v
prep -top hmd_ce_gate
flatten
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
setundef -zero -init
opt_clean

[gate]
read_slang --std 1364-2005 -I @GATE@/rtl --top hmd_ce_gate @GATE@/rtl/hmd_ce_gate.v @GATE@/rtl/hmd_skid.v
prep -top hmd_ce_gate
flatten
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
setundef -zero -init
opt_clean

[match hmd_ce_gate]
gold-nomatch drop_pending_reg
gold-nomatch drop_pending_ctx_reg

[collect *]
group item_in
group item_out
group masked_data
group m_ce_data
group s_data
group u_skid.s_data
group u_skid.m_data
group u_skid.m_data_next
group u_skid.m_data_reg
group u_skid.skid_data_next
group u_skid.skid_data_reg

[strategy pdr]
use sby
engine abc pdr
xprop off
