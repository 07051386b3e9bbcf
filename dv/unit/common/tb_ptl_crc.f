-F ../../../rtl/common/common.f
tb_ptl_crc.sv
