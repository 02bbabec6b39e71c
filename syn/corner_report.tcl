# Sign-off summary of a routed block, written to reports/.../6_corners.rpt.

set corner_report [file join $::env(REPORTS_DIR) 6_corners.rpt]
set summary [open $corner_report w]

# NETS WITHOUT WIRES
set open_nets 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pin_count [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pin_count > 1 && [$net getWire] eq "NULL" } {
    incr open_nets
    puts $summary "net without wire: [$net getName]"
  }
}
puts $summary "nets without wires: $open_nets"
close $summary

# WORST SLACK BY CORNER
proc append_line { file_name text } {
  set channel [open $file_name a]
  puts $channel $text
  close $channel
}

foreach corner $::env(CORNERS) {
  foreach check {max min} {
    append_line $corner_report "corner $corner, path_delay $check"
    tee -file $corner_report -append \
      [list report_checks -path_delay $check -corner $corner -format slack_only]
  }
}

# PORTS WITHOUT DELAYS
append_line $corner_report "check_setup -no_input_delay -no_output_delay"
tee -file $corner_report -append [list check_setup -verbose -no_input_delay -no_output_delay]
