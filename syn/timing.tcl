# Setup timing, cell area and macro count of the synthesized netlist
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

source [file join [file dirname [info script]] margin.tcl]

set report_dir $::env(REPORTS_DIR)
set data [open $report_dir/synth_summary.dat w]
dmi_write_margin $data $report_dir/synth_margin.sdc
set path_count 10
set fail_limit 50000

# UNITS
proc inst_unit { name } {
  set parts [split $name "/."]
  if { [llength $parts] < 2 } {
    return top
  }
  return [lindex $parts 0]
}

proc pin_unit { name } {
  if { [string first / $name] < 0 } {
    return port
  }
  return [inst_unit [file dirname $name]]
}

# FAILING ENDPOINTS
# Every failing endpoint, grouped by the unit of its worst start and its end
proc list_failing { data corner count_tag pair_tag limit } {
  set failing [find_timing_paths -scenes $corner -path_delay max \
    -group_path_count $limit -endpoint_path_count 1 -slack_max 0]
  puts $data "$count_tag\t$corner\t[llength $failing]\t$limit"
  array set pairs {}
  foreach end $failing {
    set start_unit [pin_unit [get_full_name [get_property $end startpoint]]]
    set end_unit [pin_unit [get_full_name [get_property $end endpoint]]]
    set key "$start_unit\t$end_unit"
    set slack [get_property $end slack]
    if { ![info exists pairs($key)] } {
      set pairs($key) [list 0 $slack]
    }
    lassign $pairs($key) count worst
    set pairs($key) [list [expr {$count + 1}] [expr {min($worst, $slack)}]]
  }
  foreach key [array names pairs] {
    lassign $pairs($key) count worst
    puts $data "$pair_tag\t$corner\t$key\t$count\t[format %.1f $worst]"
  }
}

# WORST ARRIVAL
# Before placement every required time is at most one period, so an endpoint
# whose data arrives later than the period less the search window has a slack
# inside the window. The latest arrival among those paths is therefore the
# latest of the whole design whenever it lies past the window's start.
set arrival_window 800.0
proc worst_arrival { data corner } {
  global arrival_window
  set latest ""
  set latest_end ""
  foreach end [find_timing_paths -scenes $corner -path_delay max -group_path_count 200000 \
      -endpoint_path_count 1 -slack_max $arrival_window] {
    set points [get_property $end points]
    set arrival [get_property [lindex $points end] arrival]
    if { $latest == "" || $arrival > $latest } {
      set latest $arrival
      set latest_end [get_full_name [get_property $end endpoint]]
    }
  }
  if { $latest == "" } {
    puts $data "arrival\t$corner\tbelow\t[format %.1f $arrival_window]"
  } else {
    puts $data "arrival\t$corner\t[format %.1f $latest]\t[format %.1f $arrival_window]\t$latest_end"
  }
}

# CORNERS
set report_file $report_dir/synth_paths.rpt
close [open $report_file w]
foreach corner $::env(CORNERS) {
  set ends [find_timing_paths -scenes $corner -path_delay max \
    -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack]
  if { [llength $ends] == 0 } {
    puts $data "corner\t$corner\tnone"
    continue
  }
  puts $data "corner\t$corner\t[format %.1f [get_property [lindex $ends 0] slack]]"
  foreach end $ends {
    set start_pin [get_full_name [get_property $end startpoint]]
    set end_pin [get_full_name [get_property $end endpoint]]
    set slack [format %.1f [get_property $end slack]]
    puts $data "path\t$corner\t$slack\t[pin_unit $start_pin]\t$start_pin\t[pin_unit $end_pin]\t$end_pin"
  }
  report_checks -scenes $corner -path_delay max -group_path_count $path_count \
    -endpoint_path_count 1 -sort_by_slack -fields {fanout input_pin} -digits 1 \
    >> $report_file

  list_failing $data $corner failing pair $fail_limit
  worst_arrival $data $corner
}

# REGISTER PATHS
# The input ports start the worst path of most failing endpoints and hide the
# register paths behind them, so the failing endpoints are listed again with
# the inputs cut. The verdict above includes every path.
set_false_path -from [all_inputs -no_clocks]
foreach corner $::env(CORNERS) {
  list_failing $data $corner failing_internal pair_internal $fail_limit
}

# CELLS AND MACROS
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
array set cell_count {}
array set cell_area {}
array set macro_count {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set unit [inst_unit [$inst getName]]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if { [$master isBlock] } {
    set key "$unit\t[$master getName]"
    if { ![info exists macro_count($key)] } {
      set macro_count($key) 0
    }
    incr macro_count($key)
    set unit_key "$unit\tmacro"
  } else {
    set unit_key "$unit\tcell"
  }
  if { ![info exists cell_count($unit_key)] } {
    set cell_count($unit_key) 0
    set cell_area($unit_key) 0.0
  }
  incr cell_count($unit_key)
  set cell_area($unit_key) [expr {$cell_area($unit_key) + $area}]
}
foreach key [lsort [array names cell_count]] {
  puts $data "area\t$key\t$cell_count($key)\t[format %.1f $cell_area($key)]"
}
foreach key [lsort [array names macro_count]] {
  puts $data "macro\t$key\t$macro_count($key)"
}

# EXPECTED MACROS
foreach entry $::env(DMI_EXPECTED_MACROS) {
  lassign [split $entry :] name count
  puts $data "expect\t$name\t$count"
}
foreach name $::env(DMI_FLOP_ARRAYS) {
  puts $data "flops\t$name"
}
puts $data "end"
close $data
