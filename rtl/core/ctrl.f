ptl_timebase.sv
ptl_regs.sv
ptl_irq.sv
ptl_stats_bank.sv
ptl_stats_drops.sv
ptl_stats.sv
