[tasks]
one_bank
banks

[options]
mode bmc
depth 20
timeout 120
multiclock on

[engines]
smtbmc yices

[script]
one_bank: read_slang ptl_sync.sv ptl_rst_sync.sv ptl_frame_fifo.sv ptl_frame_fifo_prop.sv --top ptl_frame_fifo_prop
banks: read_slang ptl_sync.sv ptl_rst_sync.sv ptl_frame_fifo.sv ptl_frame_fifo_prop.sv --top ptl_frame_fifo_prop -G BANK_BITS=2
prep -top ptl_frame_fifo_prop

[files]
../../rtl/common/ptl_sync.sv
../../rtl/common/ptl_rst_sync.sv
../../rtl/common/ptl_frame_fifo.sv
ptl_frame_fifo_prop.sv
