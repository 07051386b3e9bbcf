-F ../../../rtl/port/mac.f
../../checkers/ptl_xgmac_chk.sv
../../checkers/ptl_link_stats_chk.sv
tb_xgmac.sv
