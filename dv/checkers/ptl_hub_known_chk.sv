// Control outputs of the hub known once their own domain and the core are out of reset
module ptl_hub_known_chk
  import ptl_pkg::*;
(
    input logic                        core_rst_n,
    input logic [  NUM_LINKS-1:0]      link_clk,
    input logic [  NUM_LINKS-1:0]      link_rst_n,
    input logic [  NUM_LINKS-1:0][1:0] link_tx_k,
    input logic [NUM_UPLINKS-1:0]      xgmii_clk,
    input logic [NUM_UPLINKS-1:0]      xgmii_rst_n,
    input logic [NUM_UPLINKS-1:0][7:0] xgmii_txc,
    input logic                        host_clk,
    input logic                        host_rst_n,
    input logic                        s_axis_tready,
    input logic                        m_axis_tvalid,
    input logic                        apb_clk,
    input logic                        apb_rst_n,
    input logic                        apb_pready,
    input logic                        apb_pslverr,
    input logic                        irq
);

  // Cycles of each domain's clock after both resets are released, which
  // covers the reset synchronizers and the first registered outputs
  localparam int unsigned SETTLE_CYCLES = 16;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  logic [NUM_LINKS-1:0][SETTLE_W-1:0] link_count_q;
  logic [NUM_UPLINKS-1:0][SETTLE_W-1:0] xgmii_count_q;
  logic [SETTLE_W-1:0] host_count_q;
  logic [SETTLE_W-1:0] apb_count_q;

  // Link domains
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    wire link_core_rst_n = link_rst_n[link] && core_rst_n;

    always_ff @(posedge link_clk[link] or negedge link_core_rst_n) begin
      if (!link_core_rst_n) begin
        link_count_q[link] <= '0;
      end else if (link_count_q[link] != SETTLE_W'(SETTLE_CYCLES)) begin
        link_count_q[link] <= link_count_q[link] + 1'b1;
      end
    end

    a_link_k_known :
    assert property (@(posedge link_clk[link])
      link_count_q[link] == SETTLE_W'(SETTLE_CYCLES) |-> !$isunknown(
        link_tx_k[link]
    ));
  end

  // Uplink domains
  for (genvar uplink = 0; uplink < NUM_UPLINKS; uplink++) begin : g_uplink
    wire uplink_core_rst_n = xgmii_rst_n[uplink] && core_rst_n;

    always_ff @(posedge xgmii_clk[uplink] or negedge uplink_core_rst_n) begin
      if (!uplink_core_rst_n) begin
        xgmii_count_q[uplink] <= '0;
      end else if (xgmii_count_q[uplink] != SETTLE_W'(SETTLE_CYCLES)) begin
        xgmii_count_q[uplink] <= xgmii_count_q[uplink] + 1'b1;
      end
    end

    a_xgmii_c_known :
    assert property (@(posedge xgmii_clk[uplink])
      xgmii_count_q[uplink] == SETTLE_W'(SETTLE_CYCLES) |-> !$isunknown(
        xgmii_txc[uplink]
    ));
  end

  // Host domain
  wire host_core_rst_n = host_rst_n && core_rst_n;

  always_ff @(posedge host_clk or negedge host_core_rst_n) begin
    if (!host_core_rst_n) begin
      host_count_q <= '0;
    end else if (host_count_q != SETTLE_W'(SETTLE_CYCLES)) begin
      host_count_q <= host_count_q + 1'b1;
    end
  end

  a_host_known :
  assert property (@(posedge host_clk) host_count_q == SETTLE_W'(SETTLE_CYCLES) |-> !$isunknown(
      {s_axis_tready, m_axis_tvalid}
  ));

  // Register domain
  wire apb_core_rst_n = apb_rst_n && core_rst_n;

  always_ff @(posedge apb_clk or negedge apb_core_rst_n) begin
    if (!apb_core_rst_n) begin
      apb_count_q <= '0;
    end else if (apb_count_q != SETTLE_W'(SETTLE_CYCLES)) begin
      apb_count_q <= apb_count_q + 1'b1;
    end
  end

  a_apb_known :
  assert property (@(posedge apb_clk) apb_count_q == SETTLE_W'(SETTLE_CYCLES) |-> !$isunknown(
      {apb_pready, apb_pslverr, irq}
  ));

endmodule
