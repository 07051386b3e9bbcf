-F ../common/common.f
ptl_bufmgr_pkg.sv
ptl_bufmgr_cellram.sv
ptl_bufmgr_freelist.sv
ptl_bufmgr_desc.sv
ptl_bufmgr_frame.sv
ptl_bufmgr_walk.sv
ptl_bufmgr.sv
