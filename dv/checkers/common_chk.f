ptl_fifo_chk.sv
ptl_async_fifo_chk.sv
ptl_frame_fifo_chk.sv
ptl_rr_arb_chk.sv
ptl_secded_chk.sv
ptl_common_bind.sv
