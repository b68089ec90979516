# Hook of the flow's first step (POST_SYNTH_TCL, set by pnr.sh): the port clock
# clk_io takes the latency of the tree at the registers, at every later step.
align_virtual_clocks -follow
