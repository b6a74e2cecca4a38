# RAM wrappers onto fakeram macros

# Replace every RAM wrapper above the size limit by the macros of
# PNR_MACRO_LIBS, with the script that synthesis uses. The macro models are
# already read by the flow, so they are not read again here. ADDITIONAL_LIBS
# also holds the models of a parent's blocks, which are no RAMs.
set ram_wrappers [tee -q -s result.string select -list hmd_ram_sp* hmd_ram_1r1w*]
if {$ram_wrappers eq ""} {
    puts "\[ram\] no RAM wrapper in the design"
} else {
    select hmd_ram_sp* hmd_ram_1r1w*
    write_rtlil -selected $::env(OBJECTS_DIR)/ram_wrappers.il
    select -clear
    exec $::env(PYTHON_EXE) $::env(PNR_RAM_SCRIPT) $::env(OBJECTS_DIR)/ram_wrappers.il \
        --libs [join $::env(PNR_MACRO_LIBS) " "] --max-bits $::env(SYNTH_MEMORY_MAX_BITS) \
        --verilog $::env(OBJECTS_DIR)/ram_macros.v \
        --report $::env(REPORTS_DIR)/ram_macros.txt >@ stdout
    read_verilog -overwrite $::env(OBJECTS_DIR)/ram_macros.v
    hierarchy -check -top $::env(DESIGN_NAME)
}
