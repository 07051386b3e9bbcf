# Credit of one pair under any endpoint (clamp) and under one that keeps the rules
[tasks]
clamp
rules

[options]
mode prove
depth 2
timeout 1200

[engines]
smtbmc bitwuzla

[script]
clamp: read_slang ptl_pkg.sv ptl_credit_pkg.sv ptl_credit_tx.sv ptl_credit_tx_prop.sv --top ptl_credit_tx_prop
rules: read_slang -D ENDPOINT_KEEPS_RULES ptl_pkg.sv ptl_credit_pkg.sv ptl_credit_tx.sv ptl_credit_tx_prop.sv --top ptl_credit_tx_prop
prep -flatten -top ptl_credit_tx_prop
opt_clean -purge
async2sync

[files]
../../rtl/common/ptl_pkg.sv
../../rtl/core/ptl_credit_pkg.sv
../../rtl/core/ptl_credit_tx.sv
ptl_credit_tx_prop.sv
