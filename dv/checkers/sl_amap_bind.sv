// Address map checker binding

bind sl_amap sl_amap_chk u_sl_amap_chk (.*);
