-F ../../../rtl/core/bufmgr.f
../../checkers/ptl_bufmgr_chk.sv
tb_bufmgr.sv
