// Known control outputs, bound into the hub or its netlist
bind ptl_hub ptl_hub_known_chk hub_known_chk (
    .core_rst_n   (core_rst_n),
    .link_clk     (link_clk),
    .link_rst_n   (link_rst_n),
    .link_tx_k    (link_tx_k),
    .xgmii_clk    (xgmii_clk),
    .xgmii_rst_n  (xgmii_rst_n),
    .xgmii_txc    (xgmii_txc),
    .host_clk     (host_clk),
    .host_rst_n   (host_rst_n),
    .s_axis_tready(s_axis_tready),
    .m_axis_tvalid(m_axis_tvalid),
    .apb_clk      (apb_clk),
    .apb_rst_n    (apb_rst_n),
    .apb_pready   (apb_pready),
    .apb_pslverr  (apb_pslverr),
    .irq          (irq)
);
