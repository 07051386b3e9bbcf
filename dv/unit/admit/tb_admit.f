-F ../../../rtl/common/common.f
../../../rtl/core/ptl_stream_pkg.sv
../../../rtl/core/ptl_admit.sv
-F ../../checkers/common_chk.f
../../checkers/ptl_admit_chk.sv
tb_admit.sv
