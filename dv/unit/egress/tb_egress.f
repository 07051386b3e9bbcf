-F ../../../rtl/common/common.f
../../../rtl/core/ptl_egress_reader.sv
../../../rtl/core/ptl_egress.sv
-F ../../checkers/common_chk.f
../../checkers/ptl_egress_chk.sv
tb_egress.sv
