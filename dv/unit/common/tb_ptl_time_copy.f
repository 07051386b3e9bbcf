-F ../../../rtl/common/common.f
tb_time_ref.sv
tb_time_check.sv
tb_ctime_check.sv
tb_ptl_time_copy.sv
