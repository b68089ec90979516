# Synthesis of sl_ddrc, or of one of its units, at the ASAP7 slow corner (RVT), RAMs as kit macros.
# Usage: gatesyn tools/syn.tcl OUT_DIR [TOP [flat|grouped|wiring]]
# The flat pass gives timing and the reports by endpoint. The grouped pass keeps
# every module, optimised across the borders, only to count cells by unit: it
# cannot restructure fan-out over a border, so its slacks are not used. The
# wiring pass builds the top with every unit left as a black box, for the
# equivalence check of the top's own logic. SYN_STAGES names a folder for the
# inner stages that guide the equivalence checker, SYN_REFERENCE a file for the
# reference it proves the netlist against.
set out [lindex $argv 0]
set top sl_ddrc
if {[llength $argv] > 1} { set top [lindex $argv 1] }
set mode flat
if {[llength $argv] > 2} { set mode [lindex $argv 2] }
if {$mode ni {flat grouped wiring}} { error "unknown pass $mode" }
set threads 4
if {[info exists ::env(SYN_THREADS)]} { set threads $::env(SYN_THREADS) }
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
file mkdir $out

foreach lib {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  fakeregfile_64x64.lib
} {
  read_liberty $lib_dir/$lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set files {}
set channel [open rtl/sl_ddrc.f]
foreach line [split [read $channel] "\n"] {
  set line [string trim $line]
  if {[string match "rtl/*.v" $line]} { lappend files $line }
}
close $channel

# Units of the block: label, instance pattern, module
set units {
  port  u_port*           sl_port
  amap  u_amap*           sl_amap
  qos   u_qos*            sl_qos
  sched g_sc*u_sched*     sl_sched
  bank  g_sc*u_bank*      sl_bank
  ecc   g_sc*u_ecc*       sl_ecc
  phy   g_sc*u_phy*       sl_phy
  init  u_init*           sl_init
  csr   u_csr*            sl_csr
  xbar  u_rtn_xbar*       sl_rtn_xbar
  ref   g_sc*u_ref*       sl_ref
  rh    g_sc*u_rh*        sl_rh
  ras   u_ras*            sl_ras
  repair u_repair*        sl_repair
}
set present {}
foreach {label pattern module} $units {
  if {[lsearch -exact $files rtl/$module.v] >= 0} { lappend present $label $pattern $module }
}
if {$mode eq "grouped"} { set_keep_hierarchy -all -across }
set boxes {}
if {$mode eq "wiring"} {
  foreach {label pattern module} $present { lappend boxes -blackbox $module }
  lappend boxes -boxes_by_parameters
}
set stages {}
if {[info exists ::env(SYN_STAGES)] && $::env(SYN_STAGES) ne ""} {
  set stages [list -stages $::env(SYN_STAGES)]
}

read_rtl -top $top -include rtl -define SL_RAM_MACROS=1 {*}$boxes {*}$files
# The constraints tell the block from a unit by DESIGN_NAME, as in layout
set ::env(DESIGN_NAME) $top
read_sdc syn/sl_ddrc.sdc
set_thread_count $threads
synthesize {*}$stages
report_results
if {[info exists ::env(SYN_REFERENCE)] && $::env(SYN_REFERENCE) ne ""} {
  write_reference -findings $::env(SYN_REFERENCE).findings $::env(SYN_REFERENCE)
}
if {$mode eq "wiring"} {
  write_netlist $out/$top.syn.v
} elseif {$mode eq "flat"} {
  report_cell_usage > $out/cells.rpt
  report_checks -path_count 40 -format end > $out/endpoints.rpt
  report_checks -path_count 10 > $out/paths.rpt
  write_netlist $out/$top.syn.v
} else {
  write_netlist $out/$top.grouped.v
}

proc module_total {module} {
  upvar #0 own own children children
  lassign [dict get $own $module] cells registers area
  foreach child [dict get $children $module] {
    lassign [module_total [lindex $child 1]] child_cells child_registers child_area
    incr cells $child_cells
    incr registers $child_registers
    set area [expr {$area + $child_area}]
  }
  return [list $cells $registers $area]
}

# Reports by unit, for the whole block only
if {$top eq "sl_ddrc" && $mode eq "flat"} {
  # Worst register endpoint inside each unit
  file delete -force $out/units.rpt
  foreach {label pattern module} $present {
    set report [open $out/units.rpt a]
    puts $report "UNIT $label"
    close $report
    report_checks -path_count 1 -format end -to [get_pins -hierarchical $pattern/D] >> $out/units.rpt
  }

  # Ten worst endpoints, each with the unit that holds it
  proc unit_of {name} {
    upvar #0 present present
    foreach {label pattern module} $present {
      if {[string match $pattern $name]} { return $module }
    }
    if {[string match {*/D} $name] || [string match {*/*} $name]} { return top }
    return output
  }
  set report [open $out/worst.rpt w]
  puts $report [format "%10s  %-12s %s" Slack Unit Endpoint]
  set count 0
  set channel [open $out/endpoints.rpt]
  while {[gets $channel line] >= 0 && $count < 10} {
    if {[regexp {^Endpoint (\S+), slack (\S+),} $line -> endpoint slack]} {
      puts $report [format "%10.1f  %-12s %s" $slack [unit_of $endpoint] $endpoint]
      incr count
    }
  }
  close $channel
  close $report
  if {$count < 10} { error "endpoints.rpt holds $count endpoints, not 10" }

  # Endpoints under the +150 ps margin, counted by unit
  report_checks -path_count 1000000 -slack_max 150 -format end > $out/margin_endpoints.rpt
  set below [dict create]
  set negative [dict create]
  foreach {label pattern module} $present {
    dict set below $module 0
    dict set negative $module 0
  }
  foreach name {top output} {
    dict set below $name 0
    dict set negative $name 0
  }
  set channel [open $out/margin_endpoints.rpt]
  while {[gets $channel line] >= 0} {
    if {[string trim $line] eq ""} { continue }
    if {![regexp {^Endpoint (\S+), slack (\S+),} $line -> endpoint slack]} {
      error "margin_endpoints.rpt: unread line: $line"
    }
    set unit [unit_of $endpoint]
    dict incr below $unit
    if {$slack < 0} { dict incr negative $unit }
  }
  close $channel
  set report [open $out/margin.rpt w]
  puts $report [format "%-12s %10s %10s" Unit "Below+150" Negative]
  set total 0
  set total_negative 0
  dict for {unit count} $below {
    puts $report [format "%-12s %10d %10d" $unit $count [dict get $negative $unit]]
    incr total $count
    incr total_negative [dict get $negative $unit]
  }
  puts $report [format "%-12s %10d %10d" total $total $total_negative]
  close $report

  # Register bits by unit in the flat netlist
  set unit_registers [dict create]
  foreach {label pattern module} $present { dict set unit_registers $module 0 }
  dict set unit_registers top 0
  foreach cell [all_registers -cells] {
    if {[get_property $cell is_macro]} { continue }
    dict incr unit_registers [unit_of [get_full_name $cell]/D]
  }
  set report [open $out/registers.rpt w]
  puts $report [format "%-12s %10s" Unit Registers]
  set total 0
  dict for {module bits} $unit_registers {
    puts $report [format "%-12s %10d" $module $bits]
    incr total $bits
  }
  puts $report [format "%-12s %10d" total $total]
  close $report

  # Register groups of over 4,096 bits, which belong behind the RAM wrapper
  set groups [dict create]
  foreach cell [all_registers -cells] {
    if {[get_property $cell is_macro]} { continue }
    set name [get_full_name $cell]
    regsub {\$.*$} $name {} name
    regsub {(\[[0-9]+\])+$} $name {} name
    dict incr groups $name
  }
  set report [open $out/storage.rpt w]
  puts $report "Register groups of over 4096 bits outside the RAM macros"
  dict for {name bits} $groups {
    if {$bits > 4096} { puts $report [format "%8d %s" $bits $name] }
  }
  close $report
  report_memories > $out/memories.rpt
}
if {$top eq "sl_ddrc" && $mode eq "grouped"} {
  # Cells, registers and area by unit, read back from the hierarchical netlist
  set cell_area [dict create]
  foreach cell [get_lib_cells */*] {
    dict set cell_area [get_name $cell] [get_property $cell area]
  }
  set register_types [dict create]
  foreach cell [all_registers -cells] {
    if {![get_property $cell is_macro]} {
      dict set register_types [get_property $cell ref_name] 1
    }
  }

  set own [dict create]
  set children [dict create]
  set module ""
  set channel [open $out/$top.grouped.v]
  while {[gets $channel line] >= 0} {
    if {[regexp {^module\s+\\?(\S+)\s*\(} $line -> name]} {
      set module $name
      dict set own $module [list 0 0 0.0]
      dict set children $module {}
    } elseif {$module ne "" && [regexp {^\s+\\?(\S+)\s+\\?(\S+)\s*\($} $line -> type instance]} {
      if {[dict exists $cell_area $type]} {
        lassign [dict get $own $module] cells registers area
        incr cells
        if {[dict exists $register_types $type]} { incr registers }
        set area [expr {$area + [dict get $cell_area $type]}]
        dict set own $module [list $cells $registers $area]
      } else {
        dict lappend children $module [list $instance $type]
      }
    }
  }
  close $channel

  set report [open $out/units_area.rpt w]
  puts $report [format "%-8s %9s %10s %10s %12s" Unit Instances Cells Registers Area]
  foreach {label pattern module} $present {
    set sum [list 0 0 0 0.0]
    foreach child [dict get $children $top] {
      lassign $child instance type
      if {[string match $pattern $instance]} {
        lassign [module_total $type] cells registers area
        lassign $sum count all_cells all_registers all_area
        set sum [list [incr count] [incr all_cells $cells] [incr all_registers $registers] \
            [expr {$all_area + $area}]]
      }
    }
    lassign $sum count cells registers area
    if {$count == 0} { error "no instance of $module matches $pattern" }
    puts $report [format "%-8s %9d %10d %10d %12.1f" $label $count $cells $registers $area]
  }
  lassign [module_total $top] cells registers area
  lassign [dict get $own $top] top_cells top_registers top_area
  puts $report [format "%-8s %9s %10d %10d %12.1f" top - $top_cells $top_registers $top_area]
  puts $report [format "%-8s %9s %10d %10d %12.1f" total - $cells $registers $area]
  close $report
}
