ptl_stream_pkg.sv
ptl_psfp_window.sv
ptl_psfp.sv
ptl_frer_queue.sv
ptl_frer.sv
ptl_frer_count.sv
