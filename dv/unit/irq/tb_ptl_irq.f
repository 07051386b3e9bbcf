../../../rtl/common/ptl_pkg.sv
../../../rtl/common/ptl_sync.sv
../../../rtl/core/ptl_irq.sv
tb_ptl_irq.sv
