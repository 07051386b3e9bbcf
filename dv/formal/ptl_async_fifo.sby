[options]
mode prove
timeout 120
multiclock on

[engines]
abc pdr

[script]
read_slang ptl_sync.sv ptl_rst_sync.sv ptl_async_fifo.sv ptl_async_fifo_prop.sv --top ptl_async_fifo_prop
prep -top ptl_async_fifo_prop

[files]
../../rtl/common/ptl_sync.sv
../../rtl/common/ptl_rst_sync.sv
../../rtl/common/ptl_async_fifo.sv
ptl_async_fifo_prop.sv
