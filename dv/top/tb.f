-F ../../rtl/ptl_hub.f
+incdir+.
bfm/ptl_tb_pkg.sv
model/ptl_tb_model_pkg.sv
ptl_tb_regs_pkg.sv
bfm/ptl_tb_clock.sv
bfm/ptl_tb_link_bfm.sv
bfm/ptl_tb_xgmii_bfm.sv
bfm/ptl_tb_axis_source.sv
bfm/ptl_tb_axis_sink.sv
bfm/ptl_tb_apb_master.sv
tb_hub.sv
../checkers/ptl_pool_chk.sv
../checkers/ptl_host_loss_chk.sv
../checkers/ptl_port_events_chk.sv
../checkers/ptl_frer_count_chk.sv
../checkers/ptl_count_sampler_chk.sv
../checkers/ptl_stats_chk.sv
