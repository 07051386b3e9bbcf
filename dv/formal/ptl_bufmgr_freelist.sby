[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang ptl_pkg.sv ptl_bufmgr_pkg.sv ptl_secded_enc.sv ptl_secded_dec.sv ptl_fifo.sv ptl_ram_1r1w.sv ptl_bufmgr_freelist.sv ptl_bufmgr_freelist_prop.sv --top ptl_bufmgr_freelist_prop
prep -flatten -top ptl_bufmgr_freelist_prop
opt_clean -purge
async2sync

[files]
../../rtl/common/ptl_pkg.sv
../../rtl/core/ptl_bufmgr_pkg.sv
../../rtl/common/ptl_secded_enc.sv
../../rtl/common/ptl_secded_dec.sv
../../rtl/common/ptl_fifo.sv
../../rtl/common/ptl_ram_1r1w.sv
../../rtl/core/ptl_bufmgr_freelist.sv
ptl_bufmgr_freelist_prop.sv
