-F ../../../rtl/port/host.f
../../checkers/ptl_host_chk.sv
../../checkers/ptl_link_stats_chk.sv
tb_host.sv
