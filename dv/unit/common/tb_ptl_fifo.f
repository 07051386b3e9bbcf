-F ../../../rtl/common/common.f
-F ../../checkers/common_chk.f
tb_fifo_depth.sv
tb_ptl_fifo.sv
