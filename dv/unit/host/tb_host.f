-F ../../../rtl/port/host.f
../../checkers/ptl_host_chk.sv
tb_host.sv
