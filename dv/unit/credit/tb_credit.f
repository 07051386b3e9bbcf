../../../rtl/common/ptl_pkg.sv
../../../rtl/common/ptl_rr_arb.sv
../../../rtl/core/ptl_credit_pkg.sv
../../../rtl/core/ptl_credit_window.sv
../../../rtl/core/ptl_credit_tx.sv
../../../rtl/core/ptl_credit_sums.sv
../../../rtl/core/ptl_credit_grant.sv
../../../rtl/core/ptl_credit.sv
../../checkers/ptl_credit_chk.sv
tb_credit.sv
