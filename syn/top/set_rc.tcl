# Wire estimates of the top: the platform's layers, and M8 and M9 over the blocks

source $::env(PLATFORM_DIR)/setRC.tcl

# Resistance from the platform's extraction rules; capacitance taken as M7's,
# which the final extraction replaces
set_layer_rc -layer M8 -resistance 8.44656E-03 -capacitance 1.47030E-01
set_layer_rc -layer M9 -resistance 8.89465E-03 -capacitance 1.47030E-01
