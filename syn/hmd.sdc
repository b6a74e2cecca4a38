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

# Take the ports of a budget that point one way, because a port name that is
# an input in one unit is an output in another.
proc budget_ports {direction patterns} {
    return [get_ports -quiet -filter "direction == $direction" $patterns]
}

# Reference register
# Every port delay is counted from the clock pin of the register whose pin
# name sorts first, because the register at the far end of a port sits on the
# same balanced clock tree. Before clock-tree synthesis that pin sees the
# ideal edge, and after it the pin's propagated arrival at each corner, so the
# far register is modelled at this block's own insertion delay wherever the
# tree stands. A block without registers counts its delays from the ideal
# edge.
#
# Give the pin only in OpenROAD. Standalone OpenSTA times the synthesized
# netlist with ideal clocks, where the pin's arrival is zero anyway, and it
# crashes in the first timing update after unset_input_delay has removed a
# delay with a reference pin, which the top-level timing does for every unit
# it replaces by a model.
proc reference_clock_pin {} {
    set names {}
    foreach pin [all_registers -edge_triggered -clock_pins] {
        lappend names [list [get_full_name $pin] $pin]
    }
    if {[llength $names] == 0} {
        return {}
    }
    return [lindex [lsort -index 0 $names] 0 1]
}
set port_clock [list -clock clk]
if {[llength [info commands ::ord::get_db_block]] > 0} {
    set reference_pin [reference_clock_pin]
    if {$reference_pin ne {}} {
        lappend port_clock -reference_pin $reference_pin
    }
}

# Ports between units, setup
# A path from a register in one unit to a register in the next must fit in
# one cycle, and neither side is known to register its ports, so the cycle is
# split evenly. A combinational path straight through a unit is left no time
# and fails here, which is correct, because it spans three units at the top.
set_input_delay -max [expr {0.5 * $period}] {*}$port_clock $data_inputs
set_output_delay -max [expr {0.5 * $period}] {*}$port_clock [all_outputs]

# Ports between units, hold
# An input changes no earlier than the clock-to-output of the smallest ASAP7
# flip-flop at the fast corner (about 35 ps) after the far register's clock,
# which can lead ours by the 25 ps of skew allowed between units. An output
# must keep its old value for the far register's hold time (under 10 ps at the
# fast corner) plus the same skew. The two sides agree, because an output
# that changes 35 ps after this block's clock changes at least 10 ps after
# the clock of any receiver within the skew.
set hold_input_delay 10
set hold_output_delay -35
set_input_delay -min $hold_input_delay {*}$port_clock $data_inputs
set_output_delay -min $hold_output_delay {*}$port_clock [all_outputs]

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
set_input_delay -max [expr {0.3 * $period}] {*}$port_clock $chip_data_inputs
set_input_delay -min $hold_input_delay {*}$port_clock $chip_data_inputs

# Chip-level ready inputs
# A consumer can derive TREADY from its own state without a register, so the
# ready inputs keep the even split for setup. That logic still starts at a
# register on this clock tree, so the earliest change is the same as for the
# data inputs.
set chip_ready_inputs [get_ports -quiet {
    m_axis_*_tready s_axil_bready s_axil_rready
}]
set_input_delay -max [expr {0.5 * $period}] {*}$port_clock $chip_ready_inputs
set_input_delay -min $hold_input_delay {*}$port_clock $chip_ready_inputs

# Chip-level data and valid outputs
# The receivers are taken to register these after a short route, so 30% of
# the period is left to them. They sit on this clock tree as the chip-level
# sources do, so their hold is that of a port between units.
set chip_data_outputs [get_ports -quiet {
    m_axis_*_tvalid m_axis_*_tdata m_axis_*_tkeep m_axis_*_tuser m_axis_*_tlast
    s_axil_bresp s_axil_bvalid s_axil_rdata s_axil_rresp s_axil_rvalid irq
}]
set_output_delay -max [expr {0.3 * $period}] {*}$port_clock $chip_data_outputs
set_output_delay -min $hold_output_delay {*}$port_clock $chip_data_outputs

# Chip-level ready outputs
# A source gates the move to its next beat with TREADY, so half the period is
# left to it. Its hold is that of a port between units.
set chip_ready_outputs [get_ports -quiet {
    s_axis_*_tready s_axil_awready s_axil_wready s_axil_arready
}]
set_output_delay -max [expr {0.5 * $period}] {*}$port_clock $chip_ready_outputs
set_output_delay -min $hold_output_delay {*}$port_clock $chip_ready_outputs

# Context kill
# kill is the output of the kill flags register in hmd_seq, with no logic
# after it, and it fans out to every unit. A quarter of the period covers the
# clock-to-output and that route, so hmd_seq must deliver it within the same
# quarter. The rest of the cycle goes to the paths from kill through a unit to
# its valid outputs (hmd_ingest's m_samp_valid and m_ce_valid), which the even
# split would leave no time. Its earliest change is that of any port between
# units.
set kill_budget [expr {0.25 * $period}]
set_input_delay -max $kill_budget {*}$port_clock [budget_ports input kill*]
set_output_delay -max [expr {$period - $kill_budget}] {*}$port_clock [budget_ports output kill*]

