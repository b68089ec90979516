# Team tool commands. Every other file reaches the simulator, synthesis,
# the router and the equivalence checker through these variables.

SIM          ?= poppy sim
SIM_BATCH    ?= poppy batch
SIM_VERSION  ?= poppy --version
ELAB         ?= gatesyn lint --rules chip --no-latches
SYN          ?= gatesyn
SYN_VERSION  ?= gatesyn --version
PNR          ?= laypnr
EQCHECK      ?= eqcheck

export SIM ELAB SYN PNR EQCHECK
