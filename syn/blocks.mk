# Blocks taken through layout, each with the sizes it is laid out at.
# A size pair is NAME=VALUE for a parameter of the block's top module.
# Every RAM stays above 4,096 bits, so each one still maps to macros.

PNR_BLOCKS ?= fdb bufmgr stats eqm

PTL_SIZE_ptl_bufmgr = NUM_CELLS=1024 NUM_DESC=1024
PTL_SIZE_ptl_eqm    = DESC_DEPTH=1024
PTL_SIZE_ptl_fdb    = SETS=128 VLANS=512
PTL_SIZE_ptl_stats  = STREAMS=128
