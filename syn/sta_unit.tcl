# Unit timing at the ASAP7 slow corner

set unit $::env(SYN_UNIT)
set out $::env(SYN_OUT)

foreach lib $::env(SYN_LIBS) {
    read_liberty $lib
}
read_verilog $out/netlist.v
link_design $unit
read_sdc $::env(SYN_SDC)

# Reports
report_checks -path_delay max -group_path_count 10 -fields {slew cap fanout} -digits 1 > $out/timing.rpt
report_checks -path_delay min -digits 1 > $out/hold.rpt
report_tns > $out/tns.rpt

set slack [sta::worst_slack -max]
if {$slack >= 0} {
    set verdict met
} else {
    set verdict violated
}
set period [get_property [get_clocks clk] period]
puts [format {[syn %s] worst setup slack %.1f ps at a %.0f ps clock, %s} $unit $slack $period $verdict]
