# Clock margins in force, as OpenSTA writes them back out
proc dmi_write_margin { data path } {
  write_sdc -no_timestamp $path
  set handle [open $path]
  set text [read $handle]
  close $handle
  set margin {}
  foreach check {setup hold} {
    if { ![regexp "set_clock_uncertainty\[^\n\]*-$check\[ \t\]+(\[0-9.\]+)" $text -> value] } {
      puts $data "margin\tnone"
      return
    }
    lappend margin $check $value
  }
  puts $data "margin\t[join $margin \t]"
}
