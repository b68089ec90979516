+incdir+rtl
+incdir+dv/unit
rtl/sl_phy.v
dv/checkers/sl_phy_chk.sv
dv/checkers/sl_rst_view.sv
dv/checkers/sl_phy_bind.sv
dv/unit/phy/tb_sl_phy.sv
