# LIBRARIES
set lib_dir $::env(PLS_LIB_DIR)
foreach lib {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  fakeregfile_32x46.lib
  fakeregfile_64x64.lib
  fakeregfile_128x64.lib
} {
  read_liberty $lib_dir/$lib
}

# NETLIST AND LAUNCH RING
# Every data input is driven from a launch flop in the ring instead of carrying
# set_input_delay. OpenSTA keeps a separate tag for each input delay, and its
# search time grows faster than the square of the port count (pls_top has
# 77,848 input bits).
set design $::env(DESIGN_NAME)
read_verilog $::env(PLS_SYN_RESULTS)/1_2_yosys.v
read_verilog $::env(PLS_STA_RING)
link_design ${design}_sta

# CLOCKS AND PORT BUDGETS
# These repeat the period and the 20% port budget of constraint.sdc. The ring
# clock rises 60 ps early so that the launch flop's clock-to-output delay puts
# the input arrival at about 600 ps. rst_n has no budget and stays untimed,
# because its fan-out is buffered only after placement.
set clk_period 3000
set io_max [expr {$clk_period * 0.20}]
set ring_edge [expr {$io_max - 60}]
create_clock -name core_clock -period $clk_period [get_ports clk]
create_clock -name io_clock -period $clk_period \
  -waveform [list $ring_edge [expr {$ring_edge + $clk_period / 2}]] [get_ports io_clk]
set_output_delay $io_max -clock core_clock [all_outputs]

# PORT DRIVE AND LOAD
# The ring drives each input through the BUFx2 that constraint.sdc names as the
# driving cell, and every output carries its 4 fF load.
set_load 4 [all_outputs]

# REPORTS
set reports $::env(PLS_SYN_REPORTS)
sta::redirect_file_begin $reports/pls_sta.rpt
report_worst_slack -max -digits 0
report_tns -digits 0
sta::redirect_file_end

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout net} -digits 0 > $reports/pls_sta_paths.rpt

# PATH CLASSES
proc report_worst_class {label from to} {
  set path [lindex [find_timing_paths -path_delay max -group_path_count 1 -from $from -to $to] 0]
  if {$path eq ""} {
    puts "class $label none"
  } else {
    puts [format "class %s %.0f %s %s" $label [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  }
}

set registers [all_registers -clock core_clock]
set launch [all_registers -clock io_clock]
sta::redirect_file_begin $reports/pls_sta_classes.rpt
report_worst_class register_to_register $registers $registers
report_worst_class input_to_register $launch $registers
report_worst_class register_to_output $registers [all_outputs]
report_worst_class input_to_output $launch [all_outputs]
sta::redirect_file_end
