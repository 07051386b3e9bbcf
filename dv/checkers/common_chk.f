ptl_fifo_chk.sv
ptl_async_fifo_chk.sv
ptl_common_bind.sv
