`verilator_config
// Lint waivers for the shipped build, each with its reason

// The refresh, row-hammer and reliability units are not yet in the design: the
// top leaves their result pins open, and their configuration (refresh, row-hammer,
// scrub, self-refresh request, TIM6) and the synchronized frame boundary unread
lint_off -rule PINCONNECTEMPTY -file "*rtl/sl_ddrc.v"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sl_ddrc.v" -match "*frame_sync_q*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sl_ddrc.v" -match "*ctrl_sr_req*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sl_ddrc.v" -match "*cfg_tim*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sl_ddrc.v" -match "*cfg_ref_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sl_ddrc.v" -match "*cfg_rh*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sl_ddrc.v" -match "*cfg_scrub_interval*"

// The out-of-range flag of each map is read only by its bound checker, which
// asserts that the port never sends such a line
lint_off -rule UNUSEDSIGNAL -file "*rtl/sl_ddrc.v" -match "*map_req_oor*"
