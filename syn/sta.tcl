# Slow-corner timing of the synthesized netlist, run through the flow's loader.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# The reset net has no buffers before placement, so its paths are left out
# here. The constraint file still times it for layout.
set_false_path -from [get_ports rst_n]

sta::redirect_file_begin $::env(REPORTS_DIR)/pls_sta.rpt
report_worst_slack -max -digits 0
report_tns -digits 0
report_design_area
sta::redirect_file_end

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout} -digits 0 > $::env(REPORTS_DIR)/pls_sta_paths.rpt
