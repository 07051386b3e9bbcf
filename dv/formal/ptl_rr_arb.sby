[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang ptl_rr_arb.sv ptl_rr_arb_prop.sv --top ptl_rr_arb_prop
prep -top ptl_rr_arb_prop
async2sync

[files]
../../rtl/common/ptl_rr_arb.sv
ptl_rr_arb_prop.sv
