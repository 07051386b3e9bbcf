../../rtl/common/ptl_pkg.sv
bfm/ptl_tb_pkg.sv
model/ptl_tb_model_pkg.sv
tb_model_check.sv
