-F ../common/common.f
ptl_eqm_tag.sv
ptl_eqm.sv
