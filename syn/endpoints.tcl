# Worst setup path into named register groups of a synthesized unit
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_file $::env(REPORTS_DIR)/synth_endpoints.rpt
set data [open $::env(REPORTS_DIR)/synth_endpoints.dat w]
close [open $report_file w]

# VIEWS
# Every path, the paths from the ports named in DMI_ENDPOINT_FROM, and the
# paths that start at registers
proc report_groups { data report_file view from } {
  foreach corner $::env(CORNERS) {
    foreach pattern $::env(DMI_ENDPOINTS) {
      set pins [get_pins -quiet "*${pattern}*/D"]
      if { [llength $pins] == 0 } {
        puts $data "$view\t$corner\t$pattern\tnone"
        continue
      }
      if { [llength $from] > 0 } {
        set ends [find_timing_paths -scenes $corner -from $from -to $pins -path_delay max \
          -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
      } else {
        set ends [find_timing_paths -scenes $corner -to $pins -path_delay max \
          -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
      }
      if { [llength $ends] == 0 } {
        puts $data "$view\t$corner\t$pattern\t[llength $pins]\tno path"
        continue
      }
      set end [lindex $ends 0]
      set slack [format %.1f [get_property $end slack]]
      set start_pin [get_full_name [get_property $end startpoint]]
      set end_pin [get_full_name [get_property $end endpoint]]
      puts $data "$view\t$corner\t$pattern\t[llength $pins]\t$slack\t$start_pin\t$end_pin"
      if { $corner == $::env(CORNER) } {
        set report [open $report_file a]
        puts $report "VIEW $view"
        close $report
        if { [llength $from] > 0 } {
          report_checks -scenes $corner -from $from -to $pins -path_delay max \
            -group_path_count 1 -endpoint_path_count 1 -fields {fanout} -digits 1 >> $report_file
        } else {
          report_checks -scenes $corner -to $pins -path_delay max -group_path_count 1 \
            -endpoint_path_count 1 -fields {fanout} -digits 1 >> $report_file
        }
      }
    }
  }
}

report_groups $data $report_file all {}
set from_ports {}
foreach pattern $::env(DMI_ENDPOINT_FROM) {
  set from_ports [concat $from_ports [get_ports -quiet $pattern]]
}
if { [llength $from_ports] > 0 } {
  report_groups $data $report_file from $from_ports
}
set_false_path -from [all_inputs -no_clocks]
report_groups $data $report_file registers {}

puts $data "end"
close $data
