-F ../common/common.f
ptl_host_in.sv
ptl_link_stats.sv
ptl_host_out.sv
ptl_host.sv
