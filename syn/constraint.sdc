# Flamingo-OFDMRX timing constraints (ASAP7 times are in ps)

set clock_port clk
set clock_period 2353

# Port budgets as a share of the period
set input_max [expr {0.20 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.20 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports $clock_port]

# Inputs and outputs
set other_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports $clock_port]]

set_input_delay -clock clk -max $input_max $other_inputs
set_input_delay -clock clk -min $input_min $other_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# rst_n is a false path only where it clears the two flops of
# fmg_sync_reset (at the top and in the synchronizer laid out alone),
# because their synchronous release is what reaches the design. In every
# other unit rst_n is that synchronized reset on the flops' asynchronous
# clears, so it keeps the input delays above and is checked for recovery and
# removal. current_design names the linked top, in the flow as in OpenSTA.
if {[current_design] in {fmg_ofdmrx fmg_sync_reset}} {
  set_false_path -from [get_ports rst_n]
}
