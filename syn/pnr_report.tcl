# Timing, routing and cell count of one routed unit
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set results_dir $::env(RESULTS_DIR)
set data [open $::env(REPORTS_DIR)/pnr_summary.dat w]
puts $data "design\t$::env(DESIGN_NAME)\t$::env(VERILOG_TOP_PARAMS)"
source [file join [file dirname [info script]] margin.tcl]
dmi_write_margin $data $::env(REPORTS_DIR)/pnr_margin.sdc

# PARASITICS
# Without the extracted file the slack would come from estimates, so its
# absence is written down and the summary fails the run.
set spef $results_dir/6_final.spef
if { [file exists $spef] } {
  read_spef $spef
  puts $data "parasitics\tspef"
} else {
  estimate_parasitics -global_routing
  puts $data "parasitics\testimate"
}
set_propagated_clock [all_clocks]

# UNIT CLOCK
# A unit run must have had its ports moved onto the clock tree (see the
# unit ports of the SDC), and its reference sink's arrival at each corner
# is the latency its ports were signed off with.
set reference_file $::env(REPORTS_DIR)/4_unit_clock.txt
if { [llength [get_clocks -quiet unit_clock]] > 0 } {
  puts $data "clock\tvirtual"
} elseif { [file exists $reference_file] } {
  set note [open $reference_file]
  set reference [lindex [split [gets $note] "\t"] 1]
  close $note
  set line "clock\t$reference"
  foreach corner $::env(CORNERS) {
    sta::redirect_string_begin
    report_arrival -scene $corner -digits 1 [get_pins $reference]
    set text [sta::redirect_string_end]
    if { [regexp {\(core_clock \^\) r ([0-9.]+):([0-9.]+)} $text -> early late] } {
      append line "\t$corner\t$early\t$late"
    } else {
      append line "\t$corner\tnone\tnone"
    }
  }
  puts $data $line
} else {
  puts $data "clock\tnone"
}

# SLACK PER CORNER
set report_file $::env(REPORTS_DIR)/pnr_paths.rpt
close [open $report_file w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -scenes $corner -path_delay $delay \
      -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
    if { [llength $ends] == 0 } {
      puts $data "slack\t$corner\t$check\tnone"
      continue
    }
    set end [lindex $ends 0]
    set start_pin [get_full_name [get_property $end startpoint]]
    set end_pin [get_full_name [get_property $end endpoint]]
    puts $data "slack\t$corner\t$check\t[format %.1f [get_property $end slack]]\t$start_pin\t$end_pin"
    report_checks -scenes $corner -path_delay $delay -group_path_count 3 \
      -endpoint_path_count 1 -sort_by_slack -fields {fanout input_pin} -digits 1 \
      >> $report_file
  }
}

# UNROUTED NETS
set block [ord::get_db_block]
set unrouted 0
set nets 0
foreach net [$block getNets] {
  if { [$net getSigType] == "POWER" || [$net getSigType] == "GROUND" } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $data "nets\t$nets\t$unrouted"

# CELLS
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set cells 0
set cell_area 0.0
set macros 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] == "CORE_WELLTAP" } {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / ($dbu * $dbu)}]
puts $data "cells\t$cells\t[format %.1f $cell_area]\t$macros\t[format %.1f $macro_area]\t[format %.1f $die_area]"
puts $data "end"
close $data
