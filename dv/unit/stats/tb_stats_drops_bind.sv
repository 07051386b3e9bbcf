// Proof properties of the drop accumulators, run in the unit testbench. Its
// commit sources may name drop counters and hold the drop bank for as long as
// they like, which the hub never does, so no flush wait is bounded here.
bind ptl_stats_drops ptl_stats_drops_chk #(
    .NUM_SRC   (NUM_SRC),
    .PORTS     (PORTS),
    .REASONS   (REASONS),
    .ACC_W     (ACC_W),
    .READY_WAIT(0)
) drops_chk (.*);
