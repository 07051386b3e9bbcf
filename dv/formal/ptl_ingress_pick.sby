[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang ptl_rr_arb.sv ptl_ingress_pick.sv ptl_ingress_pick_prop.sv --top ptl_ingress_pick_prop
prep -top ptl_ingress_pick_prop
async2sync

[files]
../../rtl/common/ptl_rr_arb.sv
../../rtl/core/ptl_ingress_pick.sv
ptl_ingress_pick_prop.sv
