# Sign-off figures of the routed unit, one line each, for the layout report
#
# Runs at the end of the final report, on the extracted parasitics.
set report_file [open $::env(REPORTS_DIR)/kpd_signoff.rpt w]

foreach corner $::env(CORNERS) {
  foreach {side option} {setup -max hold -min} {
    set wns [worst_slack $option -corner $corner]
    set tns [total_negative_slack $option -corner $corner]
    puts $report_file [format "slack %s %s wns %.1f tns %.1f" $corner $side $wns $tns]
  }
}

# Signal nets with two or more terminals and no wire
set block [ord::get_db_block]
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set terminals [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terminals < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report_file "nets signal $signal_nets unrouted $unrouted"

set cells 0
set area 0.0
set units [[$block getDb] getDbuPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $units / $units}]
}
puts $report_file [format "cells %d area %.1f" $cells $area]
close $report_file
