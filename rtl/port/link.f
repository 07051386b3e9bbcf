-F ../common/common.f
ptl_link_rx.sv
ptl_link_rx_deliver.sv
ptl_link_init.sv
ptl_link_hold.sv
ptl_link_replay.sv
ptl_link_tx_ctx.sv
ptl_link_tx_blocks.sv
ptl_link_tx_frame.sv
ptl_link_tx.sv
ptl_link_stats.sv
ptl_link.sv
