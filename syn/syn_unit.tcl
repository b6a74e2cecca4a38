# Unit synthesis onto ASAP7

yosys -import

set unit $::env(SYN_UNIT)
set out $::env(SYN_OUT)
set libs $::env(SYN_LIBS)
set params $::env(SYN_PARAMS)
set ram_libs $::env(SYN_RAM_LIBS)
set period 1739

# ABC sees only the logic between registers, so its delay target leaves out
# the clock-to-output and setup time of the ASAP7 flip-flops.
set register_overhead 130

# Cells the ASAP7 flow keeps out of the netlist
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set lib_args {}
set dont_use_args {}
foreach lib $libs {
    lappend lib_args -liberty $lib
}
foreach pattern $dont_use {
    lappend dont_use_args -dont_use $pattern
}
set seq_lib [lsearch -inline $libs *SEQ*]
set stat_args $lib_args
foreach lib $ram_libs {
    lappend stat_args -liberty $lib
}

source [file join [file dirname [file normalize [info script]]] ram_macros.tcl]

# Read
# The cells are read as black boxes with their pin directions, so that the
# final check sees the drivers.
foreach lib $libs {
    read_liberty -lib $lib
}
# The hierarchy is kept until the RAM wrappers have been replaced.
read_slang --std 1364-2005 -I $::env(SYN_INCDIR) --top $unit {*}$params --keep-hierarchy \
    {*}$::env(SYN_FILES)
hierarchy -check -top $unit

# Large RAMs as macros
map_ram_macros $out $ram_libs $::env(SYN_RAM_MAX_BITS) $::env(SYN_PYTHON)
hierarchy -check -top $unit

# Generic synthesis
# Booth multipliers and Kogge-Stone carry chains, as in the layout flow.
synth -flatten -booth -extra-map +/choices/kogge-stone.v -top $unit

# Map to cells
# ABC buffers and sizes against the driver and load the ASAP7 flow uses.
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr

dfflibmap -liberty $seq_lib {*}$dont_use_args
opt -purge
abc -D [expr {$period - $register_overhead}] -constr $out/abc.constr {*}$lib_args {*}$dont_use_args
opt_clean -purge
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y
opt_clean -purge
yosys rename -wire -suffix _reg t:DFF*
check -assert

# Results
tee -q -o $out/stat.txt stat {*}$stat_args
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v

set cells 0
set area 0
set stat [open $out/stat.txt r]
foreach line [split [read $stat] "\n"] {
    if {[regexp {^\s*(\d+)\s+([\d.eE+-]+)\s+cells$} $line -> count value]} {
        set cells $count
        set area $value
    } elseif {[regexp {Number of cells:\s+(\d+)} $line -> count]} {
        set cells $count
    } elseif {[regexp {Chip area for (?:top )?module.*:\s+([\d.]+)} $line -> value]} {
        set area $value
    }
}
close $stat
set summary [open $out/cells.txt w]
puts $summary "\[syn $unit\] $cells cells, area $area um2"
close $summary
