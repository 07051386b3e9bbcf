-F ../../../rtl/common/common.f
../../../rtl/core/ptl_stream_pkg.sv
../../../rtl/core/ptl_frer_count.sv
../../checkers/ptl_frer_count_chk.sv
tb_frer_count.sv
