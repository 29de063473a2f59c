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

# A port's far flop sits on the same clock tree as the unit's own flops, so
# once the clock is propagated the port delays are taken from the clock's
# arrival at one of the unit's flops (the first that all_registers lists), not
# from the ideal edge. While the clock is ideal (synthesis, whole-block timing)
# that arrival is zero and nothing changes. Without it, a laid-out unit whose
# inputs reach flops or RAM macros through little logic sees a hold need of
# the whole tree latency (230 to 420 ps in the root-port shim), and its input
# paths are credited with that latency for setup.
set inputs [all_inputs -no_clocks]
set ref_pin [lindex [all_registers -edge_triggered -clock_pins] 0]
if {$ref_pin eq ""} {
  set ref_args {}
} else {
  set ref_args [list -reference_pin $ref_pin]
}
set_input_delay -max $io_max -clock core_clock {*}$ref_args $inputs
set_input_delay -min $io_min -clock core_clock {*}$ref_args $inputs
set_output_delay -max $io_max -clock core_clock {*}$ref_args [all_outputs]
set_output_delay -min $io_min -clock core_clock {*}$ref_args [all_outputs]

# PORT DRIVE AND LOAD
# Every input is driven by BUFx2, the library's weakest buffer (it has no x1),
# and every output drives 4 fF, about a far flop's pin and a short wire.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]

# The reset is synchronous and is timed like any data input, because every
# flop must leave reset in the same cycle. Its fan-out is buffered only after
# placement, so synthesis timing reports leave out paths from rst_n.
