# Blocks taken through layout, each with the sizes it is laid out at.
# A size pair is NAME=VALUE for a parameter of the block's top module.
# Every RAM stays above 4,096 bits, so each one still maps to macros.
# Blocks without sizes are laid out at full size. A block is named after its
# top module unless PTL_TOP_ptl_<block> names another, for a second form of
# the same module.

PNR_BLOCKS ?= fdb stats bufmgr eqm psfp frer frer_count timebase parser irq host host_loss \
              xgmac regs port_events admit thresholds link port_xing port_xing_uplink \
              count_sampler egress credit ingress sched

PTL_SIZE_ptl_bufmgr = NUM_CELLS=1024 NUM_DESC=1024
PTL_SIZE_ptl_eqm    = DESC_DEPTH=1024
PTL_SIZE_ptl_fdb    = SETS=128 VLANS=512
PTL_SIZE_ptl_stats  = STREAMS=128

# Parameters that the hub sets on its instance
PTL_SIZE_ptl_irq    = NUM_SOURCES=7
PTL_SIZE_ptl_egress = FREE_W=6 EARLY_WORDS=6
PTL_SIZE_ptl_port_xing = NUM_EG=2 IN_FRAMES=1 IN_ADDR_W=6

# Sub-units proved apart, with the block itself proved with them as black
# boxes, where the whole block is too large for one proof
PTL_SPLIT_ptl_credit = ptl_credit_grant ptl_credit_tx ptl_credit_window
PTL_SPLIT_ptl_sched  = ptl_gate ptl_cbs

# Uplink and host form of the port crossing, one egress FIFO
PTL_TOP_ptl_port_xing_uplink  = ptl_port_xing
PTL_SIZE_ptl_port_xing_uplink = NUM_EG=1

# Pins on every track, for blocks whose die is too small for their ports
# at every second track
PTL_PINS_ptl_parser      = -min_distance 1 -min_distance_in_tracks
PTL_PINS_ptl_regs        = -min_distance 1 -min_distance_in_tracks
PTL_PINS_ptl_port_events = -min_distance 1 -min_distance_in_tracks
