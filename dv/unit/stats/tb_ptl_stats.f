../../../rtl/common/ptl_pkg.sv
../../../rtl/common/ptl_fifo.sv
../../../rtl/common/ptl_rr_arb.sv
../../../rtl/common/ptl_ram_1r1w.sv
../../../rtl/core/ptl_stats_bank.sv
../../../rtl/core/ptl_stats_drops.sv
../../../rtl/core/ptl_stats.sv
-F ../../checkers/common_chk.f
../../checkers/ptl_stats_chk.sv
../../formal/ptl_stats_drops_chk.sv
tb_stats_drops_bind.sv
tb_ptl_stats.sv
