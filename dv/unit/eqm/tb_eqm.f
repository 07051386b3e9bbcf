-F ../../../rtl/common/common.f
../../../rtl/core/ptl_eqm_tag.sv
../../../rtl/core/ptl_eqm.sv
-F ../../checkers/common_chk.f
../../checkers/ptl_eqm_chk.sv
../../checkers/ptl_eqm_tag_chk.sv
tb_eqm.sv
