set checks_report $::env(REPORTS_DIR)/6_checks.rpt
set channel [open $checks_report w]
close $channel

proc section {path title} {
  set channel [open $path a]
  puts $channel "== $title"
  close $channel
}

# the clock as the constraints set it
section $checks_report "clock"
set channel [open $checks_report a]
foreach clock [all_clocks] {
  puts $channel "clock [get_name $clock] period [format %.4f [get_property $clock period]]"
}
close $channel

# setup and hold at each corner, after extraction
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    section $checks_report "corner $corner $check worst"
    report_checks -scenes $corner -path_delay $delay -format end -group_path_count 1 \
      -digits 4 -no_line_splits >> $checks_report

    section $checks_report "corner $corner $check failing"
    report_checks -scenes $corner -path_delay $delay -format end -slack_max 0 \
      -group_path_count 1000000 -endpoint_path_count 1 -digits 4 -no_line_splits >> $checks_report
  }
}

# signal nets with two or more pins and no wire
set unrouted {}
set nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  incr nets
  if {[$net getWire] eq "NULL"} { lappend unrouted [$net getName] }
}
section $checks_report "routing"
set channel [open $checks_report a]
puts $channel "nets $nets"
puts $channel "unrouted [llength $unrouted]"
foreach name $unrouted { puts $channel "unrouted net $name" }
close $channel

section $checks_report "end"
