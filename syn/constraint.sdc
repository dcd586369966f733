# One core clock at 384 MHz; ASAP7 works in picoseconds
current_design dmi_ifu

set clk_period 2604
create_clock -name core_clock -period $clk_period [get_ports clk]

# Port budgets: a register on the far side takes at most 40 percent of the cycle
set io_max [expr $clk_period * 0.40]
set io_min [expr $clk_period * 0.05]
set_input_delay -max $io_max -clock core_clock [all_inputs -no_clocks]
set_input_delay -min $io_min -clock core_clock [all_inputs -no_clocks]
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]
