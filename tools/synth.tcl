# arguments OUT_DIR TOP SDC FILE_LIST [NAME=VALUE ..]; libraries, LEF files,
# black boxes, barred cells and threads come from the environment (tools/tools.mk),
# and so do the modules kept as units (SYNTH_KEEP) and the units left out
# (SYNTH_BOXES)
lassign $argv out top sdc file_list
set params [lrange $argv 4 end]
foreach name {SYNTH_KEEP SYNTH_BOXES} {
  if {![info exists env($name)]} { set env($name) {} }
}

# file lists
set sources {}
set includes {}
set defines {}
proc read_file_list {path base} {
  global sources includes defines
  set channel [open $path]
  set text [read $channel]
  close $channel
  regsub -all -line {(//|#).*$} $text {} text
  while {[regexp {\$\{?(\w+)\}?} $text match name]} {
    set text [string map [list $match $::env($name)] $text]
  }
  set words [regexp -all -inline {\S+} $text]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    switch -glob -- $word {
      -F { set list [lindex $words [incr i]]; read_file_list [file join $base $list] [file dirname [file join $base $list]] }
      -f { read_file_list [file join $base [lindex $words [incr i]]] [pwd] }
      +incdir+* { foreach dir [lrange [split $word +] 2 end] { lappend includes [file join $base $dir] } }
      +define+* { foreach name [lrange [split $word +] 2 end] { lappend defines $name } }
      default { lappend sources [file join $base $word] }
    }
  }
}
read_file_list $file_list [file dirname $file_list]

# libraries
foreach lib $env(SYNTH_LIBS) { read_liberty $lib }
read_lef {*}$env(SYNTH_LEFS)
set_dont_use $env(SYNTH_DONT_USE)
set_thread_count $env(SYNTH_THREADS)

# parameters that the top does not declare are dropped, so one build setting
# serves every unit
proc declares {name} {
  global sources top
  foreach path $sources {
    set channel [open $path]
    set text [read $channel]
    close $channel
    if {[regexp "module\\s+$top\\M(.*?)\\mendmodule" $text match body]} {
      return [regexp "parameter\\s+(\\w+\\s+)*$name\\M" $body]
    }
  }
  return 0
}

# design
set options [list -top $top]
foreach param $params {
  if {[declares [lindex [split $param =] 0]]} { lappend options -parameter $param }
}
foreach dir $includes { lappend options -include $dir }
foreach name $defines { lappend options -define $name }
foreach box [concat $env(SYNTH_BLACKBOXES) $env(SYNTH_BOXES)] { lappend options -blackbox $box }
read_rtl {*}$options {*}$sources
set_design_rules -same_polarity
if {[llength $env(SYNTH_KEEP)]} { set_keep_hierarchy {*}$env(SYNTH_KEEP) }
# arrays over 4,096 bits belong in SRAM macros (pcp_ram_1p), as in the layout flow
set_memory_limit 4096
read_sdc $sdc

# the clocks as the constraints set them
set channel [open $out/clocks.rpt w]
foreach clock [all_clocks] {
  puts $channel "clock [get_name $clock] period [get_property $clock period]"
}
close $channel

# The netlist is judged by report_checks, whose wires in the whole design load
# about 5 fF a sink, while the layout estimate that synthesis builds for counts
# 2.1 fF a sink and a share by length. With the estimate's wires 2.5 times as
# heavy, synthesis builds against loads like those of the check, which it
# otherwise missed by up to 0.9 ns on long chains of small cells.
set_layout_estimate -figures {wires 2.5}
synthesize
write_netlist $out/$top.v

# reports, timed at the period of the constraints
report_results > $out/results.rpt
report_cell_usage -flat > $out/cells.rpt
report_checks -path_count 10 -as_given > $out/paths.rpt
report_checks -path_count 1000000 -format end -slack_max 0 -as_given > $out/failing.rpt
report_worst_slack -as_given > $out/wns.rpt
report_check_types > $out/limits.rpt
report_cell_usage > $out/modules.rpt

# every endpoint with its slack, and the worst path into each unit
report_checks -path_count 100000000 -format end -as_given > $out/endpoints.rpt
proc unit_of {pin} {
  set parts [split $pin /]
  if {[llength $parts] > 2} { return [lindex $parts 0] }
  if {[llength $parts] == 2} { return "(top)" }
  return "(ports)"
}
set worst [dict create]
set channel [open $out/endpoints.rpt]
while {[gets $channel line] >= 0} {
  if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+)} $line match pin slack]} { continue }
  set unit [unit_of $pin]
  if {![dict exists $worst $unit] || $slack < [lindex [dict get $worst $unit] 1]} {
    dict set worst $unit [list $pin $slack]
  }
}
close $channel
set channel [open $out/unit_paths.rpt w]
close $channel
dict for {unit entry} $worst {
  report_checks -to [list [lindex $entry 0]] -as_given >> $out/unit_paths.rpt
}
