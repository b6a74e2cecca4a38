# Timing of the synthesized netlist at the ASAP7 slow corner

set design $::env(SYN_DESIGN)
set out $::env(SYN_OUT)
set model [expr {[info exists ::env(SYN_MODEL)] ? $::env(SYN_MODEL) : ""}]
set instances [expr {[info exists ::env(SYN_INSTANCES)] ? $::env(SYN_INSTANCES) : ""}]

proc slack_text {value} {
    if {$value > 1e20} {
        return "none"
    }
    return [format {%.1f ps} $value]
}

# Read the cells, the macros and the models of the large units
foreach lib $::env(SYN_LIBS) {
    read_liberty $lib
}
if {[info exists ::env(SYN_MODELS)]} {
    foreach lib $::env(SYN_MODELS) {
        read_liberty $lib
    }
}
read_verilog $::env(SYN_NETLIST)
link_design $design
read_sdc $::env(SYN_SDC)
puts "\[synth $design\] linked [llength [get_cells -hierarchical *]] instances"

# Drop the port budgets of a unit that is modelled
# Its port paths are timed at the top against its neighbours through the
# model, so only the paths inside it are timed here.
if {$model ne ""} {
    unset_input_delay -clock clk [delete_from_list [all_inputs] [get_ports clk]]
    unset_output_delay -clock clk [all_outputs]
}

# Report the worst paths
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
    -fields {slew cap fanout} -digits 1 > $out/timing.rpt
report_checks -path_delay max -group_path_count 1000 -endpoint_path_count 1 \
    -slack_max 0 -format summary -digits 1 > $out/failing.rpt
report_checks -path_delay min -digits 1 > $out/hold.rpt
report_tns -digits 1 > $out/tns.rpt

puts "\[synth $design\] worst setup slack [slack_text [sta::worst_slack -max]]"
puts "\[synth $design\] worst hold slack [slack_text [sta::worst_slack -min]]"

# Give every endpoint to the unit instance that holds it
if {$instances ne ""} {
    foreach instance $instances {
        set worst($instance) 1e30
    }
    set worst(ports) 1e30
    foreach pin [sta::endpoints] {
        set name [get_full_name $pin]
        set owner ports
        set slash [string first / $name]
        if {$slash > 0} {
            set prefix [string range $name 0 [expr {$slash - 1}]]
            if {[info exists worst($prefix)]} {
                set owner $prefix
            }
        }
        set value [sta::endpoint_slack $pin clk max]
        if {$value < $worst($owner)} {
            set worst($owner) $value
        }
    }
    foreach owner [concat $instances ports] {
        puts "\[synth $design\] $owner worst setup slack [slack_text $worst($owner)]"
    }
}

# Write the model
if {$model ne ""} {
    puts "\[synth $design\] writing the timing model"
    write_timing_model -cell_name $design -library_name ${design}_model $model
    puts "\[synth $design\] timing model written"
}
