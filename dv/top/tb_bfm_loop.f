../../rtl/common/ptl_pkg.sv
bfm/ptl_tb_pkg.sv
model/ptl_tb_model_pkg.sv
bfm/ptl_tb_clock.sv
bfm/ptl_tb_link_bfm.sv
bfm/ptl_tb_xgmii_bfm.sv
bfm/ptl_tb_axis_source.sv
bfm/ptl_tb_axis_sink.sv
bfm/ptl_tb_apb_master.sv
tb_bfm_loop.sv
