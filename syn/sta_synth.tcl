# Timing of the hierarchical netlist at the ASAP7 slow corner

set design $::env(SYN_DESIGN)
set out $::env(SYN_OUT)

foreach lib $::env(SYN_LIBS) {
    read_liberty $lib
}
read_verilog $::env(SYN_NETLIST)
link_design $design
read_sdc $::env(SYN_SDC)
puts "\[synth $design\] linked [llength [get_cells -hierarchical *]] instances"

# Reports
report_checks -path_delay max -group_path_count 20 -fields {slew cap fanout} -digits 1 > $out/timing.rpt
report_checks -path_delay min -digits 1 > $out/hold.rpt
report_tns > $out/tns.rpt

set slack [sta::worst_slack -max]
puts [format {[synth %s] worst setup slack %.1f ps} $design $slack]

# Worst slack inside each unit
# At the top level every endpoint is given to the unit instance that holds
# it, so each unit is also seen with its real neighbours.
if {[info exists ::env(SYN_INSTANCES)] && $::env(SYN_INSTANCES) ne ""} {
    set instances $::env(SYN_INSTANCES)
    foreach instance $instances {
        set worst($instance) ""
    }
    set worst(ports) ""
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
        if {$worst($owner) eq "" || $value < $worst($owner)} {
            set worst($owner) $value
        }
    }
    foreach owner [concat $instances ports] {
        if {$worst($owner) eq ""} {
            puts "\[synth $design\] $owner has no timed endpoint"
        } else {
            puts [format {[synth %s] %s worst setup slack %.1f ps} $design $owner $worst($owner)]
        }
    }
}

# Worst slack of each port
# A path through several units is timed from these figures before the top
# level can be: its slack in context is the sum of the slacks of its parts
# at the ports they share, since every port between units is given half the
# cycle on each side.
set buses {}
foreach port [get_ports -quiet *] {
    set name [get_full_name $port]
    regsub {\[\d+\]$} $name {} base
    if {$base eq "clk" || $base eq "rst_n"} {
        continue
    }
    set direction [get_property $port direction]
    if {![info exists bits($direction,$base)]} {
        lappend buses [list $direction $base]
    }
    lappend bits($direction,$base) $port
}
set report [open $out/ports.rpt w]
foreach bus $buses {
    lassign $bus direction base
    set side [expr {$direction eq "input" ? "-from" : "-to"}]
    set paths [find_timing_paths -path_delay max -group_path_count 1 -endpoint_path_count 1 \
                   $side $bits($direction,$base)]
    set port_worst ""
    foreach path $paths {
        set value [get_property $path slack]
        if {$port_worst eq "" || $value < $port_worst} {
            set port_worst $value
        }
    }
    if {$port_worst eq ""} {
        puts $report [format {%-6s %-28s unconstrained} $direction $base]
    } else {
        puts $report [format {%-6s %-28s %8.1f ps} $direction $base $port_worst]
    }
}
close $report
