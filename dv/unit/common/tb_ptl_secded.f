-F ../../../rtl/common/common.f
tb_secded_width.sv
tb_ptl_secded.sv
-F ../../checkers/common_chk.f
