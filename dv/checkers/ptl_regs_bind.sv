// Checker of the register block
bind ptl_regs ptl_regs_chk #(
    .REG_UNITS(REG_UNITS)
) regs_chk (
    .apb_clk       (apb_clk),
    .apb_rst_n     (apb_rst_n),
    .apb_psel      (apb_psel),
    .apb_penable   (apb_penable),
    .apb_pready    (apb_pready),
    .apb_pslverr   (apb_pslverr),
    .core_clk      (core_clk),
    .core_rst_n    (core_rst_n),
    .apb_req       (apb_req),
    .apb_ack       (apb_ack),
    .apb_core_ready(apb_core_ready),
    .core_req      (core_req),
    .core_ack      (core_ack),
    .regs_unit_req (regs_unit_req)
);
