-F ../../../rtl/port/link.f
-F ../../checkers/common_chk.f
../../checkers/ptl_link_chk.sv
../../checkers/ptl_link_stats_chk.sv
tb_frame_sink.sv
tb_link.sv
