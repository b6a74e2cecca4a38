# Hamadan-MIMO timing constraints
# ASAP7 libraries are in picoseconds. The clock is 575 MHz.

create_clock -name clk -period 1739 [get_ports clk]

# Inputs and outputs are timed as register to register within the unit
set_input_delay 0 -clock clk [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_output_delay 0 -clock clk [all_outputs]

# The synchronous reset is buffered only after placement, so its paths are
# left out until then.
set_false_path -from [get_ports rst_n]
