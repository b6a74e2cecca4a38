# M04, the reset value of the sequencer's per-context bank bit
#
# Both sides start from their own reset state, which the simulation step
# writes back as the initial value of every register with a reset. Registers
# without one start at zero on both sides, so that a matched register starts
# equal. Only the ports and the bank descriptors are matched, so that the rest
# of the sequencer is proven as one sequential partition. The wrapper compares
# each order queue's head context and bank only while the head is valid, which
# is when the ports and egress read them.

[gold]
read_slang --std 1364-2005 -I rtl --top hmd_seq_eqy rtl/hmd_fifo.v rtl/hmd_seq.v dv/eqy/hmd_seq_eqy.v
prep -top hmd_seq_eqy
flatten
memory_map
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
setundef -zero -init
opt_clean

[gate]
read_slang --std 1364-2005 -I @GATE@/rtl --top hmd_seq_eqy @GATE@/rtl/hmd_fifo.v @GATE@/rtl/hmd_seq.v dv/eqy/hmd_seq_eqy.v
prep -top hmd_seq_eqy
flatten
memory_map
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
setundef -zero -init
opt_clean

[match hmd_seq_eqy]
nodefault
gold-match clk
gold-match rst_n
gold-match ctrl_enable
gold-match queue_*
gold-match abort_*
gold-match admit_*
gold-match bank*
gold-match ctx_*
gold-match kill
gold-match ce_*
gold-match rx_*
gold-match sym_*
gold-match bld_busy_ctx
gold-match out_busy_ctx
gold-match llr_head_*
gold-match tx_head_*
gold-match eoj_*
gold-match u_seq.bank_desc_reg*

[collect *]
group *

[strategy pdr]
use sby
engine abc pdr
xprop off
