// Pintle-TSN ten-port time-sensitive switch hub. Eight endpoint links, two
// XGMII uplinks and the host stream port each run in their own clock domain
// and meet the 320 MHz switching core at one port crossing per port. The core
// stores every frame once in the shared cell buffer and hands out one copy
// descriptor per destination.
module ptl_hub
  import ptl_pkg::*;
  import ptl_stream_pkg::*;
(
    // Switching core
    input logic core_clk,
    input logic core_rst_n,

    // Endpoint links, PCS side
    input  logic [NUM_LINKS-1:0]       link_clk,
    input  logic [NUM_LINKS-1:0]       link_rst_n,
    input  logic [NUM_LINKS-1:0]       link_pcs_up,
    input  logic [NUM_LINKS-1:0][15:0] link_rx_data,
    input  logic [NUM_LINKS-1:0][ 1:0] link_rx_k,
    output logic [NUM_LINKS-1:0][15:0] link_tx_data,
    output logic [NUM_LINKS-1:0][ 1:0] link_tx_k,

    // Ring uplinks, XGMII
    input  logic [NUM_UPLINKS-1:0]       xgmii_clk,
    input  logic [NUM_UPLINKS-1:0]       xgmii_rst_n,
    input  logic [NUM_UPLINKS-1:0][63:0] xgmii_rxd,
    input  logic [NUM_UPLINKS-1:0][ 7:0] xgmii_rxc,
    output logic [NUM_UPLINKS-1:0][63:0] xgmii_txd,
    output logic [NUM_UPLINKS-1:0][ 7:0] xgmii_txc,

    // Host stream port
    input  logic                        host_clk,
    input  logic                        host_rst_n,
    input  logic [                63:0] s_axis_tdata,
    input  logic [                 7:0] s_axis_tkeep,
    input  logic                        s_axis_tlast,
    input  logic [ HOST_TUSER_IN_W-1:0] s_axis_tuser,
    input  logic                        s_axis_tvalid,
    output logic                        s_axis_tready,
    output logic [                63:0] m_axis_tdata,
    output logic [                 7:0] m_axis_tkeep,
    output logic                        m_axis_tlast,
    output logic [HOST_TUSER_OUT_W-1:0] m_axis_tuser,
    output logic                        m_axis_tvalid,
    input  logic                        m_axis_tready,

    // Control and status
    input  logic                  apb_clk,
    input  logic                  apb_rst_n,
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [REG_ADDR_W-1:0] apb_paddr,
    input  logic [          31:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [          31:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,
    output logic                  irq
);


  localparam int unsigned EG_ADDR_W = 5;
  localparam int unsigned IN_ADDR_W = 5;
  // A link frame sits whole in its crossing before it is published, so the
  // link crossings are deep enough for the longest one behind earlier words
  localparam int unsigned LINK_IN_ADDR_W = 6;
  localparam int unsigned FREE_W = EG_ADDR_W + 1;
  localparam int unsigned NUM_DROP_SRC = 4;
  localparam int unsigned NUM_COUNT_SRC = 7;
  // Count sources that hold an event until the statistics unit takes it
  localparam logic [NUM_COUNT_SRC-1:0] COUNT_WAITS = 7'b111_1100;
  localparam int unsigned NUM_ERR_SRC = 7;
  localparam int unsigned REG_UNITS = 10;
  localparam int unsigned UNIT_IRQ = 0;
  localparam int unsigned UNIT_TIMEBASE = 1;
  localparam int unsigned UNIT_TXTS = 2;
  localparam int unsigned UNIT_SCHED = 3;
  localparam int unsigned UNIT_FDB = 4;
  localparam int unsigned UNIT_FRER = 5;
  localparam int unsigned UNIT_PSFP = 6;
  localparam int unsigned UNIT_CREDIT = 7;
  localparam int unsigned UNIT_ADMIT = 8;
  localparam int unsigned UNIT_STATS = 9;

  // Resets
  logic core_rst_sync_n;
  logic [NUM_LINKS-1:0] link_rst_sync_n;
  logic [NUM_UPLINKS-1:0] xgmii_rst_sync_n;
  logic host_rst_sync_n;
  logic apb_rst_sync_n;

  ptl_rst_sync u_core_rst_sync (
      .clk      (core_clk),
      .rst_n_in (core_rst_n),
      .rst_n_out(core_rst_sync_n)
  );

  ptl_rst_sync u_host_rst_sync (
      .clk      (host_clk),
      .rst_n_in (host_rst_n),
      .rst_n_out(host_rst_sync_n)
  );

  ptl_rst_sync u_apb_rst_sync (
      .clk      (apb_clk),
      .rst_n_in (apb_rst_n),
      .rst_n_out(apb_rst_sync_n)
  );

  // Core reset on the host clock, for the host state that a reset of the
  // host domain must not clear
  logic host_keep_rst_n;

  ptl_rst_sync u_host_keep_rst_sync (
      .clk      (host_clk),
      .rst_n_in (core_rst_sync_n),
      .rst_n_out(host_keep_rst_n)
  );

  // Time base
  ptp_time_t                 timebase_time;
  ptp_time_t                 timebase_local_time;
  logic                      timebase_step;
  reg_req_t  [REG_UNITS-1:0] regs_unit_req;
  reg_rsp_t  [REG_UNITS-1:0] unit_regs_rsp;

  ptl_timebase u_timebase (
      .clk                (core_clk),
      .rst_n              (core_rst_sync_n),
      .reg_req            (regs_unit_req[UNIT_TIMEBASE]),
      .reg_rsp            (unit_regs_rsp[UNIT_TIMEBASE]),
      .timebase_time      (timebase_time),
      .timebase_local_time(timebase_local_time),
      .timebase_step      (timebase_step)
  );

  // Configuration
  global_cfg_t                             regs_global_cfg;
  port_cfg_t   [NUM_PORTS-1:0]             regs_port_cfg;
  // Fan-out applies to endpoint ports only
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [NUM_PORTS-1:0][      31:0] regs_port_fanout;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    regs_audit_enable;
  logic        [         15:0]             regs_age_period;
  logic                                    core_init_done;

  // Core side of the port crossings
  logic        [NUM_PORTS-1:0]             xing_ingress_valid;
  xword_t      [NUM_PORTS-1:0]             xing_ingress_word;
  logic        [NUM_PORTS-1:0]             ingress_xing_ready;
  logic        [NUM_PORTS-1:0]             xing_core_evt_valid;
  port_evt_t   [NUM_PORTS-1:0]             xing_core_evt;
  logic        [NUM_PORTS-1:0]             core_xing_evt_ready;
  logic        [NUM_PORTS-1:0]             xing_core_evt_ready;
  logic        [NUM_PORTS-1:0]             xing_core_port_up;
  logic        [  NUM_CTX-1:0]             egress_xing_valid;
  xword_t      [  NUM_CTX-1:0]             egress_xing_word;
  logic        [  NUM_CTX-1:0]             xing_egress_ready;
  logic        [  NUM_CTX-1:0][FREE_W-1:0] xing_egress_free;

  // Core to link events: gate holds first, then credit
  logic        [NUM_LINKS-1:0]             sched_link_evt_valid;
  port_evt_t   [NUM_LINKS-1:0]             sched_link_evt;
  logic        [NUM_LINKS-1:0]             sched_link_evt_ready;
  logic        [NUM_LINKS-1:0]             sched_link_hold;
  logic        [NUM_LINKS-1:0]             credit_link_evt_valid;
  port_evt_t   [NUM_LINKS-1:0]             credit_link_evt;
  logic        [NUM_LINKS-1:0]             credit_link_evt_ready;
  logic        [NUM_LINKS-1:0]             core_link_evt_valid;
  port_evt_t   [NUM_LINKS-1:0]             core_link_evt;

  always_comb begin
    for (int unsigned i = 0; i < NUM_LINKS; i++) begin
      core_link_evt_valid[i]   = sched_link_evt_valid[i] || credit_link_evt_valid[i];
      core_link_evt[i]         = sched_link_evt_valid[i] ? sched_link_evt[i] : credit_link_evt[i];
      sched_link_evt_ready[i]  = xing_core_evt_ready[i];
      credit_link_evt_ready[i] = xing_core_evt_ready[i] && !sched_link_evt_valid[i];
    end
  end

  // Endpoint links
  for (genvar i = 0; i < NUM_LINKS; i++) begin : g_link
    logic            port_xing_in_valid;
    xword_t          port_xing_in_word;
    logic            xing_port_in_ready;
    logic            port_xing_in_commit;
    logic            port_xing_in_discard;
    logic      [1:0] xing_port_eg_valid;
    xword_t    [1:0] xing_port_eg_word;
    logic      [1:0] port_xing_eg_ready;
    logic            port_xing_evt_valid;
    port_evt_t       port_xing_evt;
    logic            xing_port_evt_ready;
    logic            xing_port_evt_valid;
    port_evt_t       xing_port_evt;
    logic            port_xing_evt_ready;
    // Links stamp and open windows from the compact copies only
    /* verilator lint_off UNUSEDSIGNAL */
    tod_t            xing_port_time;
    /* verilator lint_on UNUSEDSIGNAL */
    ctime_t          xing_port_ctime;
    ctime_t          xing_port_local_ctime;
    logic            xing_port_core_up;
    // Links take no port settings yet
    /* verilator lint_off UNUSEDSIGNAL */
    port_cfg_t       xing_port_cfg;
    /* verilator lint_on UNUSEDSIGNAL */
    global_cfg_t     xing_port_global_cfg;

    ptl_rst_sync u_rst_sync (
        .clk      (link_clk[i]),
        .rst_n_in (link_rst_n[i]),
        .rst_n_out(link_rst_sync_n[i])
    );

    logic [LINK_IN_ADDR_W:0] xing_port_in_free;

    ptl_port_xing #(
        .NUM_EG   (2),
        .IN_FRAMES(1'b1),
        .IN_ADDR_W(LINK_IN_ADDR_W),
        .EG_ADDR_W(EG_ADDR_W)
    ) u_xing (
        .core_clk                (core_clk),
        .core_rst_n              (core_rst_sync_n),
        .xing_ingress_valid      (xing_ingress_valid[i]),
        .xing_ingress_word       (xing_ingress_word[i]),
        .ingress_xing_ready      (ingress_xing_ready[i]),
        .egress_xing_valid       (egress_xing_valid[2*i+1:2*i]),
        .egress_xing_word        (egress_xing_word[2*i+1:2*i]),
        .xing_egress_ready       (xing_egress_ready[2*i+1:2*i]),
        .xing_egress_free        (xing_egress_free[2*i+1:2*i]),
        .xing_core_evt_valid     (xing_core_evt_valid[i]),
        .xing_core_evt           (xing_core_evt[i]),
        .core_xing_evt_ready     (core_xing_evt_ready[i]),
        .core_xing_evt_valid     (core_link_evt_valid[i]),
        .core_xing_evt           (core_link_evt[i]),
        .xing_core_evt_ready     (xing_core_evt_ready[i]),
        .timebase_xing_time      (timebase_time),
        .timebase_xing_step      (timebase_step),
        .timebase_xing_local_time(timebase_local_time),
        .core_xing_init_done     (core_init_done),
        .xing_core_port_up       (xing_core_port_up[i]),
        .core_xing_cfg           (regs_port_cfg[i]),
        .core_xing_global_cfg    (regs_global_cfg),
        .port_clk                (link_clk[i]),
        .port_rst_n              (link_rst_sync_n[i]),
        .port_xing_in_valid      (port_xing_in_valid),
        .port_xing_in_word       (port_xing_in_word),
        .xing_port_in_ready      (xing_port_in_ready),
        .port_xing_in_commit     (port_xing_in_commit),
        .port_xing_in_discard    (port_xing_in_discard),
        .xing_port_in_free       (xing_port_in_free),
        .xing_port_eg_valid      (xing_port_eg_valid),
        .xing_port_eg_word       (xing_port_eg_word),
        .port_xing_eg_ready      (port_xing_eg_ready),
        .port_xing_evt_valid     (port_xing_evt_valid),
        .port_xing_evt           (port_xing_evt),
        .xing_port_evt_ready     (xing_port_evt_ready),
        .xing_port_evt_valid     (xing_port_evt_valid),
        .xing_port_evt           (xing_port_evt),
        .port_xing_evt_ready     (port_xing_evt_ready),
        .xing_port_time          (xing_port_time),
        .xing_port_ctime         (xing_port_ctime),
        .xing_port_local_ctime   (xing_port_local_ctime),
        .xing_port_core_up       (xing_port_core_up),
        .xing_port_cfg           (xing_port_cfg),
        .xing_port_global_cfg    (xing_port_global_cfg)
    );

    ptl_link #(
        .IN_ADDR_W(LINK_IN_ADDR_W)
    ) u_link (
        .clk                  (link_clk[i]),
        .rst_n                (link_rst_sync_n[i]),
        .pcs_up               (link_pcs_up[i]),
        .pcs_rx_data          (link_rx_data[i]),
        .pcs_rx_k             (link_rx_k[i]),
        .pcs_tx_data          (link_tx_data[i]),
        .pcs_tx_k             (link_tx_k[i]),
        .port_xing_in_valid   (port_xing_in_valid),
        .port_xing_in_word    (port_xing_in_word),
        .xing_port_in_ready   (xing_port_in_ready),
        .port_xing_in_commit  (port_xing_in_commit),
        .port_xing_in_discard (port_xing_in_discard),
        .xing_port_in_free    (xing_port_in_free),
        .xing_port_eg_valid   (xing_port_eg_valid),
        .xing_port_eg_word    (xing_port_eg_word),
        .port_xing_eg_ready   (port_xing_eg_ready),
        .port_xing_evt_valid  (port_xing_evt_valid),
        .port_xing_evt        (port_xing_evt),
        .xing_port_evt_ready  (xing_port_evt_ready),
        .xing_port_evt_valid  (xing_port_evt_valid),
        .xing_port_evt        (xing_port_evt),
        .port_xing_evt_ready  (port_xing_evt_ready),
        .xing_port_local_ctime(xing_port_local_ctime),
        .xing_port_ctime      (xing_port_ctime),
        .xing_port_core_up    (xing_port_core_up),
        .global_cfg           (xing_port_global_cfg)
    );
  end

  // Ring uplinks
  for (genvar j = 0; j < NUM_UPLINKS; j++) begin : g_uplink
    localparam int unsigned PORT = NUM_LINKS + j;
    localparam int unsigned CTX = UPLINK_CTX_BASE + j;

    logic      port_xing_in_valid;
    xword_t    port_xing_in_word;
    logic      xing_port_in_ready;
    logic      xing_port_eg_valid;
    xword_t    xing_port_eg_word;
    logic      port_xing_eg_ready;
    logic      port_xing_evt_valid;
    port_evt_t port_xing_evt;
    logic      xing_port_evt_ready;
    logic      xing_port_evt_valid;
    port_evt_t xing_port_evt;
    logic      port_xing_evt_ready;
    tod_t      xing_port_time;
    ctime_t    xing_port_ctime;
    ctime_t    xing_port_local_ctime;
    logic      xing_port_core_up;
    port_cfg_t   xing_port_cfg;
    global_cfg_t xing_port_global_cfg;

    ptl_rst_sync u_rst_sync (
        .clk      (xgmii_clk[j]),
        .rst_n_in (xgmii_rst_n[j]),
        .rst_n_out(xgmii_rst_sync_n[j])
    );

    // Uplinks publish every word as it is written
    /* verilator lint_off UNUSEDSIGNAL */
    logic [IN_ADDR_W:0] xing_port_in_free;
    /* verilator lint_on UNUSEDSIGNAL */

    ptl_port_xing #(
        .NUM_EG   (1),
        .EG_ADDR_W(EG_ADDR_W)
    ) u_xing (
        .core_clk                (core_clk),
        .core_rst_n              (core_rst_sync_n),
        .xing_ingress_valid      (xing_ingress_valid[PORT]),
        .xing_ingress_word       (xing_ingress_word[PORT]),
        .ingress_xing_ready      (ingress_xing_ready[PORT]),
        .egress_xing_valid       (egress_xing_valid[CTX]),
        .egress_xing_word        (egress_xing_word[CTX]),
        .xing_egress_ready       (xing_egress_ready[CTX]),
        .xing_egress_free        (xing_egress_free[CTX]),
        .xing_core_evt_valid     (xing_core_evt_valid[PORT]),
        .xing_core_evt           (xing_core_evt[PORT]),
        .core_xing_evt_ready     (core_xing_evt_ready[PORT]),
        .core_xing_evt_valid     (1'b0),
        .core_xing_evt           ('0),
        .xing_core_evt_ready     (xing_core_evt_ready[PORT]),
        .timebase_xing_time      (timebase_time),
        .timebase_xing_step      (timebase_step),
        .timebase_xing_local_time(timebase_local_time),
        .core_xing_init_done     (core_init_done),
        .xing_core_port_up       (xing_core_port_up[PORT]),
        .core_xing_cfg           (regs_port_cfg[PORT]),
        .core_xing_global_cfg    (regs_global_cfg),
        .port_clk                (xgmii_clk[j]),
        .port_rst_n              (xgmii_rst_sync_n[j]),
        .port_xing_in_valid      (port_xing_in_valid),
        .port_xing_in_word       (port_xing_in_word),
        .xing_port_in_ready      (xing_port_in_ready),
        .port_xing_in_commit     (1'b1),
        .port_xing_in_discard    (1'b0),
        .xing_port_in_free       (xing_port_in_free),
        .xing_port_eg_valid      (xing_port_eg_valid),
        .xing_port_eg_word       (xing_port_eg_word),
        .port_xing_eg_ready      (port_xing_eg_ready),
        .port_xing_evt_valid     (port_xing_evt_valid),
        .port_xing_evt           (port_xing_evt),
        .xing_port_evt_ready     (xing_port_evt_ready),
        .xing_port_evt_valid     (xing_port_evt_valid),
        .xing_port_evt           (xing_port_evt),
        .port_xing_evt_ready     (port_xing_evt_ready),
        .xing_port_time          (xing_port_time),
        .xing_port_ctime         (xing_port_ctime),
        .xing_port_local_ctime   (xing_port_local_ctime),
        .xing_port_core_up       (xing_port_core_up),
        .xing_port_cfg           (xing_port_cfg),
        .xing_port_global_cfg    (xing_port_global_cfg)
    );

    ptl_xgmac u_mac (
        .clk                  (xgmii_clk[j]),
        .rst_n                (xgmii_rst_sync_n[j]),
        .xgmii_rxd            (xgmii_rxd[j]),
        .xgmii_rxc            (xgmii_rxc[j]),
        .xgmii_txd            (xgmii_txd[j]),
        .xgmii_txc            (xgmii_txc[j]),
        .port_xing_in_valid   (port_xing_in_valid),
        .port_xing_in_word    (port_xing_in_word),
        .xing_port_in_ready   (xing_port_in_ready),
        .xing_port_eg_valid   (xing_port_eg_valid),
        .xing_port_eg_word    (xing_port_eg_word),
        .port_xing_eg_ready   (port_xing_eg_ready),
        .port_xing_evt_valid  (port_xing_evt_valid),
        .port_xing_evt        (port_xing_evt),
        .xing_port_evt_ready  (xing_port_evt_ready),
        .xing_port_evt_valid  (xing_port_evt_valid),
        .xing_port_evt        (xing_port_evt),
        .port_xing_evt_ready  (port_xing_evt_ready),
        .xing_port_time       (xing_port_time),
        .xing_port_ctime      (xing_port_ctime),
        .xing_port_local_ctime(xing_port_local_ctime),
        .xing_port_core_up    (xing_port_core_up),
        .xing_port_cfg        (xing_port_cfg),
        .global_cfg           (xing_port_global_cfg)
    );
  end

  // Host stream port
  logic      host_xing_in_valid;
  xword_t    host_xing_in_word;
  logic      xing_host_in_ready;
  logic      xing_host_eg_valid;
  xword_t    xing_host_eg_word;
  logic      host_xing_eg_ready;
  logic      host_xing_evt_valid;
  port_evt_t host_xing_evt;
  logic      xing_host_evt_ready;
  logic      xing_host_evt_valid;
  port_evt_t xing_host_evt;
  logic      host_xing_evt_ready;
  tod_t      xing_host_time;
  // The host port opens no windows
  /* verilator lint_off UNUSEDSIGNAL */
  ctime_t    xing_host_local_ctime;
  /* verilator lint_on UNUSEDSIGNAL */
  ctime_t    xing_host_ctime;
  logic      xing_host_core_up;
  port_cfg_t xing_host_cfg;
  // The host port takes no global settings
  /* verilator lint_off UNUSEDSIGNAL */
  global_cfg_t xing_host_global_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      host_core_taken;
  logic      xing_loss_evt_valid;
  port_evt_t xing_loss_evt;
  logic      loss_xing_evt_ready;

  // The host port publishes every word as it is written
  /* verilator lint_off UNUSEDSIGNAL */
  logic [IN_ADDR_W:0] xing_host_in_free;
  /* verilator lint_on UNUSEDSIGNAL */

  ptl_port_xing #(
      .NUM_EG   (1),
      .EG_ADDR_W(EG_ADDR_W)
  ) u_host_xing (
      .core_clk                (core_clk),
      .core_rst_n              (core_rst_sync_n),
      .xing_ingress_valid      (xing_ingress_valid[HOST_PORT]),
      .xing_ingress_word       (xing_ingress_word[HOST_PORT]),
      .ingress_xing_ready      (ingress_xing_ready[HOST_PORT]),
      .egress_xing_valid       (egress_xing_valid[HOST_CTX]),
      .egress_xing_word        (egress_xing_word[HOST_CTX]),
      .xing_egress_ready       (xing_egress_ready[HOST_CTX]),
      .xing_egress_free        (xing_egress_free[HOST_CTX]),
      .xing_core_evt_valid     (xing_loss_evt_valid),
      .xing_core_evt           (xing_loss_evt),
      .core_xing_evt_ready     (loss_xing_evt_ready),
      .core_xing_evt_valid     (1'b0),
      .core_xing_evt           ('0),
      .xing_core_evt_ready     (xing_core_evt_ready[HOST_PORT]),
      .timebase_xing_time      (timebase_time),
      .timebase_xing_step      (timebase_step),
      .timebase_xing_local_time(timebase_local_time),
      .core_xing_init_done     (core_init_done),
      .xing_core_port_up       (xing_core_port_up[HOST_PORT]),
      .core_xing_cfg           (regs_port_cfg[HOST_PORT]),
      .core_xing_global_cfg    (regs_global_cfg),
      .port_clk                (host_clk),
      .port_rst_n              (host_rst_sync_n),
      .port_xing_in_valid      (host_xing_in_valid),
      .port_xing_in_word       (host_xing_in_word),
      .xing_port_in_ready      (xing_host_in_ready),
      .port_xing_in_commit     (1'b1),
      .port_xing_in_discard    (1'b0),
      .xing_port_in_free       (xing_host_in_free),
      .xing_port_eg_valid      (xing_host_eg_valid),
      .xing_port_eg_word       (xing_host_eg_word),
      .port_xing_eg_ready      (host_xing_eg_ready),
      .port_xing_evt_valid     (host_xing_evt_valid),
      .port_xing_evt           (host_xing_evt),
      .xing_port_evt_ready     (xing_host_evt_ready),
      .xing_port_evt_valid     (xing_host_evt_valid),
      .xing_port_evt           (xing_host_evt),
      .port_xing_evt_ready     (host_xing_evt_ready),
      .xing_port_time          (xing_host_time),
      .xing_port_ctime         (xing_host_ctime),
      .xing_port_local_ctime   (xing_host_local_ctime),
      .xing_port_core_up       (xing_host_core_up),
      .xing_port_cfg           (xing_host_cfg),
      .xing_port_global_cfg    (xing_host_global_cfg)
  );

  ptl_host u_host (
      .clk                (host_clk),
      .rst_n              (host_rst_sync_n),
      .keep_rst_n         (host_keep_rst_n),
      .s_axis_tdata       (s_axis_tdata),
      .s_axis_tkeep       (s_axis_tkeep),
      .s_axis_tlast       (s_axis_tlast),
      .s_axis_tuser       (s_axis_tuser),
      .s_axis_tvalid      (s_axis_tvalid),
      .s_axis_tready      (s_axis_tready),
      .m_axis_tdata       (m_axis_tdata),
      .m_axis_tkeep       (m_axis_tkeep),
      .m_axis_tlast       (m_axis_tlast),
      .m_axis_tuser       (m_axis_tuser),
      .m_axis_tvalid      (m_axis_tvalid),
      .m_axis_tready      (m_axis_tready),
      .port_xing_in_valid (host_xing_in_valid),
      .port_xing_in_word  (host_xing_in_word),
      .xing_port_in_ready (xing_host_in_ready),
      .port_core_taken    (host_core_taken),
      .xing_port_eg_valid (xing_host_eg_valid),
      .xing_port_eg_word  (xing_host_eg_word),
      .port_xing_eg_ready (host_xing_eg_ready),
      .port_xing_evt_valid(host_xing_evt_valid),
      .port_xing_evt      (host_xing_evt),
      .xing_port_evt_ready(xing_host_evt_ready),
      .xing_port_evt_valid(xing_host_evt_valid),
      .xing_port_evt      (xing_host_evt),
      .port_xing_evt_ready(host_xing_evt_ready),
      .xing_port_time     (xing_host_time),
      .xing_port_ctime    (xing_host_ctime),
      .xing_port_core_up  (xing_host_core_up),
      .xing_port_cfg      (xing_host_cfg)
  );

  // Host frames lost in a reset of the host domain
  ptl_host_loss u_host_loss (
      .clk               (core_clk),
      .rst_n             (core_rst_sync_n),
      .port_taken        (host_core_taken),
      .port_up           (xing_core_port_up[HOST_PORT]),
      .xing_ingress_valid(xing_ingress_valid[HOST_PORT]),
      .xing_ingress_word (xing_ingress_word[HOST_PORT]),
      .ingress_xing_ready(ingress_xing_ready[HOST_PORT]),
      .xing_evt_valid    (xing_loss_evt_valid),
      .xing_evt          (xing_loss_evt),
      .xing_evt_ready    (loss_xing_evt_ready),
      .loss_evt_valid    (xing_core_evt_valid[HOST_PORT]),
      .loss_evt          (xing_core_evt[HOST_PORT]),
      .loss_evt_ready    (core_xing_evt_ready[HOST_PORT])
  );

  // Statistics sources that wait are taken when this is high. The commit's
  // counts never wait.
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [NUM_COUNT_SRC-1:0]  count_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Port events, status and flush
  logic      [  NUM_CTX-1:0]      events_sched_valid;
  port_evt_t [  NUM_CTX-1:0]      events_sched_evt;
  logic      [NUM_LINKS-1:0]      events_credit_valid;
  port_evt_t [NUM_LINKS-1:0]      events_credit_evt;
  logic      [NUM_PORTS-1:0]      events_port_ready;
  logic      [NUM_PORTS-1:0]      events_port_flush;
  logic      [NUM_PORTS-1:0][6:0] events_port_status;
  logic                           events_irq_err_valid;
  err_evt_t                       events_irq_err;
  logic                           events_stats_count_valid;
  logic      [         15:0]      events_stats_count_index;
  logic      [         15:0]      events_stats_count_amount;
  logic                           events_stats_loss_valid;
  logic      [         15:0]      events_stats_loss_index;
  logic      [         15:0]      events_stats_loss_amount;
  logic      [NUM_LINKS-1:0]      sched_egress_link_discard;
  logic      [  NUM_CTX-1:0]      egress_events_handed;
  logic      [  NUM_CTX-1:0]      egress_events_poisoned;
  logic      [  NUM_CTX-1:0]      egress_events_dropped;
  logic      [  NUM_CTX-1:0]      egress_events_poison_open;
  logic      [  NUM_CTX-1:0]      egress_events_poison_dropped;

  ptl_port_events u_port_events (
      .clk                         (core_clk),
      .rst_n                       (core_rst_sync_n),
      .xing_core_evt_valid         (xing_core_evt_valid),
      .xing_core_evt               (xing_core_evt),
      .core_xing_evt_ready         (core_xing_evt_ready),
      .xing_core_port_up           (xing_core_port_up),
      .cfg_port                    (regs_port_cfg),
      .timebase_time               (timebase_time),
      .events_sched_valid          (events_sched_valid),
      .events_sched_evt            (events_sched_evt),
      .events_credit_valid         (events_credit_valid),
      .events_credit_evt           (events_credit_evt),
      .events_port_ready           (events_port_ready),
      .events_port_flush           (events_port_flush),
      .events_port_status          (events_port_status),
      .events_irq_err_valid        (events_irq_err_valid),
      .events_irq_err              (events_irq_err),
      .events_stats_count_valid    (events_stats_count_valid),
      .events_stats_count_index    (events_stats_count_index),
      .events_stats_count_amount   (events_stats_count_amount),
      .stats_events_count_ready    (count_ready[2]),
      .sched_events_putback_kept   (sched_egress_link_discard),
      .egress_events_handed        (egress_events_handed),
      .egress_events_poisoned      (egress_events_poisoned),
      .egress_events_dropped       (egress_events_dropped),
      .egress_events_poison_open   (egress_events_poison_open),
      .egress_events_poison_dropped(egress_events_poison_dropped),
      .events_stats_loss_valid     (events_stats_loss_valid),
      .events_stats_loss_index     (events_stats_loss_index),
      .events_stats_loss_amount    (events_stats_loss_amount),
      .stats_events_loss_ready     (count_ready[6]),
      .reg_req                     (regs_unit_req[UNIT_TXTS]),
      .reg_rsp                     (unit_regs_rsp[UNIT_TXTS])
  );

  // Ingress, parser and lookup
  logic        bufmgr_ingress_cell_valid;
  cell_t       bufmgr_ingress_cell;
  logic        ingress_bufmgr_cell_pop;
  logic        ingress_bufmgr_spare_valid;
  cell_t       ingress_bufmgr_spare;
  logic        bufmgr_ingress_spare_ready;
  logic        ingress_bufmgr_cellwr_valid;
  cell_wr_t    ingress_bufmgr_cellwr;
  logic        bufmgr_ingress_cellwr_ready;
  logic        bufmgr_ingress_init_done;
  logic        ingress_parser_hdr_valid;
  hdr_req_t    ingress_parser_hdr;
  logic        parser_ingress_hdr_ready;
  logic        parser_fdb_valid;
  ctx_t        parser_fdb_ctx;
  port_t       parser_fdb_port;
  parse_t      parser_fdb_parse;
  logic        fdb_parser_ready;
  logic        fdb_ingress_lookup_valid;
  lookup_rsp_t fdb_ingress_lookup;
  logic        ingress_psfp_commit_valid;
  commit_t     ingress_psfp_commit;
  logic        psfp_ingress_commit_ready;
  logic        admit_ingress_host_hold;
  // One pulse per frame as it leaves the first stage of admission
  logic        admit_frer_done_valid;
  logic [CELL_W:0] bufmgr_admit_free_cells;
  logic [CELL_W:0] credit_admit_promised_cells;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] cfg_ingress_hold;
  logic        admit_fdb_learn_valid;
  learn_t      admit_fdb_learn;
  logic        fdb_admit_learn_ready;
  logic        fdb_init_done;
  logic        fdb_learn_drop_queue;
  logic        fdb_learn_drop_set;
  logic        fdb_parity_error;

  ptl_ingress u_ingress (
      .clk                        (core_clk),
      .rst_n                      (core_rst_sync_n),
      .xing_ingress_valid         (xing_ingress_valid),
      .xing_ingress_word          (xing_ingress_word),
      .ingress_xing_ready         (ingress_xing_ready),
      .xing_ingress_port_up       (xing_core_port_up),
      .bufmgr_ingress_cell_valid  (bufmgr_ingress_cell_valid),
      .bufmgr_ingress_cell        (bufmgr_ingress_cell),
      .ingress_bufmgr_cell_pop    (ingress_bufmgr_cell_pop),
      .ingress_bufmgr_spare_valid (ingress_bufmgr_spare_valid),
      .ingress_bufmgr_spare       (ingress_bufmgr_spare),
      .bufmgr_ingress_spare_ready (bufmgr_ingress_spare_ready),
      .ingress_bufmgr_cellwr_valid(ingress_bufmgr_cellwr_valid),
      .ingress_bufmgr_cellwr      (ingress_bufmgr_cellwr),
      .bufmgr_ingress_cellwr_ready(bufmgr_ingress_cellwr_ready),
      .ingress_parser_hdr_valid   (ingress_parser_hdr_valid),
      .ingress_parser_hdr         (ingress_parser_hdr),
      .parser_ingress_hdr_ready   (parser_ingress_hdr_ready),
      .fdb_ingress_lookup_valid   (fdb_ingress_lookup_valid),
      .fdb_ingress_lookup         (fdb_ingress_lookup),
      .ingress_admit_commit_valid (ingress_psfp_commit_valid),
      .ingress_admit_commit       (ingress_psfp_commit),
      .admit_ingress_commit_ready (psfp_ingress_commit_ready),
      .bufmgr_ingress_init_done   (core_init_done),
      .admit_ingress_host_hold    (admit_ingress_host_hold),
      .admit_ingress_frame_done   (admit_frer_done_valid),
      .bufmgr_ingress_free_cells  (bufmgr_admit_free_cells),
      .credit_ingress_promised_cells(credit_admit_promised_cells),
      .cfg_ingress_hold           (cfg_ingress_hold)
  );

  for (genvar l = 0; l < NUM_LINKS; l++) begin : g_ingress_hold
    assign cfg_ingress_hold[l] = regs_port_cfg[l].hold_classes;
  end

  ptl_parser u_parser (
      .clk                     (core_clk),
      .rst_n                   (core_rst_sync_n),
      .ingress_parser_hdr_valid(ingress_parser_hdr_valid),
      .ingress_parser_hdr      (ingress_parser_hdr),
      .parser_ingress_hdr_ready(parser_ingress_hdr_ready),
      .parser_fdb_valid        (parser_fdb_valid),
      .parser_fdb_ctx          (parser_fdb_ctx),
      .parser_fdb_port         (parser_fdb_port),
      .parser_fdb_parse        (parser_fdb_parse),
      .fdb_parser_ready        (fdb_parser_ready),
      .cfg                     (regs_port_cfg)
  );

  ptl_fdb u_fdb (
      .clk                     (core_clk),
      .rst_n                   (core_rst_sync_n),
      .parser_fdb_valid        (parser_fdb_valid),
      .parser_fdb_ctx          (parser_fdb_ctx),
      .parser_fdb_port         (parser_fdb_port),
      .parser_fdb_parse        (parser_fdb_parse),
      .fdb_parser_ready        (fdb_parser_ready),
      .fdb_ingress_lookup_valid(fdb_ingress_lookup_valid),
      .fdb_ingress_lookup      (fdb_ingress_lookup),
      .admit_fdb_learn_valid   (admit_fdb_learn_valid),
      .admit_fdb_learn         (admit_fdb_learn),
      .fdb_admit_learn_ready   (fdb_admit_learn_ready),
      .reg_req                 (regs_unit_req[UNIT_FDB]),
      .reg_rsp                 (unit_regs_rsp[UNIT_FDB]),
      .cfg_age_period          (regs_age_period),
      .fdb_init_done           (fdb_init_done),
      .fdb_learn_drop_queue    (fdb_learn_drop_queue),
      .fdb_learn_drop_set      (fdb_learn_drop_set),
      .fdb_parity_error        (fdb_parity_error)
  );

  // Credit state seen by admission and the scheduler
  logic         [NUM_QUEUES-1:0] credit_sched_eligible;
  logic         [      DESC_W:0] credit_admit_promised_desc;
  logic         [ NUM_LINKS-1:0]           credit_admit_released_valid;
  class_t       [ NUM_LINKS-1:0]           credit_admit_released_class;
  logic         [ NUM_LINKS-1:0][DESC_W:0] credit_admit_released_desc;
  logic                          credit_irq_err_valid;
  err_evt_t                      credit_irq_err;
  logic                          credit_stats_count_valid;
  logic         [          15:0] credit_stats_count_index;
  logic         [          15:0] credit_stats_count_amount;

  // Commit and admission
  logic                          bufmgr_admit_desc_valid;
  desc_idx_t                     bufmgr_admit_desc;
  logic                          admit_bufmgr_desc_pop;
  logic         [      DESC_W:0] bufmgr_admit_free_desc;
  logic                          admit_bufmgr_descwr_valid;
  desc_idx_t                     admit_bufmgr_descwr_idx;
  desc_t                         admit_bufmgr_descwr;
  logic                          bufmgr_admit_descwr_ready;
  logic                          admit_bufmgr_ref_valid;
  ref_set_t                      admit_bufmgr_ref;
  logic                          bufmgr_admit_ref_ready;
  logic                          bufmgr_admit_freed_valid;
  freed_t                        bufmgr_admit_freed;
  logic                          admit_eqm_enq_valid;
  enq_t                          admit_eqm_enq;
  logic                          eqm_admit_enq_ready;
  logic                          admit_stats_drop_valid;
  drop_evt_t                     admit_stats_drop;
  logic                          egress_bufmgr_release_valid;
  release_t                      egress_bufmgr_release;
  logic                          bufmgr_egress_release_ready;

  // Stream filter and FRER
  logic                          psfp_frer_commit_valid;
  commit_t                       psfp_frer_commit;
  stream_side_t                  psfp_frer_side;
  logic                          frer_psfp_commit_ready;
  logic                          frer_admit_commit_valid;
  commit_t                       frer_admit_commit;
  stream_side_t                  frer_admit_side;
  logic                          admit_frer_commit_ready;
  logic                          admit_frer_done_admitted;
  logic                          psfp_count_valid;
  psfp_count_t                   psfp_count;
  logic                          count_psfp_ready;
  logic                          frer_count_valid;
  frer_count_t                   frer_count;
  logic                          count_frer_ready;
  logic                          stream_stats_count_valid;
  logic         [          15:0] stream_stats_count_index;
  logic         [          15:0] stream_stats_count_amount;
  logic                          psfp_init_done;
  logic                          frer_init_done;

  ptl_psfp u_psfp (
      .clk                      (core_clk),
      .rst_n                    (core_rst_sync_n),
      .cfg_psfp_port            (regs_port_cfg),
      .reg_req                  (regs_unit_req[UNIT_PSFP]),
      .reg_rsp                  (unit_regs_rsp[UNIT_PSFP]),
      .ingress_psfp_commit_valid(ingress_psfp_commit_valid),
      .ingress_psfp_commit      (ingress_psfp_commit),
      .psfp_ingress_commit_ready(psfp_ingress_commit_ready),
      .psfp_frer_commit_valid   (psfp_frer_commit_valid),
      .psfp_frer_commit         (psfp_frer_commit),
      .psfp_frer_side           (psfp_frer_side),
      .frer_psfp_commit_ready   (frer_psfp_commit_ready),
      .psfp_count_valid         (psfp_count_valid),
      .psfp_count               (psfp_count),
      .count_psfp_ready         (count_psfp_ready),
      .psfp_init_done           (psfp_init_done)
  );

  ptl_frer u_frer (
      .clk                     (core_clk),
      .rst_n                   (core_rst_sync_n),
      .reg_req                 (regs_unit_req[UNIT_FRER]),
      .reg_rsp                 (unit_regs_rsp[UNIT_FRER]),
      .psfp_frer_commit_valid  (psfp_frer_commit_valid),
      .psfp_frer_commit        (psfp_frer_commit),
      .psfp_frer_side          (psfp_frer_side),
      .frer_psfp_commit_ready  (frer_psfp_commit_ready),
      .frer_admit_commit_valid (frer_admit_commit_valid),
      .frer_admit_commit       (frer_admit_commit),
      .frer_admit_side         (frer_admit_side),
      .admit_frer_commit_ready (admit_frer_commit_ready),
      .admit_frer_done_valid   (admit_frer_done_valid),
      .admit_frer_done_admitted(admit_frer_done_admitted),
      .frer_count_valid        (frer_count_valid),
      .frer_count              (frer_count),
      .count_frer_ready        (count_frer_ready),
      .frer_init_done          (frer_init_done)
  );

  ptl_frer_count u_frer_count (
      .clk                      (core_clk),
      .rst_n                    (core_rst_sync_n),
      .psfp_count_valid         (psfp_count_valid),
      .psfp_count               (psfp_count),
      .count_psfp_ready         (count_psfp_ready),
      .frer_count_valid         (frer_count_valid),
      .frer_count               (frer_count),
      .count_frer_ready         (count_frer_ready),
      .stream_stats_count_valid (stream_stats_count_valid),
      .stream_stats_count_index (stream_stats_count_index),
      .stream_stats_count_amount(stream_stats_count_amount),
      .stats_stream_count_ready (count_ready[3])
  );

  // Thresholds window
  threshold_t [             NUM_QUEUES-1:0] thresholds_eg;
  threshold_t [  NUM_LINKS*NUM_CLASSES-1:0] thresholds_link_in;
  threshold_t [NUM_UPLINKS*NUM_CLASSES-1:0] thresholds_uplink_in;

  ptl_thresholds u_thresholds (
      .clk                 (core_clk),
      .rst_n               (core_rst_sync_n),
      .reg_req             (regs_unit_req[UNIT_ADMIT]),
      .reg_rsp             (unit_regs_rsp[UNIT_ADMIT]),
      .thresholds_eg       (thresholds_eg),
      .thresholds_link_in  (thresholds_link_in),
      .thresholds_uplink_in(thresholds_uplink_in)
  );

  ptl_admit u_admit (
      .clk                        (core_clk),
      .rst_n                      (core_rst_sync_n),
      .cfg_admit_port             (regs_port_cfg),
      .cfg_admit_fanout           (regs_port_fanout[NUM_LINKS-1:0]),
      .events_admit_port_down     (events_port_flush),
      .cfg_admit_eg_threshold     (thresholds_eg),
      .cfg_admit_in_threshold     (thresholds_uplink_in),
      .frer_admit_commit_valid    (frer_admit_commit_valid),
      .frer_admit_commit          (frer_admit_commit),
      .frer_admit_side            (frer_admit_side),
      .admit_frer_commit_ready    (admit_frer_commit_ready),
      .admit_frer_done_valid      (admit_frer_done_valid),
      .admit_frer_done_admitted   (admit_frer_done_admitted),
      .bufmgr_admit_desc_valid    (bufmgr_admit_desc_valid),
      .bufmgr_admit_desc          (bufmgr_admit_desc),
      .admit_bufmgr_desc_pop      (admit_bufmgr_desc_pop),
      .bufmgr_admit_free_cells    (bufmgr_admit_free_cells),
      .bufmgr_admit_free_desc     (bufmgr_admit_free_desc),
      .credit_admit_promised_cells(credit_admit_promised_cells),
      .credit_admit_promised_desc (credit_admit_promised_desc),
      .credit_admit_released_valid(credit_admit_released_valid),
      .credit_admit_released_class(credit_admit_released_class),
      .credit_admit_released_desc (credit_admit_released_desc),
      .admit_ingress_host_hold    (admit_ingress_host_hold),
      .admit_bufmgr_descwr_valid  (admit_bufmgr_descwr_valid),
      .admit_bufmgr_descwr_idx    (admit_bufmgr_descwr_idx),
      .admit_bufmgr_descwr        (admit_bufmgr_descwr),
      .bufmgr_admit_descwr_ready  (bufmgr_admit_descwr_ready),
      .admit_bufmgr_ref_valid     (admit_bufmgr_ref_valid),
      .admit_bufmgr_ref           (admit_bufmgr_ref),
      .bufmgr_admit_ref_ready     (bufmgr_admit_ref_ready),
      .admit_eqm_enq_valid        (admit_eqm_enq_valid),
      .admit_eqm_enq              (admit_eqm_enq),
      .eqm_admit_enq_ready        (eqm_admit_enq_ready),
      .admit_fdb_learn_valid      (admit_fdb_learn_valid),
      .admit_fdb_learn            (admit_fdb_learn),
      .fdb_admit_learn_ready      (fdb_admit_learn_ready),
      .admit_stats_drop_valid     (admit_stats_drop_valid),
      .admit_stats_drop           (admit_stats_drop),
      .egress_bufmgr_release_valid(egress_bufmgr_release_valid),
      .egress_bufmgr_release      (egress_bufmgr_release),
      .bufmgr_egress_release_ready(bufmgr_egress_release_ready),
      .bufmgr_admit_freed_valid   (bufmgr_admit_freed_valid),
      .bufmgr_admit_freed         (bufmgr_admit_freed)
  );

  // Shared buffer
  logic             egress_bufmgr_descrd_valid;
  desc_idx_t        egress_bufmgr_descrd_idx;
  ctx_t             egress_bufmgr_descrd_tag;
  logic             bufmgr_egress_descrd_ready;
  logic             bufmgr_egress_desc_valid;
  desc_t            bufmgr_egress_desc;
  ctx_t             bufmgr_egress_desc_tag;
  logic             bufmgr_egress_desc_fatal;
  logic             egress_bufmgr_cellrd_valid;
  cell_rd_t         egress_bufmgr_cellrd;
  logic             bufmgr_egress_cellrd_ready;
  logic             bufmgr_egress_cellrsp_valid;
  cell_rsp_t        bufmgr_egress_cellrsp;
  logic             bufmgr_irq_err_valid;
  err_evt_t         bufmgr_irq_err;
  logic      [31:0] bufmgr_regs_ecc_corrected;
  logic      [31:0] bufmgr_regs_ecc_fatal;
  logic      [31:0] bufmgr_regs_leak_cells;
  logic      [31:0] bufmgr_regs_audit_sweeps;
  logic             bufmgr_regs_audit_busy;

  ptl_bufmgr u_bufmgr (
      .clk                        (core_clk),
      .rst_n                      (core_rst_sync_n),
      .bufmgr_ingress_cell_valid  (bufmgr_ingress_cell_valid),
      .bufmgr_ingress_cell        (bufmgr_ingress_cell),
      .ingress_bufmgr_cell_pop    (ingress_bufmgr_cell_pop),
      .ingress_bufmgr_spare_valid (ingress_bufmgr_spare_valid),
      .ingress_bufmgr_spare       (ingress_bufmgr_spare),
      .bufmgr_ingress_spare_ready (bufmgr_ingress_spare_ready),
      .ingress_bufmgr_cellwr_valid(ingress_bufmgr_cellwr_valid),
      .ingress_bufmgr_cellwr      (ingress_bufmgr_cellwr),
      .bufmgr_ingress_cellwr_ready(bufmgr_ingress_cellwr_ready),
      .bufmgr_ingress_init_done   (bufmgr_ingress_init_done),
      .bufmgr_admit_desc_valid    (bufmgr_admit_desc_valid),
      .bufmgr_admit_desc          (bufmgr_admit_desc),
      .admit_bufmgr_desc_pop      (admit_bufmgr_desc_pop),
      .admit_bufmgr_descwr_valid  (admit_bufmgr_descwr_valid),
      .admit_bufmgr_descwr_idx    (admit_bufmgr_descwr_idx),
      .admit_bufmgr_descwr        (admit_bufmgr_descwr),
      .bufmgr_admit_descwr_ready  (bufmgr_admit_descwr_ready),
      .admit_bufmgr_ref_valid     (admit_bufmgr_ref_valid),
      .admit_bufmgr_ref           (admit_bufmgr_ref),
      .bufmgr_admit_ref_ready     (bufmgr_admit_ref_ready),
      .bufmgr_admit_freed_valid   (bufmgr_admit_freed_valid),
      .bufmgr_admit_freed         (bufmgr_admit_freed),
      .bufmgr_admit_free_cells    (bufmgr_admit_free_cells),
      .bufmgr_admit_free_desc     (bufmgr_admit_free_desc),
      .egress_bufmgr_descrd_valid (egress_bufmgr_descrd_valid),
      .egress_bufmgr_descrd_idx   (egress_bufmgr_descrd_idx),
      .egress_bufmgr_descrd_tag   (egress_bufmgr_descrd_tag),
      .bufmgr_egress_descrd_ready (bufmgr_egress_descrd_ready),
      .bufmgr_egress_desc_valid   (bufmgr_egress_desc_valid),
      .bufmgr_egress_desc         (bufmgr_egress_desc),
      .bufmgr_egress_desc_tag     (bufmgr_egress_desc_tag),
      .bufmgr_egress_desc_fatal   (bufmgr_egress_desc_fatal),
      .egress_bufmgr_cellrd_valid (egress_bufmgr_cellrd_valid),
      .egress_bufmgr_cellrd       (egress_bufmgr_cellrd),
      .bufmgr_egress_cellrd_ready (bufmgr_egress_cellrd_ready),
      .bufmgr_egress_cellrsp_valid(bufmgr_egress_cellrsp_valid),
      .bufmgr_egress_cellrsp      (bufmgr_egress_cellrsp),
      .egress_bufmgr_release_valid(egress_bufmgr_release_valid),
      .egress_bufmgr_release      (egress_bufmgr_release),
      .bufmgr_egress_release_ready(bufmgr_egress_release_ready),
      .regs_bufmgr_audit_enable   (regs_audit_enable),
      .regs_bufmgr_audit_gap      (16'd0),
      .bufmgr_irq_err_valid       (bufmgr_irq_err_valid),
      .bufmgr_irq_err             (bufmgr_irq_err),
      .bufmgr_regs_ecc_corrected  (bufmgr_regs_ecc_corrected),
      .bufmgr_regs_ecc_fatal      (bufmgr_regs_ecc_fatal),
      .bufmgr_regs_leak_cells     (bufmgr_regs_leak_cells),
      .bufmgr_regs_audit_sweeps   (bufmgr_regs_audit_sweeps),
      .bufmgr_regs_audit_busy     (bufmgr_regs_audit_busy)
  );

  // Queues
  logic                       sched_eqm_deq_valid;
  queue_t                     sched_eqm_deq_queue;
  logic                       sched_credit_deq_late;
  logic                       sched_stats_drop_valid;
  drop_evt_t                  sched_stats_drop;
  logic                       eqm_sched_deq_ready;
  logic                       eqm_sched_entry_valid;
  qentry_t                    eqm_sched_entry;
  queue_t                     eqm_sched_entry_queue;
  logic      [NUM_QUEUES-1:0] eqm_sched_nonempty;
  len_t      [NUM_QUEUES-1:0] eqm_sched_head_len;
  logic      [NUM_QUEUES-1:0] eqm_sched_busy;
  logic                       eqm_egress_flush_valid;
  release_t                   eqm_egress_flush;
  logic                       egress_eqm_flush_ready;
  logic                       eqm_stats_drop_valid;
  drop_evt_t                  eqm_stats_drop;
  logic                       eqm_stats_ecc_corrected;
  logic                       eqm_stats_ecc_recovered;
  logic                       eqm_stats_ecc_lost;
  logic                       eqm_irq_err_valid;
  err_evt_t                   eqm_irq_err;
  logic                       sched_eqm_push_valid;
  queue_t                     sched_eqm_push_queue;
  qentry_t                    sched_eqm_push_entry;
  logic                       eqm_sched_push_ready;
  logic                       eqm_regs_sweep_busy;

  ptl_eqm u_eqm (
      .clk                    (core_clk),
      .rst_n                  (core_rst_sync_n),
      .admit_eqm_enq_valid    (admit_eqm_enq_valid),
      .admit_eqm_enq          (admit_eqm_enq),
      .eqm_admit_enq_ready    (eqm_admit_enq_ready),
      .sched_eqm_deq_valid    (sched_eqm_deq_valid),
      .sched_eqm_deq_queue    (sched_eqm_deq_queue),
      .eqm_sched_deq_ready    (eqm_sched_deq_ready),
      .eqm_sched_entry_valid  (eqm_sched_entry_valid),
      .eqm_sched_entry        (eqm_sched_entry),
      .eqm_sched_entry_queue  (eqm_sched_entry_queue),
      .sched_eqm_push_valid   (sched_eqm_push_valid),
      .sched_eqm_push_queue   (sched_eqm_push_queue),
      .sched_eqm_push_entry   (sched_eqm_push_entry),
      .eqm_sched_push_ready   (eqm_sched_push_ready),
      .eqm_sched_nonempty     (eqm_sched_nonempty),
      .eqm_sched_head_len     (eqm_sched_head_len),
      .eqm_sched_busy         (eqm_sched_busy),
      .core_eqm_port_down     (events_port_flush),
      .eqm_egress_flush_valid (eqm_egress_flush_valid),
      .eqm_egress_flush       (eqm_egress_flush),
      .egress_eqm_flush_ready (egress_eqm_flush_ready),
      .eqm_stats_drop_valid   (eqm_stats_drop_valid),
      .eqm_stats_drop         (eqm_stats_drop),
      .eqm_stats_ecc_corrected(eqm_stats_ecc_corrected),
      .eqm_stats_ecc_recovered(eqm_stats_ecc_recovered),
      .eqm_stats_ecc_lost     (eqm_stats_ecc_lost),
      .eqm_irq_err_valid      (eqm_irq_err_valid),
      .eqm_irq_err            (eqm_irq_err),
      .eqm_regs_sweep_busy    (eqm_regs_sweep_busy)
  );

  // Endpoint credit
  ptl_credit u_credit (
      .clk                        (core_clk),
      .rst_n                      (core_rst_sync_n),
      .events_credit_valid        (events_credit_valid),
      .events_credit_evt          (events_credit_evt),
      .events_credit_link_up      (events_port_ready[NUM_LINKS-1:0]),
      .credit_xing_evt_valid      (credit_link_evt_valid),
      .credit_xing_evt            (credit_link_evt),
      .xing_credit_evt_ready      (credit_link_evt_ready),
      // A late drop is dequeued but never reaches the endpoint
      .sched_eqm_deq_valid        (sched_eqm_deq_valid && !sched_credit_deq_late),
      .sched_eqm_deq_queue        (sched_eqm_deq_queue),
      .eqm_sched_deq_ready        (eqm_sched_deq_ready),
      .eqm_sched_head_len         (eqm_sched_head_len),
      .credit_sched_eligible      (credit_sched_eligible),
      .cfg_credit_port            (regs_port_cfg[NUM_LINKS-1:0]),
      .cfg_credit_fanout          (regs_port_fanout[NUM_LINKS-1:0]),
      .cfg_credit_sync_period     (regs_global_cfg.sync_period_ns),
      .cfg_credit_in_threshold    (thresholds_link_in),
      .bufmgr_credit_free_cells   (bufmgr_admit_free_cells),
      .bufmgr_credit_free_desc    (bufmgr_admit_free_desc),
      .ingress_admit_commit_valid (ingress_psfp_commit_valid),
      .ingress_admit_commit       (ingress_psfp_commit),
      .admit_ingress_commit_ready (psfp_ingress_commit_ready),
      .bufmgr_admit_freed_valid   (bufmgr_admit_freed_valid),
      .bufmgr_admit_freed         (bufmgr_admit_freed),
      .reg_req                    (regs_unit_req[UNIT_CREDIT]),
      .reg_rsp                    (unit_regs_rsp[UNIT_CREDIT]),
      .credit_admit_promised_cells(credit_admit_promised_cells),
      .credit_admit_promised_desc (credit_admit_promised_desc),
      .credit_admit_released_valid(credit_admit_released_valid),
      .credit_admit_released_class(credit_admit_released_class),
      .credit_admit_released_desc (credit_admit_released_desc),
      .credit_irq_err_valid       (credit_irq_err_valid),
      .credit_irq_err             (credit_irq_err),
      .credit_stats_count_valid   (credit_stats_count_valid),
      .credit_stats_count_index   (credit_stats_count_index),
      .credit_stats_count_amount  (credit_stats_count_amount),
      .stats_credit_count_ready   (count_ready[5])
  );

  // Scheduler
  logic      [NUM_CTX-1:0] egress_sched_ctx_ready;
  logic                    sched_egress_dispatch_valid;
  dispatch_t               sched_egress_dispatch;
  logic                    egress_sched_dispatch_ready;

  logic                    sched_irq_err_valid;
  err_evt_t                sched_irq_err;

  logic     [NUM_LINKS-1:0] egress_sched_fetch_valid;
  logic     [NUM_LINKS-1:0] egress_sched_fetch_dropped;
  logic                     sched_egress_release_valid;
  release_t                 sched_egress_release;
  logic                     egress_sched_release_ready;

  ptl_sched u_sched (
      .clk                        (core_clk),
      .rst_n                      (core_rst_sync_n),
      .cfg_sched_port             (regs_port_cfg),
      .timebase_sched_time        (timebase_local_time),
      .timebase_sched_ptp         (timebase_time),
      .timebase_sched_step        (timebase_step),
      .reg_req                    (regs_unit_req[UNIT_SCHED]),
      .reg_rsp                    (unit_regs_rsp[UNIT_SCHED]),
      .sched_link_evt_valid       (sched_link_evt_valid),
      .sched_link_evt             (sched_link_evt),
      .link_sched_evt_ready       (sched_link_evt_ready),
      .sched_link_hold            (sched_link_hold),
      .sched_irq_err_valid        (sched_irq_err_valid),
      .sched_irq_err              (sched_irq_err),
      .eqm_sched_nonempty         (eqm_sched_nonempty),
      .eqm_sched_head_len         (eqm_sched_head_len),
      .eqm_sched_busy             (eqm_sched_busy),
      .sched_eqm_deq_valid        (sched_eqm_deq_valid),
      .sched_eqm_deq_queue        (sched_eqm_deq_queue),
      .eqm_sched_deq_ready        (eqm_sched_deq_ready),
      .sched_credit_deq_late      (sched_credit_deq_late),
      .eqm_sched_entry_valid      (eqm_sched_entry_valid),
      .eqm_sched_entry            (eqm_sched_entry),
      .eqm_sched_entry_queue      (eqm_sched_entry_queue),
      .gate_sched_eligible        (credit_sched_eligible),
      .sched_eqm_push_valid       (sched_eqm_push_valid),
      .sched_eqm_push_queue       (sched_eqm_push_queue),
      .sched_eqm_push_entry       (sched_eqm_push_entry),
      .eqm_sched_push_ready       (eqm_sched_push_ready),
      .port_sched_evt_valid       (events_sched_valid),
      .port_sched_evt             (events_sched_evt),
      .events_sched_port_ready    (events_port_ready),
      .egress_sched_ctx_ready     (egress_sched_ctx_ready),
      .sched_egress_dispatch_valid(sched_egress_dispatch_valid),
      .sched_egress_dispatch      (sched_egress_dispatch),
      .egress_sched_dispatch_ready(egress_sched_dispatch_ready),
      .core_sched_port_down       (~xing_core_port_up),
      .egress_sched_fetch_valid   (egress_sched_fetch_valid),
      .egress_sched_fetch_dropped (egress_sched_fetch_dropped),
      .sched_egress_release_valid (sched_egress_release_valid),
      .sched_egress_release       (sched_egress_release),
      .egress_sched_release_ready (egress_sched_release_ready),
      .sched_egress_link_discard  (sched_egress_link_discard),
      .sched_stats_drop_valid     (sched_stats_drop_valid),
      .sched_stats_drop           (sched_stats_drop)
  );

  // Egress readers
  logic      egress_stats_drop_valid;
  drop_evt_t egress_stats_drop;
  logic      egress_irq_cell_err_valid;
  err_evt_t  egress_irq_cell_err;
  logic      egress_irq_desc_err_valid;
  err_evt_t  egress_irq_desc_err;

  ptl_egress #(
      .FREE_W     (FREE_W),
      .EARLY_WORDS(6)
  ) u_egress (
      .clk                         (core_clk),
      .rst_n                       (core_rst_sync_n),
      .core_egress_port_down       (~xing_core_port_up),
      .sched_egress_link_discard   (sched_egress_link_discard),
      .sched_egress_dispatch_valid (sched_egress_dispatch_valid),
      .sched_egress_dispatch       (sched_egress_dispatch),
      .egress_sched_dispatch_ready (egress_sched_dispatch_ready),
      .egress_sched_ctx_ready      (egress_sched_ctx_ready),
      .egress_bufmgr_descrd_valid  (egress_bufmgr_descrd_valid),
      .egress_bufmgr_descrd_idx    (egress_bufmgr_descrd_idx),
      .egress_bufmgr_descrd_tag    (egress_bufmgr_descrd_tag),
      .bufmgr_egress_descrd_ready  (bufmgr_egress_descrd_ready),
      .bufmgr_egress_desc_valid    (bufmgr_egress_desc_valid),
      .bufmgr_egress_desc          (bufmgr_egress_desc),
      .bufmgr_egress_desc_tag      (bufmgr_egress_desc_tag),
      .bufmgr_egress_desc_fatal    (bufmgr_egress_desc_fatal),
      .egress_bufmgr_cellrd_valid  (egress_bufmgr_cellrd_valid),
      .egress_bufmgr_cellrd        (egress_bufmgr_cellrd),
      .bufmgr_egress_cellrd_ready  (bufmgr_egress_cellrd_ready),
      .bufmgr_egress_cellrsp_valid (bufmgr_egress_cellrsp_valid),
      .bufmgr_egress_cellrsp       (bufmgr_egress_cellrsp),
      .egress_bufmgr_release_valid (egress_bufmgr_release_valid),
      .egress_bufmgr_release       (egress_bufmgr_release),
      .bufmgr_egress_release_ready (bufmgr_egress_release_ready),
      .eqm_egress_flush_valid      (eqm_egress_flush_valid),
      .eqm_egress_flush            (eqm_egress_flush),
      .egress_eqm_flush_ready      (egress_eqm_flush_ready),
      .sched_egress_release_valid  (sched_egress_release_valid),
      .sched_egress_release        (sched_egress_release),
      .egress_sched_release_ready  (egress_sched_release_ready),
      .egress_sched_fetch_valid    (egress_sched_fetch_valid),
      .egress_sched_fetch_dropped  (egress_sched_fetch_dropped),
      .egress_events_handed        (egress_events_handed),
      .egress_events_poisoned      (egress_events_poisoned),
      .egress_events_dropped       (egress_events_dropped),
      .egress_events_poison_open   (egress_events_poison_open),
      .egress_events_poison_dropped(egress_events_poison_dropped),
      .egress_xing_valid           (egress_xing_valid),
      .egress_xing_word            (egress_xing_word),
      .xing_egress_ready           (xing_egress_ready),
      .xing_egress_free            (xing_egress_free),
      .egress_stats_drop_valid     (egress_stats_drop_valid),
      .egress_stats_drop           (egress_stats_drop),
      .egress_irq_cell_err_valid   (egress_irq_cell_err_valid),
      .egress_irq_cell_err         (egress_irq_cell_err),
      .egress_irq_desc_err_valid   (egress_irq_desc_err_valid),
      .egress_irq_desc_err         (egress_irq_desc_err)
  );

  // Slow counters of the buffer manager and the FDB
  logic        sampler_stats_count_valid;
  logic [15:0] sampler_stats_count_index;
  logic [15:0] sampler_stats_count_amount;

  ptl_count_sampler #(
      .NUM_PULSE    (6),
      .NUM_RUNNING  (4),
      .PULSE_INDEX  ({
        16'(STATS_QLINK_LOST),
        16'(STATS_QLINK_SECOND_COPY),
        16'(STATS_QLINK_CORRECTED),
        16'h02CE,
        16'h02CD,
        16'h02CC
      }),
      .RUNNING_INDEX({16'h02C9, 16'h02C8, 16'h02C1, 16'h02C0})
  ) u_count_sampler (
      .clk(core_clk),
      .rst_n(core_rst_sync_n),
      .pulse({
        eqm_stats_ecc_lost,
        eqm_stats_ecc_recovered,
        eqm_stats_ecc_corrected,
        fdb_parity_error,
        fdb_learn_drop_set,
        fdb_learn_drop_queue
      }),
      .running({
        bufmgr_regs_audit_sweeps,
        bufmgr_regs_leak_cells,
        bufmgr_regs_ecc_fatal,
        bufmgr_regs_ecc_corrected
      }),
      .sampler_stats_count_valid(sampler_stats_count_valid),
      .sampler_stats_count_index(sampler_stats_count_index),
      .sampler_stats_count_amount(sampler_stats_count_amount),
      .stats_sampler_count_ready (count_ready[4])
  );

  // Statistics sources
  logic [NUM_COUNT_SRC-1:0]       count_valid;
  logic [NUM_COUNT_SRC-1:0][15:0] count_index;
  logic [NUM_COUNT_SRC-1:0][15:0] count_amount;
  logic                           stats_init_done;
  // No event can set this flag by design: drops are summed per counter, the
  // commit counts come first in their lanes and every other source waits on
  // count_ready. So it has no register bit, and a bound checker asserts that
  // it stays low.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           stats_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  // Every port counts its own copies sent, so no count is made at dispatch.
  // The frame and byte counts of the commit are taken whenever they come,
  // and every other source holds its event until it is taken.
  always_comb begin
    count_valid[0] = ingress_psfp_commit_valid && psfp_ingress_commit_ready;
    count_index[0] = stats_port_index(ingress_psfp_commit.in_port, STATS_RX_FRAMES);
    count_amount[0] = 16'd1;
    count_valid[1] = count_valid[0];
    count_index[1] = stats_port_index(ingress_psfp_commit.in_port, STATS_RX_BYTES);
    count_amount[1] = 16'(ingress_psfp_commit.len);

    count_valid[2] = events_stats_count_valid;
    count_index[2] = events_stats_count_index;
    count_amount[2] = events_stats_count_amount;

    count_valid[3] = stream_stats_count_valid;
    count_index[3] = stream_stats_count_index;
    count_amount[3] = stream_stats_count_amount;

    count_valid[4] = sampler_stats_count_valid;
    count_index[4] = sampler_stats_count_index;
    count_amount[4] = sampler_stats_count_amount;

    count_valid[5] = credit_stats_count_valid;
    count_index[5] = credit_stats_count_index;
    count_amount[5] = credit_stats_count_amount;

    count_valid[6] = events_stats_loss_valid;
    count_index[6] = events_stats_loss_index;
    count_amount[6] = events_stats_loss_amount;
  end

  ptl_stats #(
      .NUM_DROP_SRC (NUM_DROP_SRC),
      .NUM_COUNT_SRC(NUM_COUNT_SRC),
      .COUNT_WAITS  (COUNT_WAITS)
  ) u_stats (
      .clk            (core_clk),
      .rst_n          (core_rst_sync_n),
      .reg_req        (regs_unit_req[UNIT_STATS]),
      .reg_rsp        (unit_regs_rsp[UNIT_STATS]),
      .drop_valid     ({sched_stats_drop_valid, egress_stats_drop_valid, eqm_stats_drop_valid,
                        admit_stats_drop_valid}),
      .drop_evt       ({sched_stats_drop, egress_stats_drop, eqm_stats_drop, admit_stats_drop}),
      .count_valid    (count_valid),
      .count_index    (count_index),
      .count_amount   (count_amount),
      .count_ready    (count_ready),
      .stats_init_done(stats_init_done),
      .stats_overflow (stats_overflow)
  );

  // Errors and interrupt
  ptl_irq #(
      .NUM_SOURCES(NUM_ERR_SRC)
  ) u_irq (
      .clk(core_clk),
      .rst_n(core_rst_sync_n),
      .reg_req(regs_unit_req[UNIT_IRQ]),
      .reg_rsp(unit_regs_rsp[UNIT_IRQ]),
      .err_valid({
        credit_irq_err_valid,
        sched_irq_err_valid,
        events_irq_err_valid,
        egress_irq_desc_err_valid,
        egress_irq_cell_err_valid,
        eqm_irq_err_valid,
        bufmgr_irq_err_valid
      }),
      .err_evt({
        credit_irq_err,
        sched_irq_err,
        events_irq_err,
        egress_irq_desc_err,
        egress_irq_cell_err,
        eqm_irq_err,
        bufmgr_irq_err
      }),
      .apb_clk(apb_clk),
      .apb_rst_n(apb_rst_sync_n),
      .irq(irq)
  );

  // Register file
  logic [NUM_PORTS-1:0][6:0] port_status;

  always_comb begin
    port_status = events_port_status;
    for (int unsigned i = 0; i < NUM_LINKS; i++) port_status[i][5] = sched_link_hold[i];
  end

  assign core_init_done = bufmgr_ingress_init_done && fdb_init_done && stats_init_done
                          && psfp_init_done && frer_init_done;

  ptl_regs #(
      .REG_UNITS(REG_UNITS)
  ) u_regs (
      .apb_clk              (apb_clk),
      .apb_rst_n            (apb_rst_sync_n),
      .apb_psel             (apb_psel),
      .apb_penable          (apb_penable),
      .apb_pwrite           (apb_pwrite),
      .apb_paddr            (apb_paddr),
      .apb_pwdata           (apb_pwdata),
      .apb_pstrb            (apb_pstrb),
      .apb_pprot            (apb_pprot),
      .apb_prdata           (apb_prdata),
      .apb_pready           (apb_pready),
      .apb_pslverr          (apb_pslverr),
      .core_clk             (core_clk),
      .core_rst_n           (core_rst_sync_n),
      .regs_unit_req        (regs_unit_req),
      .unit_regs_rsp        (unit_regs_rsp),
      .core_regs_init_done  (core_init_done),
      .core_regs_audit_busy (bufmgr_regs_audit_busy || eqm_regs_sweep_busy),
      .core_regs_free_cells (bufmgr_admit_free_cells),
      .core_regs_free_desc  (bufmgr_admit_free_desc),
      .core_regs_port_up    (events_port_ready),
      .core_regs_port_status(port_status),
      .regs_global_cfg      (regs_global_cfg),
      .regs_port_cfg        (regs_port_cfg),
      .regs_port_fanout     (regs_port_fanout),
      .regs_audit_enable    (regs_audit_enable),
      .regs_age_period      (regs_age_period)
  );

endmodule
