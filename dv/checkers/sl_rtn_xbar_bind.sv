// Return crossbar checker binding

bind sl_rtn_xbar sl_rtn_xbar_chk u_sl_rtn_xbar_chk (.*);
