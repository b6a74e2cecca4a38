# Hamadan-MIMO timing constraints
# ASAP7 libraries are in picoseconds. The clock is 575 MHz.

set period 1739
create_clock -name clk -period $period [get_ports clk]

# Port budgets
# A budget is the part of the period spent outside the block being timed.
# The same file serves the top level and every unit timed or laid out on its
# own, so the ports between units get a default and the chip-level ports,
# which keep their names inside the units that own them, override it. Every
# port has a maximum delay for setup and a minimum delay for hold.
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

# Ports between units, setup
# A path from a register in one unit to a register in the next must fit in
# one cycle, and neither side is known to register its ports, so the cycle is
# split evenly. A combinational path straight through a unit is left no time
# and fails here, which is correct, because it spans three units at the top.
set_input_delay -max [expr {0.5 * $period}] -clock clk $data_inputs
set_output_delay -max [expr {0.5 * $period}] -clock clk [all_outputs]

# Ports between units, hold
# The driving register sits on the same balanced clock tree as the receiving
# one, so an input changes no earlier than the tree's insertion delay (about
# 140 ps in the unit layouts) plus the clock-to-output of the smallest ASAP7
# flip-flop at the fast corner (about 35 ps), less 25 ps of skew between
# units. An input at the ideal edge would ask the layout flow to delay every
# port-fed register by the whole insertion delay. The driving register is
# late by the same insertion delay, so an output only has to keep its value
# up to the ideal edge.
set hold_input_delay 150
set_input_delay -min $hold_input_delay -clock clk $data_inputs
set_output_delay -min 0 -clock clk [all_outputs]

# Chip-level data and valid inputs
# The AXI4-Stream and AXI4-Lite sources are taken to launch from registers.
# 30% of the period covers their clock-to-output and the route to the block.
# Their registers are on this clock tree, so the earliest change is that of a
# port between units.
set chip_data_inputs [get_ports -quiet {
    s_axis_*_tvalid s_axis_*_tdata s_axis_*_tuser s_axis_*_tlast
    s_axil_awaddr s_axil_awprot s_axil_awvalid s_axil_wdata s_axil_wstrb
    s_axil_wvalid s_axil_araddr s_axil_arprot s_axil_arvalid
}]
set_input_delay -max [expr {0.3 * $period}] -clock clk $chip_data_inputs
set_input_delay -min $hold_input_delay -clock clk $chip_data_inputs

# Chip-level ready inputs
# A consumer can derive TREADY from its own state without a register, so the
# ready inputs keep the even split for setup. That logic still starts at a
# register on this clock tree, so the earliest change is the same as for the
# data inputs.
set chip_ready_inputs [get_ports -quiet {
    m_axis_*_tready s_axil_bready s_axil_rready
}]
set_input_delay -max [expr {0.5 * $period}] -clock clk $chip_ready_inputs
set_input_delay -min $hold_input_delay -clock clk $chip_ready_inputs

# Chip-level data and valid outputs
# The receivers are taken to register these after a short route, so 30% of
# the period is left to them. A receiving flip-flop holds its input for under
# 10 ps at the fast corner, and with 10 ps of skew between its clock and ours
# every output must keep its old value for 20 ps after the edge.
set chip_data_outputs [get_ports -quiet {
    m_axis_*_tvalid m_axis_*_tdata m_axis_*_tkeep m_axis_*_tuser m_axis_*_tlast
    s_axil_bresp s_axil_bvalid s_axil_rdata s_axil_rresp s_axil_rvalid irq
}]
set_output_delay -max [expr {0.3 * $period}] -clock clk $chip_data_outputs
set_output_delay -min -20 -clock clk $chip_data_outputs

# Chip-level ready outputs
# A source gates the move to its next beat with TREADY, so half the period is
# left to it. Its hold is that of any other receiving flip-flop.
set chip_ready_outputs [get_ports -quiet {
    s_axis_*_tready s_axil_awready s_axil_wready s_axil_arready
}]
set_output_delay -max [expr {0.5 * $period}] -clock clk $chip_ready_outputs
set_output_delay -min -20 -clock clk $chip_ready_outputs

# Context kill
# kill is the output of the kill flags register in hmd_seq, with no logic
# after it, and it fans out to every unit. A quarter of the period covers the
# clock-to-output and that route, so hmd_seq must deliver it within the same
# quarter. The rest of the cycle goes to the paths from kill through a unit to
# its valid outputs (hmd_ingest's m_samp_valid and m_ce_valid), which the even
# split would leave no time. Its earliest change is that of any port between
# units.
set kill_budget [expr {0.25 * $period}]
set_input_delay -max $kill_budget -clock clk [get_ports -quiet kill*]
set_output_delay -max [expr {$period - $kill_budget}] -clock clk [get_ports -quiet kill*]

# Reset
# The reset comes from a synchronizer register outside the block, so its
# delays are those of a chip-level data input.
set_input_delay -max [expr {0.3 * $period}] -clock clk [get_ports rst_n]
set_input_delay -min $hold_input_delay -clock clk [get_ports rst_n]

# Leave out the setup check of the reset until it is buffered. Synthesis
# leaves its fanout of many thousand flip-flops on one net, and the layout
# flow buffers it after placement. Its hold check is kept at every stage.
set_false_path -setup -from [get_ports rst_n]
