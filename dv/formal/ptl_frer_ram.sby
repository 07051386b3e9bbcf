# FRER at most once and in order with a flight queue of three, so frames pass through the queue RAM
[options]
mode bmc
depth 20
timeout 300

[engines]
abc bmc3

[script]
read_slang -D QUEUE_RAM ptl_pkg.sv ptl_stream_pkg.sv ptl_fifo.sv ptl_ram_1rw.sv ptl_ram_1r1w.sv ptl_psfp_window.sv ptl_frer_queue.sv ptl_frer.sv ptl_frer_prop.sv --top ptl_frer_prop
prep -flatten -top ptl_frer_prop
opt_clean -purge
async2sync

[files]
../../rtl/common/ptl_pkg.sv
../../rtl/core/ptl_stream_pkg.sv
../../rtl/common/ptl_fifo.sv
../../rtl/common/ptl_ram_1rw.sv
../../rtl/common/ptl_ram_1r1w.sv
../../rtl/core/ptl_psfp_window.sv
../../rtl/core/ptl_frer_queue.sv
../../rtl/core/ptl_frer.sv
ptl_frer_prop.sv
