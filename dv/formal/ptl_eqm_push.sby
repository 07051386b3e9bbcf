# Queue manager order with put-backs to the queue heads
[options]
mode bmc
depth 12
timeout 300

[engines]
abc bmc3

[script]
read_slang -D PUT_BACK ptl_pkg.sv ptl_secded_enc.sv ptl_secded_dec.sv ptl_fifo.sv ptl_rr_arb.sv ptl_ram_1rw.sv ptl_ram_1r1w.sv ptl_eqm_tag.sv ptl_eqm.sv ptl_eqm_prop.sv --top ptl_eqm_prop
prep -flatten -top ptl_eqm_prop
opt_clean -purge
async2sync

[files]
../../rtl/common/ptl_pkg.sv
../../rtl/common/ptl_secded_enc.sv
../../rtl/common/ptl_secded_dec.sv
../../rtl/common/ptl_fifo.sv
../../rtl/common/ptl_rr_arb.sv
../../rtl/common/ptl_ram_1rw.sv
../../rtl/common/ptl_ram_1r1w.sv
../../rtl/core/ptl_eqm_tag.sv
../../rtl/core/ptl_eqm.sv
ptl_eqm_prop.sv
