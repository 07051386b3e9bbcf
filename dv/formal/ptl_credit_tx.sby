[options]
mode bmc
depth 4
timeout 120

[engines]
smtbmc yices

[script]
read_slang ptl_pkg.sv ptl_credit_pkg.sv ptl_credit_tx.sv ptl_credit_tx_prop.sv --top ptl_credit_tx_prop
prep -flatten -top ptl_credit_tx_prop
opt_clean -purge
async2sync

[files]
../../rtl/common/ptl_pkg.sv
../../rtl/core/ptl_credit_pkg.sv
../../rtl/core/ptl_credit_tx.sv
ptl_credit_tx_prop.sv
