// Binding of the refresh debit cap checker
bind sl_ref sl_ref_cap_chk u_sl_ref_cap_chk (
    .clk      (u_rst_view.clk_checked),
    .rst_n    (u_rst_view.rst_n_seen),
    .debit0   (debit_reg[0]),
    .debit1   (debit_reg[1]),
    .cap_level(cap_reg)
);
