-F ../common/common.f
ptl_xgmac_rx.sv
ptl_xgmac_rx_tag.sv
ptl_xgmac_rx_push.sv
ptl_xgmac_fault.sv
ptl_xgmac_tx_frame.sv
ptl_xgmac_tx_fcs.sv
ptl_link_stats.sv
ptl_xgmac_tx_enc.sv
ptl_xgmac.sv
