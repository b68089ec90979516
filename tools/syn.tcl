# Synthesis of sl_ddrc at the ASAP7 slow corner (RVT), RAMs as kit macros.
# Usage: gatesyn tools/syn.tcl OUT_DIR
set out [lindex $argv 0]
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
foreach line [split [read [open rtl/sl_ddrc.f]] "\n"] {
  set line [string trim $line]
  if {[string match "rtl/*.v" $line]} { lappend files $line }
}
read_rtl -top sl_ddrc -include rtl -define SL_RAM_MACROS=1 {*}$files
read_sdc syn/sl_ddrc.sdc
set_thread_count 8
synthesize
report_results
report_cell_usage > $out/cells.rpt
report_checks -path_count 40 -format end > $out/endpoints.rpt
report_checks -path_count 10 > $out/paths.rpt

# Worst register endpoint inside each unit
file delete -force $out/units.rpt
foreach {unit pattern} {
  port u_port* amap u_amap* qos u_qos* sched g_sc*u_sched* bank g_sc*u_bank*
  ecc g_sc*u_ecc* phy g_sc*u_phy* init u_init* csr u_csr* xbar u_rtn_xbar*
} {
  set label [open $out/units.rpt a]
  puts $label "UNIT $unit"
  close $label
  report_checks -path_count 1 -format end -to [get_pins -hierarchical $pattern/D] >> $out/units.rpt
}
write_netlist $out/sl_ddrc.syn.v
