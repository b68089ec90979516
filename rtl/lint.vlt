`verilator_config
// Lint waivers for the shipped build, each with its reason

// The out-of-range flag of each map is read only by its bound checker, which
// asserts that the port never sends such a line
lint_off -rule UNUSEDSIGNAL -file "*rtl/sl_ddrc.v" -match "*map_req_oor*"
