-F ../../../rtl/common/common.f
../../../rtl/core/ptl_stream_pkg.sv
../../../rtl/core/ptl_frer_count.sv
tb_frer_count.sv
