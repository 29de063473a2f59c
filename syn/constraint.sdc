current_design pls_top

set clk_period 3000
set io_max [expr $clk_period * 0.2]
set io_min 20

create_clock -name core_clock -period $clk_period [get_ports clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $io_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

# The reset is a synchronous data input with a full cycle, and its tree is
# built after placement, so it is timed as a data pin with the other inputs.
set_input_delay -max $io_max -clock core_clock [get_ports rst_n]
set_input_delay -min $io_min -clock core_clock [get_ports rst_n]
