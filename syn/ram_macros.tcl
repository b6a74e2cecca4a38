# RAM wrappers onto fakeram macros

set ram_macros_dir [file dirname [file normalize [info script]]]

# Replace every RAM wrapper above the size limit by the macros the layout flow
# will place, and read the macro models as black boxes. The replacement is
# written next to the other results with a table of the mapping.
proc map_ram_macros {out macro_libs max_bits python} {
    foreach lib $macro_libs {
        read_liberty -lib $lib
    }
    if {[tee -q -s result.string select -list hmd_ram_sp* hmd_ram_1r1w*] eq ""} {
        puts "\[ram\] no RAM wrapper in the design"
        return
    }
    select hmd_ram_sp* hmd_ram_1r1w*
    write_rtlil -selected $out/ram_wrappers.il
    select -clear
    exec $python [file join $::ram_macros_dir ram_macros.py] $out/ram_wrappers.il \
        --libs [join $macro_libs " "] --max-bits $max_bits \
        --verilog $out/ram_macros.v --report $out/ram_macros.txt >@ stdout
    read_verilog -overwrite $out/ram_macros.v
}
