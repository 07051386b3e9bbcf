-F ../../../rtl/common/common.f
../../../rtl/core/ptl_stream_pkg.sv
../../../rtl/core/ptl_psfp_window.sv
../../../rtl/core/ptl_frer_queue.sv
../../../rtl/core/ptl_frer.sv
-F ../../checkers/common_chk.f
../../checkers/ptl_frer_queue_chk.sv
../../checkers/ptl_frer_chk.sv
tb_frer.sv
