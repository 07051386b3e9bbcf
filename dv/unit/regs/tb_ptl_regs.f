../../../rtl/common/ptl_pkg.sv
../../../rtl/common/ptl_sync.sv
../../../rtl/core/ptl_regs.sv
tb_ptl_regs.sv
../../checkers/ptl_regs_chk.sv
../../checkers/ptl_regs_bind.sv
