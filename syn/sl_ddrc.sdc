# Slamet-DDRC timing constraints, ASAP7 (times in ps)

set clock_period 2500
set io_max [expr {0.30 * $clock_period}]
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk]

# Port delays refer to the clock at the registers of the neighbouring units,
# whose tree is as long as ours. In layout this virtual clock takes the
# latency of the tree once it is built, so that an input is not checked for
# hold against a capture edge the whole tree later.
create_clock -name clk_io -period $clock_period
set_clock_uncertainty -setup 50 [get_clocks {clk clk_io}]
set_clock_uncertainty -hold 20 [get_clocks {clk clk_io}]

# Data ports, with separate maximum and minimum delays. The list is built by
# name so that it reads the same in every timer, some of which have no
# collection commands. A unit laid out alone has the same clock and reset.
set data_inputs {}
foreach port [all_inputs] {
  if {[get_full_name $port] ne "clk"} {
    lappend data_inputs $port
  }
}
set_input_delay -max $io_max -clock clk_io $data_inputs
set_input_delay -min $io_min -clock clk_io $data_inputs
set_output_delay -max $io_max -clock clk_io [all_outputs]
set_output_delay -min $io_min -clock clk_io [all_outputs]

# The reset tree is only built at placement, so before that we leave rst_n
# untimed. The layout flow reads this file with the technology LEF named
# (TECH_LEF), and there rst_n is timed like any other input.
if {![info exists ::env(TECH_LEF)]} {
  set_false_path -from [get_ports rst_n]
}

# frame_sync of the block is asynchronous and enters through the
# synchronizer. sl_ref has an input of the same name, but it carries the
# synchronizer's output and is timed like any other input. Synthesis and
# layout set DESIGN_NAME to the design they read this file for.
if {![info exists ::env(DESIGN_NAME)]} {
  error "DESIGN_NAME must name the design these constraints are read for"
}
if {$::env(DESIGN_NAME) eq "sl_ddrc"} {
  set_false_path -from [get_ports frame_sync]
}

set_load 5 [all_outputs]
