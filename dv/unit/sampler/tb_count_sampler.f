../../../rtl/common/ptl_pkg.sv
../../../rtl/core/ptl_count_sampler.sv
../../checkers/ptl_count_sampler_chk.sv
tb_count_sampler.sv
