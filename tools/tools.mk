# Team tool commands. Every other file reaches the simulator, synthesis,
# the router and the equivalence checker through these variables.

# One simulation thread and one build thread a test: CI and the lists run a test per
# core, and the simulator's own threads then cost more CPU than they save.
SIM          ?= poppy sim --threads 1 --build-threads 1
SIM_NETLIST  ?= poppy sim
SIM_BATCH    ?= poppy batch
SIM_VERSION  ?= poppy --version
ELAB         ?= gatesyn lint --rules chip --no-latches
SYN          ?= gatesyn
SYN_VERSION  ?= gatesyn --version
PNR          ?= laypnr
EQCHECK      ?= eqcheck

# The simulator's run-time report of a failed assertion, $error or $fatal, which the
# mutant runner takes as evidence that a test ran and failed. Build errors differ.
SIM_ERROR_REPORT ?= ^(ERROR|FATAL): [^ ]+:[0-9]+:

export SIM SIM_NETLIST ELAB SYN PNR EQCHECK SIM_ERROR_REPORT
