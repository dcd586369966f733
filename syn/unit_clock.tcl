# TREE MARGINS
# The SDC takes its clock margins after the tree once dmi_clock_tree is set.
set ::dmi_clock_tree 1
if { [llength [get_clocks -quiet unit_clock]] == 0 } {
  read_sdc $::env(DMI_SDC_FILE)
  set_propagated_clock [all_clocks]
  puts "unit clock: no unit ports"
  return
}

# FASTEST SINK
# The register clock pin with the least arrival at BC stands for the far
# side's flop. Macro clock pins are left out, because the far side of every
# unit port is a flop.
set reference ""
set reference_min 0.0
foreach pin [all_registers -edge_triggered -clock_pins] {
  set arrival [get_property $pin arrival_min_rise]
  if { ![string is double -strict $arrival] } {
    continue
  }
  if { $reference == "" || $arrival < $reference_min } {
    set reference $pin
    set reference_min $arrival
  }
}
if { $reference == "" } {
  error "unit clock: no register clock pin with a clock arrival"
}

# RETIME THE UNIT PORTS
# The SDC is read again with the reference set, which moves every unit port
# from the virtual clock to the core clock at that pin. Deleting the virtual
# clock first also deletes the delays that were set against it.
set ::dmi_clock_reference [get_full_name $reference]
delete_clock [get_clocks unit_clock]
read_sdc $::env(DMI_SDC_FILE)
set_propagated_clock [all_clocks]

# LATENCY PER CORNER
set note [open $::env(REPORTS_DIR)/4_unit_clock.txt w]
set line "reference\t$::dmi_clock_reference"
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_arrival -scene $corner -digits 1 $reference
  set text [sta::redirect_string_end]
  if { ![regexp {\(core_clock \^\) r ([0-9.]+):([0-9.]+)} $text -> early late] } {
    error "unit clock: no $corner arrival at $::dmi_clock_reference"
  }
  append line "\t$corner\t$early\t$late"
}
puts $note $line
close $note
puts "unit clock: $line"
