-F ../../../rtl/port/mac.f
../../checkers/ptl_xgmac_chk.sv
tb_xgmac.sv
