# Figures of the finished layout by corner, for syn/pnr_report.py

set figures [open $::env(REPORTS_DIR)/6_figures.rpt w]
foreach {check delay} {setup max hold min} {
  foreach corner {WC BC} {
    puts $figures "${check}_wns_$corner [worst_slack -$delay -corner $corner]"
    puts $figures "${check}_tns_$corner [total_negative_slack -$delay -corner $corner]"
  }
}

set block [ord::get_db_block]
set instances 0
set macros 0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} { continue }
  incr instances
  if {[$master isBlock]} { incr macros }
}
puts $figures "instances $instances"
puts $figures "macros $macros"

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} { continue }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} { incr unrouted }
}
puts $figures "unrouted_nets $unrouted"
close $figures

report_power -corner WC > $::env(REPORTS_DIR)/6_power_WC.rpt
