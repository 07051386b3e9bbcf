-F ../../../rtl/common/common.f
../../../rtl/core/ptl_stream_pkg.sv
../../../rtl/core/ptl_psfp_window.sv
../../../rtl/core/ptl_psfp.sv
-F ../../checkers/common_chk.f
../../checkers/ptl_psfp_chk.sv
tb_psfp.sv
