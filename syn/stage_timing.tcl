# Setup of a unit netlist from make pnr-synth against the current SDC
source $::env(SCRIPTS_DIR)/load.tcl
source_env_var_if_exists PLATFORM_TCL
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(SDC_FILE)

# Both corners are read, and the worst setup is that of WC
report_worst_slack -max -digits 1
report_tns -digits 1

report_checks -path_delay max -format end -group_path_count 10 \
  -endpoint_path_count 1 -digits 1
report_checks -path_delay max -fields {fanout} -digits 1

# The worst path into a register, apart from the output ports
report_checks -path_delay max -to [all_registers -data_pins] -fields {fanout} -digits 1

set failing [find_timing_paths -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -slack_max 0]
puts "failing endpoints [llength $failing]"
