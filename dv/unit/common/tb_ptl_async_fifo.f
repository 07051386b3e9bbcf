-F ../../../rtl/common/common.f
-F ../../checkers/common_chk.f
tb_async_pair.sv
tb_ptl_async_fifo.sv
