[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang ptl_fifo.sv ptl_fifo_prop.sv --top ptl_fifo_prop
prep -top ptl_fifo_prop
async2sync

[files]
../../rtl/common/ptl_fifo.sv
ptl_fifo_prop.sv