# Context table
# ctx_valid, ctx_tag, ctx_dir and ctx_status are the context registers of
# hmd_seq with no logic after them. hmd_regs compares every context tag with
# the tag of a pushed descriptor, and the result decides whether the
# descriptor is written into the queue, which the even split left 4.1 ps
# short at the slow corner after global routing. A quarter of the period
# covers the clock-to-output and the route, so hmd_seq must deliver them
# within the same quarter.
set context_budget [expr {0.25 * $period}]
set context_ports {ctx_valid* ctx_tag* ctx_dir* ctx_status*}
set_input_delay -max $context_budget {*}$port_clock [budget_ports input $context_ports]
set_output_delay -max [expr {$period - $context_budget}] {*}$port_clock [budget_ports output $context_ports]

# Admission
# queue_pop, admit_valid and admit_ctx carry the admission decision of
# hmd_seq, made from the queue head, CTRL.ENABLE and the abort strobe, so
# they end a straight path through the unit, which the even split would leave
# no time. Each receiver takes them into registers after a few gates, so a
# quarter of the period is left to it and hmd_seq must deliver them within the
# other three. In hmd_regs queue_pop reaches only the queue's valid, dead,
# read pointer and level registers, through the check that the head is valid
# and the pointer decode and increment (+217.2 ps alone). In hmd_stats
# admit_valid and admit_ctx select the counters of the admitted context to
# clear (+190.4 ps alone).
set admit_budget [expr {0.25 * $period}]
set admit_ports {queue_pop admit_valid admit_ctx*}
set_input_delay -max [expr {$period - $admit_budget}] {*}$port_clock [budget_ports input $admit_ports]
set_output_delay -max $admit_budget {*}$port_clock [budget_ports output $admit_ports]

# Queue entries
# queue_tag and queue_dir are bits of the queue's descriptor registers in
# hmd_regs with no logic after them, and queue_valid adds one gate (valid and
# not dead). hmd_ingest compares every entry with the tag of each input port's
# front beat to judge it, and the judgment decides what the sample buffer
# takes, so a quarter of the period covers the clock-to-output and the route,
# and hmd_regs must deliver them within the same quarter (+295.4 ps alone).
set queue_entry_budget [expr {0.25 * $period}]
set queue_entry_ports {queue_tag* queue_dir* queue_valid*}
set_input_delay -max $queue_entry_budget {*}$port_clock [budget_ports input $queue_entry_ports]
set_output_delay -max [expr {$period - $queue_entry_budget}] {*}$port_clock [budget_ports output $queue_entry_ports]

# Search record ready
# rec_ready and rec_ready_slot are registers of the search's record loader
# with no logic after them. Apply compares the slot with its decoded offer
# and gates its take with the result, which leaves on app_take, so the even
# split would leave that path through apply no time. A quarter of the period
# covers the clock-to-output and the route, so hmd_kbest must deliver them
# within the same quarter.
set rec_ready_budget [expr {0.25 * $period}]
set rec_ready_ports {rec_ready rec_ready_slot kb_rec_ready kb_rec_ready_slot}
set_input_delay -max $rec_ready_budget {*}$port_clock [budget_ports input $rec_ready_ports]
set_output_delay -max [expr {$period - $rec_ready_budget}] {*}$port_clock [budget_ports output $rec_ready_ports]

# End-of-job handshake
# eoj_sent and eoj_ctx report that an end-of-job beat of hmd_egress is taken,
# so they follow the consumer's TREADY through an AND and a multiplexer in the
# same cycle, because hmd_seq moves that port's head in the cycle the beat
# leaves. The path from the consumer through hmd_egress to the receivers would
# be left no time by the even split. Each receiver takes them into registers
# after a few gates (hmd_stats directly, hmd_seq through the context decode
# and the pop of its order queue, +112.3 ps alone), so a quarter of the period
# is left to it and hmd_egress must deliver them within the other three. The
# consumer keeps its half for TREADY, which leaves hmd_egress a quarter.
set eoj_budget [expr {0.25 * $period}]
set eoj_ports {eoj_sent eoj_ctx*}
set_input_delay -max [expr {$period - $eoj_budget}] {*}$port_clock [budget_ports input $eoj_ports]
set_output_delay -max $eoj_budget {*}$port_clock [budget_ports output $eoj_ports]

# Reset
# The reset comes from a synchronizer register outside the block, so its
# delays are those of a chip-level data input.
set_input_delay -max [expr {0.3 * $period}] {*}$port_clock [get_ports rst_n]
set_input_delay -min $hold_input_delay {*}$port_clock [get_ports rst_n]

# Leave out the setup check of the reset until it is buffered. Synthesis
# leaves its fanout of many thousand flip-flops on one net. The layout flow
# buffers it in placement and lifts this exception before clock-tree
# synthesis, so every later stage and the sign-off time it. Its hold check is
# kept at every stage.
set_false_path -setup -from [get_ports rst_n]
