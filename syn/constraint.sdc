current_design $::env(DESIGN_NAME)

# CLOCK
set clk_period 3000
create_clock -name core_clock -period $clk_period [get_ports clk]

# PORT DELAYS
# Every port sees 20% of the period outside the block at the slow corner and
# 2% at the fast corner, so a port path keeps 80% of the cycle inside.
set io_max_fraction 0.20
set io_min_fraction 0.02
set io_max [expr {$clk_period * $io_max_fraction}]
set io_min [expr {$clk_period * $io_min_fraction}]

set inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock core_clock $inputs
set_input_delay -min $io_min -clock core_clock $inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

# The reset is synchronous and is timed like any data input, because every
# flop must leave reset in the same cycle. Its fan-out is buffered only after
# placement, so synthesis timing reports leave out paths from rst_n.
