# Drop accumulators with four counters and two sources. Task handshake leaves
# flush_ready free, and task fair takes every flush by its second valid cycle.
# Each counter then waits at most 4 x 3 = 12 cycles for a flush and gathers at
# most 2 x 12 = 24 events, so ACC_W is 5 there (ACC_W 4 overflows).
[tasks]
handshake
fair

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
handshake: read_slang ptl_pkg.sv ptl_rr_arb.sv ptl_stats_drops.sv ptl_stats_drops_chk.sv ptl_stats_drops_prop.sv --top ptl_stats_drops_prop
fair: read_slang -G ACC_W=5 -G READY_WAIT=2 ptl_pkg.sv ptl_rr_arb.sv ptl_stats_drops.sv ptl_stats_drops_chk.sv ptl_stats_drops_prop.sv --top ptl_stats_drops_prop
prep -flatten -top ptl_stats_drops_prop
opt_clean -purge
async2sync

[files]
../../rtl/common/ptl_pkg.sv
../../rtl/common/ptl_rr_arb.sv
../../rtl/core/ptl_stats_drops.sv
ptl_stats_drops_chk.sv
ptl_stats_drops_prop.sv
