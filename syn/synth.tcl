# Module synthesis onto ASAP7

yosys -import

set module $::env(SYN_MODULE)
set children $::env(SYN_CHILDREN)
set out $::env(SYN_OUT)
set libs $::env(SYN_LIBS)
set ram_libs $::env(SYN_RAM_LIBS)
set period 1739

# ABC sees only the logic between registers, so its delay target leaves out
# the clock-to-output and setup time of the ASAP7 flip-flops.
set register_overhead 130

# Cells the ASAP7 flow keeps out of the netlist
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Modules built without Booth multipliers
# Booth recoding left the chunked demapper multipliers 168 ps slower than
# the default mapping (make synth-booth), so it is left off there. It gave
# the array and Cholesky multipliers fewer cells and more slack.
set no_booth {hmd_demap_mul*}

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

# Read the merged design and keep one module
# The modules it instantiates are synthesized in their own runs, so they are
# black boxes here. The cells are read as black boxes with their pin
# directions, so that the final check sees the drivers.
foreach lib $libs {
    read_liberty -lib $lib
}
read_rtlil $::env(SYN_DESIGN)
hierarchy -top $module
if {$children ne ""} {
    blackbox {*}$children
}
hierarchy -check -top $module

# Replace a large RAM wrapper by macros
if {[string match hmd_ram_* $module]} {
    map_ram_macros $out $ram_libs $::env(SYN_RAM_MAX_BITS) $::env(SYN_PYTHON)
    hierarchy -check -top $module
}

# Generic synthesis
# The internal ABC run of synth is skipped because the Liberty mapping below
# does the same logic optimization with real delays.
set booth -booth
foreach pattern $no_booth {
    if {[string match $pattern $module]} {
        set booth {}
    }
}
if {[info exists ::env(SYN_BOOTH)] && $::env(SYN_BOOTH) ne "auto"} {
    set booth [expr {$::env(SYN_BOOTH) eq "on" ? "-booth" : ""}]
}
puts "\[synth $module\] generic synthesis, Booth multipliers [expr {$booth eq "" ? "off" : "on"}]"
synth -noabc {*}$booth -extra-map +/choices/kogge-stone.v -top $module

# Map to cells
# ABC maps with the slow-corner Liberty and a delay target, then buffers and
# sizes against the driver and load the ASAP7 flow uses. The layout flow maps
# later with its own script, so the netlist here serves cell counts and
# timing only.
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr

dfflibmap -liberty $seq_lib {*}$dont_use_args
opt -purge

# Map the RAM wrappers left in flip-flops without the logic optimization and
# sizing of the default script. A decoder and a multiplexer tree gain nothing
# from them, and they once took more than 20 minutes on the sample buffer.
set abc_target [expr {$period - $register_overhead}]
if {[string match hmd_ram_* $module]} {
    set ram_script "+strash;&get,-n;&nf,-D,$abc_target;&put;buffer,-p;stime,-p"
    abc -script $ram_script -constr $out/abc.constr {*}$lib_args {*}$dont_use_args
} elseif {[string match hmd_ingest_port* $module]} {
    # Map an input port against 20% of the period. It forms TREADY in the
    # cycle from the beat's TUSER, which leaves that much between the SDC's
    # chip-level budgets, and ABC sees no port budgets.
    abc -D [expr {0.2 * $period}] -constr $out/abc.constr {*}$lib_args {*}$dont_use_args
} else {
    abc -D $abc_target -constr $out/abc.constr {*}$lib_args {*}$dont_use_args
}
opt_clean -purge
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y
opt_clean -purge
yosys rename -wire -suffix _reg t:DFF*
hierarchy -check -top $module
check -assert

# Results
# The counts are of this module alone, with each submodule as one cell.
tee -q -o $out/stat.json stat -json -top $module {*}$stat_args
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
