../../../rtl/common/ptl_pkg.sv
../../../rtl/common/ptl_rr_arb.sv
../../../rtl/core/ptl_link_loss.sv
-F ../../checkers/common_chk.f
../../checkers/ptl_link_loss_chk.sv
tb_link_loss.sv
