# Hamadan-MIMO timing constraints
# ASAP7 libraries are in picoseconds. The clock is 575 MHz.

set period 1739
create_clock -name clk -period $period [get_ports clk]

# Port budgets
# A budget is the part of the period spent outside the block being timed.
# The same file serves the top level and every unit timed on its own, so the
# ports between units get a default and the chip-level ports, which keep
# their names inside the units that own them, override it.
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

# Ports between units
# A path from a register in one unit to a register in the next must fit in
# one cycle, and neither side is known to register its ports, so the cycle is
# split evenly. A combinational path straight through a unit is left no time
# and fails here, which is correct, because it spans three units at the top.
set_input_delay [expr {0.5 * $period}] -clock clk $data_inputs
set_output_delay [expr {0.5 * $period}] -clock clk [all_outputs]

# Chip-level data and valid inputs
# The AXI4-Stream and AXI4-Lite sources are taken to launch from registers.
# 30% of the period covers their clock-to-output and the route to the block.
set_input_delay [expr {0.3 * $period}] -clock clk [get_ports -quiet {
    s_axis_*_tvalid s_axis_*_tdata s_axis_*_tuser s_axis_*_tlast
    s_axil_awaddr s_axil_awprot s_axil_awvalid s_axil_wdata s_axil_wstrb
    s_axil_wvalid s_axil_araddr s_axil_arprot s_axil_arvalid
}]

# Chip-level ready inputs
# A consumer can derive TREADY from its own state without a register, so the
# ready inputs keep the even split.
set_input_delay [expr {0.5 * $period}] -clock clk [get_ports -quiet {
    m_axis_*_tready s_axil_bready s_axil_rready
}]

# Chip-level data and valid outputs
# The receivers are taken to register these after a short route, so 30% of
# the period is left to them.
set_output_delay [expr {0.3 * $period}] -clock clk [get_ports -quiet {
    m_axis_*_tvalid m_axis_*_tdata m_axis_*_tkeep m_axis_*_tuser m_axis_*_tlast
    s_axil_bresp s_axil_bvalid s_axil_rdata s_axil_rresp s_axil_rvalid irq
}]

# Chip-level ready outputs
# A source gates the move to its next beat with TREADY, so half the period is
# left to it.
set_output_delay [expr {0.5 * $period}] -clock clk [get_ports -quiet {
    s_axis_*_tready s_axil_awready s_axil_wready s_axil_arready
}]

# Reset
# The synchronous reset is buffered only after placement, so its paths are
# left out until then. Its input delay is the default of the ports between
# units.
set_false_path -from [get_ports rst_n]
