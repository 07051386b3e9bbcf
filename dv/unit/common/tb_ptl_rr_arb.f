-F ../../../rtl/common/common.f
tb_ptl_rr_arb.sv
-F ../../checkers/common_chk.f
