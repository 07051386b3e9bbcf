../../../rtl/common/ptl_pkg.sv
../../../rtl/core/ptl_timebase.sv
tb_ptl_timebase.sv
