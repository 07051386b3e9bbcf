// Hub top-level testbench
`timescale 1ns / 1ps

module tb_hub;
  import ptl_pkg::*;
  import ptl_tb_pkg::*;
  import ptl_tb_model_pkg::*;
  import ptl_tb_regs_pkg::*;

  localparam real CORE_PERIOD_NS = 3.125;
  localparam int LATENCY_TARGET_CYCLES = 160;
  localparam real LINK_BYTE_NS = 3.2;

  // Clocks and resets
  logic                   core_clk;
  logic                   apb_clk;
  logic                   host_clk;
  logic [  NUM_LINKS-1:0] link_clk;
  logic [NUM_UPLINKS-1:0] xgmii_clk;
  int                     port_ppm    [NUM_PORTS];
  int                     port_phase  [NUM_PORTS];

  logic                   core_rst_n;
  logic                   apb_rst_n;
  logic                   host_rst_n;
  logic [  NUM_LINKS-1:0] link_rst_n;
  logic [NUM_UPLINKS-1:0] xgmii_rst_n;
  logic [  NUM_LINKS-1:0] link_pcs_up;

  ptl_tb_clock #(
      .PERIOD_FS(3_125_000)
  ) u_core_clock (
      .ppm     (0),
      .phase_ps(1),
      .clk     (core_clk)
  );

  ptl_tb_clock #(
      .PERIOD_FS(10_000_000)
  ) u_apb_clock (
      .ppm     (0),
      .phase_ps(2),
      .clk     (apb_clk)
  );

  ptl_tb_clock #(
      .PERIOD_FS(6_400_000)
  ) u_host_clock (
      .ppm     (port_ppm[HOST_PORT]),
      .phase_ps(port_phase[HOST_PORT]),
      .clk     (host_clk)
  );

  for (genvar i = 0; i < NUM_LINKS; i++) begin : g_link_clock
    ptl_tb_clock #(
        .PERIOD_FS(6_400_000)
    ) u_clock (
        .ppm     (port_ppm[i]),
        .phase_ps(port_phase[i]),
        .clk     (link_clk[i])
    );
  end

  for (genvar j = 0; j < NUM_UPLINKS; j++) begin : g_xgmii_clock
    ptl_tb_clock #(
        .PERIOD_FS(6_400_000)
    ) u_clock (
        .ppm     (port_ppm[UPLINK_PORT_BASE+j]),
        .phase_ps(port_phase[UPLINK_PORT_BASE+j]),
        .clk     (xgmii_clk[j])
    );
  end

  // Hub
  wire  [       NUM_LINKS-1:0][15:0] link_rx_data;
  wire  [       NUM_LINKS-1:0][ 1:0] link_rx_k;
  logic [       NUM_LINKS-1:0][15:0] link_tx_data;
  logic [       NUM_LINKS-1:0][ 1:0] link_tx_k;
  wire  [     NUM_UPLINKS-1:0][63:0] xgmii_rxd;
  wire  [     NUM_UPLINKS-1:0][ 7:0] xgmii_rxc;
  logic [     NUM_UPLINKS-1:0][63:0] xgmii_txd;
  logic [     NUM_UPLINKS-1:0][ 7:0] xgmii_txc;
  logic [                63:0]       s_axis_tdata;
  logic [                 7:0]       s_axis_tkeep;
  logic                              s_axis_tlast;
  logic [ HOST_TUSER_IN_W-1:0]       s_axis_tuser;
  logic                              s_axis_tvalid;
  logic                              s_axis_tready;
  logic [                63:0]       m_axis_tdata;
  logic [                 7:0]       m_axis_tkeep;
  logic                              m_axis_tlast;
  logic [HOST_TUSER_OUT_W-1:0]       m_axis_tuser;
  logic                              m_axis_tvalid;
  logic                              m_axis_tready;
  logic                              apb_psel;
  logic                              apb_penable;
  logic                              apb_pwrite;
  logic [      REG_ADDR_W-1:0]       apb_paddr;
  logic [                31:0]       apb_pwdata;
  logic [                 3:0]       apb_pstrb;
  logic [                 2:0]       apb_pprot;
  logic [                31:0]       apb_prdata;
  logic                              apb_pready;
  logic                              apb_pslverr;
  logic                              irq;

  ptl_hub u_hub (
      .core_clk     (core_clk),
      .core_rst_n   (core_rst_n),
      .link_clk     (link_clk),
      .link_rst_n   (link_rst_n),
      .link_pcs_up  (link_pcs_up),
      .link_rx_data (link_rx_data),
      .link_rx_k    (link_rx_k),
      .link_tx_data (link_tx_data),
      .link_tx_k    (link_tx_k),
      .xgmii_clk    (xgmii_clk),
      .xgmii_rst_n  (xgmii_rst_n),
      .xgmii_rxd    (xgmii_rxd),
      .xgmii_rxc    (xgmii_rxc),
      .xgmii_txd    (xgmii_txd),
      .xgmii_txc    (xgmii_txc),
      .host_clk     (host_clk),
      .host_rst_n   (host_rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .apb_clk      (apb_clk),
      .apb_rst_n    (apb_rst_n),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_paddr    (apb_paddr),
      .apb_pwdata   (apb_pwdata),
      .apb_pstrb    (apb_pstrb),
      .apb_pprot    (apb_pprot),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr),
      .irq          (irq)
  );

  // Far ends of the ports
  for (genvar i = 0; i < NUM_LINKS; i++) begin : g_link
    ptl_tb_link_bfm #(
        .PORT(i)
    ) u_bfm (
        .clk       (link_clk[i]),
        .peer_rst_n(link_rst_n[i] && core_rst_n),
        .pcs_up    (link_pcs_up[i]),
        .tx_data   (link_rx_data[i]),
        .tx_k      (link_rx_k[i]),
        .rx_data   (link_tx_data[i]),
        .rx_k      (link_tx_k[i])
    );
  end

  event link_state_dump;

  for (genvar i = 0; i < NUM_LINKS; i++) begin : g_link_dump
    always @(link_state_dump) g_link[i].u_bfm.show_state();
  end

  for (genvar j = 0; j < NUM_UPLINKS; j++) begin : g_xgmii
    ptl_tb_xgmii_bfm #(
        .UPLINK(j)
    ) u_bfm (
        .clk       (xgmii_clk[j]),
        .peer_rst_n(xgmii_rst_n[j]),
        .txd       (xgmii_rxd[j]),
        .txc       (xgmii_rxc[j]),
        .rxd       (xgmii_txd[j]),
        .rxc       (xgmii_txc[j])
    );
  end

  ptl_tb_axis_source u_axis_source (
      .clk   (host_clk),
      .rst_n (host_rst_n),
      .tdata (s_axis_tdata),
      .tkeep (s_axis_tkeep),
      .tlast (s_axis_tlast),
      .tuser (s_axis_tuser),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready)
  );

  // Tests may stall the hub-to-host stream, for example inside a frame
  logic host_sink_hold = 1'b0;

  ptl_tb_axis_sink u_axis_sink (
      .clk   (host_clk),
      .rst_n (host_rst_n),
      .hold  (host_sink_hold),
      .tdata (m_axis_tdata),
      .tkeep (m_axis_tkeep),
      .tlast (m_axis_tlast),
      .tuser (m_axis_tuser),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready)
  );

  ptl_tb_apb_master u_apb (
      .clk    (apb_clk),
      .rst_n  (apb_rst_n),
      .psel   (apb_psel),
      .penable(apb_penable),
      .pwrite (apb_pwrite),
      .paddr  (apb_paddr),
      .pwdata (apb_pwdata),
      .pstrb  (apb_pstrb),
      .pprot  (apb_pprot),
      .prdata (apb_prdata),
      .pready (apb_pready),
      .pslverr(apb_pslverr)
  );

  // Model, scoreboard and capture
  hub_model        model;
  scoreboard       board;
  pcap_writer      pcap;
  string           test_name;
  string           pcap_path;
  int unsigned     seed;
  int unsigned     next_id = 1;
  longint          core_cycles = 0;
  longint          watchdog_cycles;
  bit              running = 0;
  bit              port_disturbed        [NUM_PORTS];
  bit              traffic_stop = 0;
  bit              trace_egress = 0;

  // Uplinks have no flow control, so under overload their frames may be
  // dropped for space
  bit              uplink_lossy = 0;

  // Cuts and resets hit frames on the wire, which then count as framing or
  // truncated drops that the model cannot place
  bit              drop_counts_exact = 1;

  // PTP time runs from zero at core reset release, one increment of
  // 3.125 ns a core cycle
  realtime         core_release = 0;
  // The core reset synchronizer releases the time base on the second core
  // edge, where PTP time is zero
  realtime         ptp_zero = 0;
  bit              gate_watch = 0;
  tb_frame         gate_log              [        $];

  // With +no_links the endpoint links stay down and out of VLAN 1, which
  // lets the uplinks and the host port run on their own.
  port_mask_t      active_ports = '1;

  // Latency probes, by frame identifier
  tb_frame         probe_frame           [int unsigned];
  realtime         probe_worst           [int unsigned];
  int unsigned     probe_copies          [int unsigned];

  // Egress timing for the rate checks
  int unsigned     egress_seen           [NUM_PORTS];
  realtime         egress_first          [NUM_PORTS];
  realtime         egress_last           [NUM_PORTS];
  int unsigned     egress_count          [NUM_PORTS];

  // Start of every copy seen, by port and frame, and the starts and stored
  // lengths per port in the order they left
  realtime         egress_start          [longint unsigned];
  host_tuser_out_t host_receive_stamp    [int unsigned];
  realtime         egress_starts         [NUM_PORTS]        [$];
  int unsigned     egress_lengths        [NUM_PORTS]        [$];

  always @(posedge core_clk) begin
    core_cycles++;
    for (int p = 0; p < NUM_PORTS; p++) begin
      while (rx_queue[p].size() != 0) begin
        tb_frame frame;
        frame = rx_queue[p].pop_front();
        if (p >= UPLINK_PORT_BASE && p < HOST_PORT && pcap != null)
          pcap.write(frame.bad_fcs ? frame.data : append_fcs(frame.data), frame.t_first);
        if (egress_count[p] == 0) egress_first[p] = frame.t_first;
        egress_last[p] = frame.t_first;
        egress_count[p]++;
        egress_seen[p]++;
        egress_start[{32'(p), frame.id}] = frame.t_first;
        if (p == HOST_PORT) host_receive_stamp[frame.id] = host_tuser_out_t'(frame.tuser);
        egress_starts[p].push_back(frame.t_first);
        egress_lengths[p].push_back(frame.data.size());
        if (gate_watch && p == UPLINK_PORT_BASE) begin
          frame.tclass = board.class_of(p, frame.id);
          gate_log.push_back(frame);
        end
        if (probe_frame.exists(frame.id)) begin
          realtime delay;
          delay = frame.t_first - probe_frame[frame.id].t_last;
          probe_copies[frame.id]++;
          if (delay > probe_worst[frame.id]) probe_worst[frame.id] = delay;
        end
        if (trace_egress)
          $display(
              "%t egress port %0d frame %0d len %0d class %0d bad %0d",
              $realtime,
              p,
              frame.id,
              frame.data.size(),
              frame.tclass,
              frame.bad_fcs
          );
        if (board != null) board.observe(p, frame);
      end
      while (lost_queue[p].size() != 0) begin
        tb_frame frame;
        frame = lost_queue[p].pop_front();
        if (board != null) board.make_optional(frame.id);
      end
    end
  end

  // Watchdog
  always @(posedge core_clk) begin
    if (running && core_cycles > watchdog_cycles) begin
      $display("watchdog: pending %0d, tx idle %0b", board.pending(), all_tx_idle());
      $fatal(1, "watchdog: %s still running after %0d core cycles", test_name, core_cycles);
    end
  end

  // No port may accept a transfer while the logic behind it is in reset
  int unsigned core_reset_host_cycles = 0;

  // Sampled just after the edge, because a reset asserted in the same time
  // step as the edge clears the port's registers only after this block ran
  always @(negedge host_clk) begin
    #1ps;
    if (core_rst_n === 1'b0) core_reset_host_cycles++;
    else core_reset_host_cycles = 0;
    if (running && s_axis_tready === 1'b1 && (host_rst_n === 1'b0 || core_reset_host_cycles > 4))
      tb_error("host: s_axis_tready high while the host or core domain is in reset");
    if (running && m_axis_tvalid === 1'b1 && host_rst_n === 1'b0)
      tb_error("host: m_axis_tvalid high while the host domain is in reset");
  end

  for (genvar i = 0; i < NUM_LINKS; i++) begin : g_link_reset_check
    always @(negedge link_clk[i]) begin
      if (running && link_rst_n[i] === 1'b0 && link_tx_k[i] == 2'b11 &&
          link_tx_data[i][7:0] inside {K_SLF, K_SCB})
        tb_error($sformatf("link %0d: block started while the link domain is in reset", i));
    end
  end

  for (genvar j = 0; j < NUM_UPLINKS; j++) begin : g_xgmii_reset_check
    always @(negedge xgmii_clk[j]) begin
      if (running && xgmii_rst_n[j] === 1'b0)
        for (int lane = 0; lane < 8; lane++)
        if (xgmii_txc[j][lane] === 1'b1 && xgmii_txd[j][8*lane+:8] == 8'hFB)
          tb_error($sformatf("uplink %0d: frame started while the uplink domain is in reset", j));
    end
  end

  // Register access
  // Tests reach the APB master through one process. Every task is inlined
  // into its caller in the coverage build, and with several thousand
  // register accesses in the tests, copies of the bus access made the test
  // process too large for its gate and lifetime passes to finish.
  semaphore    reg_lock = new(1);
  bit          reg_busy = 0;
  bit          reg_request_write;
  logic [15:0] reg_request_addr;
  logic [31:0] reg_request_data;
  logic [31:0] reg_response_data;

  task automatic reg_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata);
    reg_lock.get(1);
    reg_request_write = write;
    reg_request_addr  = addr;
    reg_request_data  = wdata;
    reg_busy          = 1;
    wait (!reg_busy);
    rdata = reg_response_data;
    reg_lock.put(1);
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    reg_access(1, addr, data, unused);
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    reg_access(0, addr, 32'h0, data);
  endtask

  // Credit settings go to the model as their writes complete
  logic [31:0] thresh_data0 = 32'h0;

  function automatic void model_settings_write(input logic [15:0] addr, input logic [31:0] data);
    int port;
    int offset;
    if (addr >= PORT_BASE && addr < PORT_BASE + NUM_PORTS * PORT_STRIDE) begin
      port   = (addr - PORT_BASE) / PORT_STRIDE;
      offset = (addr - PORT_BASE) % PORT_STRIDE;
      if (offset == PORT_CLASS_MODE) model.hold_classes[port] = data[15:8];
      if (offset == PORT_FANOUT)
        for (int c = 0; c < NUM_CLASSES; c++) model.fanout[port][c] = data[4*c+:4];
    end
    if (addr == WIN_THRESH + WIN_DATA0) thresh_data0 = data & THRESH_FIELDS;
    if (addr == WIN_THRESH + WIN_CMD && data[19:16] == OP_WRITE && data[15:0] < NUM_QUEUES)
      model.ingress_reserve[data[15:0]/NUM_CLASSES][data[15:0]%NUM_CLASSES] = thresh_data0[13:0];
    model.credit_settings_written($realtime);
  endfunction

  task automatic reg_expect(input logic [15:0] addr, input logic [31:0] expected,
                            input string what);
    logic [31:0] data;
    reg_read(addr, data);
    if (data !== expected)
      tb_error($sformatf("%s: register %04x reads %08x, expected %08x", what, addr, data, expected
               ));
  endtask

  task automatic window_command(input logic [15:0] base, input int op, input int unsigned index);
    logic [31:0] status;
    int          polls;
    reg_write(base + WIN_CMD, (32'(op) << 16) | 32'(index[15:0]));
    polls = 0;
    do begin
      reg_read(base + WIN_WSTATUS, status);
      polls++;
      if (polls > 1000) $fatal(1, "window %04x: busy after %0d polls", base, polls);
    end while (status[0]);
    if (status[1])
      tb_error($sformatf("window %04x: operation %0d on %0d reports an error", base, op, index));
  endtask

  task automatic fdb_insert(input mac_t mac, input vid_t vid, input port_mask_t mask,
                            input bit flood, input int stream = -1);
    logic [9:0] handle;
    handle = stream >= 0 ? 10'(stream) : 10'h0;
    reg_write(WIN_FDB + WIN_DATA0, mac[31:0]);
    reg_write(WIN_FDB + WIN_DATA0 + 4, {4'h0, vid, mac[47:32]});
    reg_write(WIN_FDB + WIN_DATA0 + 8, {
              1'b0, flood, 1'b1, 1'b1, 1'b0, stream >= 0, handle, 5'h0, mask});
    window_command(WIN_FDB, OP_INSERT, 0);
    model.add_static(mac, vid, mask, stream);
  endtask

  task automatic stream_write(input int stream, input bit generation, input bit recovery,
                              input bit in_order, input int unsigned history);
    reg_write(WIN_STREAM + WIN_DATA0, {
              16'd1000, 6'h0, 6'(history), 1'b0, in_order, recovery, generation});
    reg_write(WIN_STREAM + WIN_DATA0 + 4, 32'h0);
    reg_write(WIN_STREAM + WIN_DATA0 + 8, 32'h0);
    reg_write(WIN_STREAM + WIN_DATA0 + 12, 32'h0);
    window_command(WIN_STREAM, OP_WRITE, stream);
    model.set_stream(stream, generation, recovery, in_order, history);
  endtask

  task automatic vlan_write(input vid_t vid, input port_mask_t members);
    reg_write(WIN_VLAN + WIN_DATA0, 32'(members));
    window_command(WIN_VLAN, OP_WRITE, vid);
    model.vlan_members[vid] = members;
  endtask

  task automatic stat_read(input int index, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    reg_write(REG_STAT_SEL, 32'(index));
    reg_read(REG_STAT_LO, low);
    reg_read(REG_STAT_HI, high);
    value = {high, low};
  endtask

  task automatic set_class_mode(input int port, input logic [7:0] express, input logic [7:0] hold);
    reg_write(port_reg(port, PORT_CLASS_MODE), {16'h0, hold, express});
    model.express_classes[port] = express;
  endtask

  // Resets and init
  task automatic wait_core_cycles(input int cycles);
    repeat (cycles) @(posedge core_clk);
  endtask

  task automatic wait_init_done();
    logic [31:0] status;
    bit          error;
    int          polls;
    polls = 0;
    do begin
      u_apb.access(0, REG_STATUS, 0, status, error);
      if (error) tb_error("STATUS answered with pslverr");
      polls++;
      if (polls > 2000) $fatal(1, "init_done not set after %0d polls", polls);
    end while (!status[STATUS_INIT_DONE]);
  endtask

  task automatic wait_ports_up(input int unsigned timeout_ns = 200_000);
    logic    [31:0] ports;
    realtime        start;
    start = $realtime;
    forever begin
      bit links_up;
      reg_read(REG_PORT_UP, ports);
      links_up = 1;
      for (int i = 0; i < NUM_LINKS; i++) if (!link_up[i] && active_ports[i]) links_up = 0;
      if ((ports[NUM_PORTS-1:0] & active_ports) == active_ports && links_up) break;
      if ($realtime - start > timeout_ns)
        $fatal(
            1,
            "ports not up after %0d ns: PORT_UP %03x, links %b",
            timeout_ns,
            ports[10:0],
            {
              link_up[7],
              link_up[6],
              link_up[5],
              link_up[4],
              link_up[3],
              link_up[2],
              link_up[1],
              link_up[0]
            }
        );
      #500;
    end
  endtask

  // Every reset pin falls at the start, so an asynchronous reset also takes
  // effect in a run that begins from a random two-state value.
  task automatic power_on_reset();
    core_rst_n  = 1;
    apb_rst_n   = 1;
    host_rst_n  = 1;
    link_rst_n  = '1;
    xgmii_rst_n = '1;
    link_pcs_up = '0;
    #1;
    core_rst_n  = 0;
    apb_rst_n   = 0;
    host_rst_n  = 0;
    link_rst_n  = '0;
    xgmii_rst_n = '0;
    #199;
    apb_rst_n   = 1;
    host_rst_n  = 1;
    link_rst_n  = '1;
    xgmii_rst_n = '1;
    #50;
    core_rst_n   = 1;
    core_release = $realtime;
    fork
      begin
        repeat (2) @(posedge core_clk);
        ptp_zero = $realtime;
      end
    join_none
    wait_init_done();
    configure_links();
    link_pcs_up = active_ports[NUM_LINKS-1:0];
    if (active_ports != '1) vlan_write(12'd1, active_ports);
    wait_ports_up();
  endtask

  // The hub clamps grants to the receive space it holds for each endpoint
  // class, so it is set to what the far end will grant before links start.
  // A hub built without the credit window answers it with pslverr. We then
  // say so and go on, since its grants are then not clamped either.
  task automatic configure_links();
    logic [31:0] unused;
    bit          error;
    u_apb.access(0, WIN_CREDIT + WIN_WSTATUS, 0, unused, error);
    if (error) begin
      $display("note: the credit window answers pslverr, receive space left at reset");
      return;
    end
    for (int i = 0; i < NUM_LINKS; i++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        window_command(WIN_CREDIT, OP_READ, 8 * i + c);
        reg_write(WIN_CREDIT + WIN_DATA0, link_rx_space[i]);
        window_command(WIN_CREDIT, OP_WRITE, 8 * i + c);
      end
    end
  endtask

  // Sticky errors other than those the test provokes, and those it must see
  logic [31:0] allowed_errors = 32'h0;
  logic [31:0] required_errors = 32'h0;

  task automatic check_error_status();
    logic [31:0] status;
    reg_read(REG_ERR_STATUS, status);
    if ((status & ~(allowed_errors | required_errors)) != 0)
      tb_error($sformatf(
               "ERR_STATUS reads %08x, of which %08x unexpected",
               status,
               status & ~(allowed_errors | required_errors)
               ));
    if ((status & required_errors) != required_errors)
      tb_error($sformatf("ERR_STATUS reads %08x, %08x missing", status, required_errors & ~status));
  endtask

  // Stations and frames
  function automatic mac_t station_mac(input int port, input int index);
    return 48'h0200_0000_0000 | (48'(port) << 8) | 48'(index);
  endfunction

  function automatic mac_t group_mac(input int group);
    return 48'h0100_5E00_0000 | 48'(group);
  endfunction

  function automatic tb_frame make_frame(input int port, input mac_t da, input int unsigned length,
                                         input logic [2:0] pcp);
    tb_frame frame;
    frame = new();
    frame.id = next_id++;
    frame.in_port = port;
    frame.data =
        build_frame(da, station_mac(port, rand_range(0, 3)), 1, pcp, 12'd1, length, frame.id);
    frame.tclass = model.class_of(port, frame.data);
    frame.express = model.express_classes[port][frame.tclass];
    return frame;
  endfunction

  // Copies offered to the egress ports, kept for the saturation measure
  bit      offer_watch = 0;
  tb_frame offer_frames    [$];
  copy_c   offer_copies    [$];

  // Predict, then hand the frame to the port's far end
  // Copies of a recovered stream may come from either uplink, so their order
  // is kept under one of them, given as order_port.
  function automatic drop_reason_e send(input tb_frame frame, input bit optional = 0,
                                        input int order_port = -1);
    copy_c        copies [$];
    drop_reason_e reason;
    if (frame.in_port < NUM_LINKS) begin
      frame.tclass  = model.class_of(frame.in_port, frame.data);
      frame.express = model.express_classes[frame.in_port][frame.tclass];
    end
    reason = model.predict(frame, copies);
    if (offer_watch)
      foreach (copies[i]) begin
        offer_frames.push_back(frame);
        offer_copies.push_back(copies[i]);
      end
    foreach (copies[i]) begin
      if (order_port >= 0) copies[i].in_port = order_port;
      copies[i].optional = optional || port_disturbed[frame.in_port] ||
          port_disturbed[copies[i].out_port] ||
          (uplink_lossy && frame.in_port >= UPLINK_PORT_BASE && frame.in_port < HOST_PORT);
      board.expect_copy(copies[i]);
    end
    if (trace_egress)
      $display(
          "%t ingress port %0d frame %0d len %0d copies %0d reason %s",
          $realtime,
          frame.in_port,
          frame.id,
          frame.data.size(),
          copies.size(),
          reason.name()
      );
    tx_queue[frame.in_port].push_back(frame);
    return reason;
  endfunction

  function automatic bit all_tx_idle();
    for (int p = 0; p < NUM_PORTS; p++) if (!tx_idle(p)) return 0;
    return 1;
  endfunction

  // Free lists, ports and the hub's credit toward stalled links
  task automatic show_hub_state();
    logic [31:0] cells;
    logic [31:0] descs;
    logic [31:0] ports;
    logic [31:0] counts;
    logic [31:0] grants;
    reg_read(REG_FREE_CELLS, cells);
    reg_read(REG_FREE_DESC, descs);
    reg_read(REG_PORT_UP, ports);
    $display("drain: FREE_CELLS %0d, FREE_DESC %0d, PORT_UP %03x", cells[13:0], descs[13:0],
             ports[10:0]);
    for (int i = 0; i < NUM_LINKS; i++) begin
      if (tx_idle(i)) continue;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        window_command(WIN_CREDIT, OP_READ, 8 * i + c);
        reg_read(WIN_CREDIT + WIN_DATA0 + 4, counts);
        reg_read(WIN_CREDIT + WIN_DATA0 + 8, grants);
        $display("drain: link %0d class %0d: G %0d, C %0d toward the endpoint, hub grant count %0d",
                 i, c, counts[15:0], counts[31:16], grants[15:0]);
      end
    end
  endtask

  task automatic drain(input int unsigned timeout_ns = 2_000_000);
    realtime start;
    start = $realtime;
    while (!all_tx_idle() || board.pending() != 0) begin
      if ($realtime - start > timeout_ns) begin
        tb_error($sformatf("drain: %0d copies pending after %0d ns", board.pending(), timeout_ns));
        board.show_pending();
        ->link_state_dump;
        #1;
        show_hub_state();
        for (int p = 0; p < NUM_PORTS; p++)
        if (!tx_idle(p))
          $display(
              "drain: port %0d still has %0d frames queued, %0d outstanding",
              p,
              tx_queue[p].size(),
              p < NUM_LINKS ? link_outstanding[p] : 0
          );
        break;
      end
      #200;
    end
  endtask

  // Every station sends one broadcast so the hub learns where it is
  task automatic learn_stations();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!active_ports[p]) continue;
      for (int k = 0; k < 4; k++) begin
        tb_frame frame;
        frame = new();
        frame.id = next_id++;
        frame.in_port = p;
        frame.data =
            build_frame(48'hFFFF_FFFF_FFFF, station_mac(p, k), 1, 3'd0, 12'd1, 64, frame.id);
        void'(send(frame));
      end
      drain();
    end
  endtask

  // Random traffic
  int unsigned num_groups = 0;

  function automatic int random_port(input int except = -1);
    int port;
    do port = rand_range(0, NUM_PORTS - 1); while (!active_ports[port] || port == except);
    return port;
  endfunction

  task automatic program_groups(input int count);
    for (int g = 0; g < count; g++) begin
      port_mask_t mask;
      int         members;
      mask = '0;
      members = rand_range(2, 4);
      if (members > $countones(active_ports)) members = $countones(active_ports);
      while ($countones(mask) < members) mask[random_port()] = 1'b1;
      fdb_insert(group_mac(g), 12'd1, mask, 1);
    end
    num_groups = count;
  endtask

  function automatic int unsigned line_rate_mbps(input int port);
    if (port < NUM_LINKS) return 2500;
    return 10000;
  endfunction

  task automatic port_traffic(input int port, input int unsigned frames,
                              input int unsigned load_mbps, input int unsigned min_length,
                              input int unsigned max_length, input int unsigned replicate_pct,
                              input logic [7:0] classes);
    for (int n = 0; n < frames && !traffic_stop; n++) begin
      tb_frame           frame;
      mac_t              da;
      int                target;
      int unsigned       length;
      logic        [2:0] pcp;
      length = rand_range(min_length, max_length);
      if (num_groups != 0 && rand_pct(replicate_pct)) begin
        da = group_mac(rand_range(0, num_groups - 1));
      end else begin
        target = random_port(port);
        da = station_mac(target, rand_range(0, 3));
      end
      do pcp = 3'(rand_range(0, 7)); while (!classes[pcp]);
      frame = make_frame(port, da, length, pcp);
      void'(send(frame));
      while (tx_queue[port].size() > 4 && !traffic_stop) #100;
      if (load_mbps != 0)
        #(real'((length + 24) * 8) * 1000.0 / real'(load_mbps) * real'(rand_range(
            50,
            150
        )) / 100.0);
    end
  endtask

  task automatic all_traffic(input int unsigned frames, input int unsigned load_mbps,
                             input int unsigned min_length, input int unsigned max_length,
                             input int unsigned replicate_pct, input logic [7:0] classes);
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int port = p;
      if (!active_ports[p]) continue;
      fork
        port_traffic(port, frames, load_mbps, min_length, max_length, replicate_pct, classes);
      join_none
    end
    wait fork;
  endtask

  // End of test: every cell and descriptor back on its free list
  task automatic check_free_lists();
    logic [31:0] cells;
    logic [31:0] descs;
    int          polls;
    #3000;
    polls = 0;
    do begin
      reg_read(REG_FREE_CELLS, cells);
      reg_read(REG_FREE_DESC, descs);
      polls++;
      if (cells[13:0] == NUM_CELLS && descs[13:0] == NUM_DESC) break;
      #1000;
    end while (polls < 20);
    if (cells[13:0] != NUM_CELLS)
      tb_error($sformatf("FREE_CELLS reads %0d at the end, expected %0d", cells[13:0], NUM_CELLS));
    if (descs[13:0] != NUM_DESC)
      tb_error($sformatf("FREE_DESC reads %0d at the end, expected %0d", descs[13:0], NUM_DESC));
  endtask

  // Reasons the model predicts exactly are compared, the others shown
  task automatic check_drop_counters();
    longint unsigned value;
    drop_reason_e    reason;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int r = 1; r < NUM_DROP_REASONS; r++) begin
        reason = drop_reason_e'(r);
        stat_read(stat_index(p, STAT_DROP_BASE + r), value);
        if (value != longint'(model.drops[p][r]) &&
            reason inside {DROP_NO_ROUTE, DROP_VLAN, DROP_CRC, DROP_FRAMING, DROP_RUNT, DROP_OVERSIZE})
          tb_error($sformatf(
                   "port %0d drop reason %s: counter %0d, model %0d",
                   p,
                   reason.name(),
                   value,
                   model.drops[p][r]
                   ));
        else if (value != 0 || model.drops[p][r] != 0)
          $display(
              "port %0d drop reason %s: counter %0d, model %0d",
              p,
              reason.name(),
              value,
              model.drops[p][r]
          );
      end
    end
  endtask

  // Uplink egress must decode in tshark with no malformed frame
  task automatic check_capture();
    int rc;
    int frames;
    frames = egress_total(UPLINK_PORT_BASE) + egress_total(UPLINK_PORT_BASE + 1);
    if (frames == 0) return;
    rc = $system(
        $sformatf("bash %s %s %0d", repo_path("dv/scripts/check_pcap.sh"), pcap_path, frames));
    if (rc != 0)
      tb_error($sformatf("capture %s of %0d uplink frames fails its tshark check", pcap_path, frames
               ));
  endtask

  // Frames and bytes sent, against what the far ends received
  bit check_tx_stats = 1;

  task automatic check_tx_counters();
    for (int p = 0; p < NUM_PORTS; p++) begin
      longint unsigned frames;
      longint unsigned bytes;
      stat_read(stat_index(p, STAT_TX_FRAMES), frames);
      stat_read(stat_index(p, STAT_TX_BYTES), bytes);
      if (frames != board.sent_frames[p] || bytes != board.sent_bytes[p])
        tb_error($sformatf(
                 "port %0d: sent %0d frames, %0d bytes by the counters, %0d and %0d seen",
                 p,
                 frames,
                 bytes,
                 board.sent_frames[p],
                 board.sent_bytes[p]
                 ));
    end
  endtask

  task automatic finish_test(input bit check_drops = 1);
    drain();
    board.final_check();
    check_free_lists();
    if (check_drops && drop_counts_exact) check_drop_counters();
    if (check_tx_stats) check_tx_counters();
    check_error_status();
    running = 0;
    pcap.close();
    check_capture();
    $display("frames: expected %0d, matched %0d, optional lost %0d; link replays %0d, naks %0d",
             board.expected_count, board.matched_count, board.optional_missed, sum(link_replays),
             sum(link_naks_sent));
    if (tb_errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s with %0d errors", test_name, tb_errors);
    $finish;
  endtask

  function automatic int egress_total(input int port);
    return egress_seen[port];
  endfunction

  function automatic int unsigned sum(input int unsigned values[NUM_LINKS]);
    int unsigned total;
    total = 0;
    foreach (values[i]) total += values[i];
    return total;
  endfunction

  `include "tb_hub_tests.svh"

  // Test selection
  initial begin
    int timeout_us;
    int start_shift_ps;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    if (!$value$plusargs("pcap=%s", pcap_path)) pcap_path = {test_name, "_uplinks.pcap"};
    if (!$value$plusargs("timeout_us=%d", timeout_us)) timeout_us = 3000;
    watchdog_cycles = longint'(real'(timeout_us) * 1000.0 / CORE_PERIOD_NS);
    rng_seed(seed);
    knobs_default();
    link_trace   = $test$plusargs("link_trace");
    trace_egress = $test$plusargs("trace_egress");
    if ($test$plusargs("epoch_literal")) link_epoch_fix = 0;

    // With +ignore_credit the endpoints send without the hub's grants, which
    // lets the data path run on a hub that does not grant credit yet
    if ($test$plusargs("ignore_credit"))
      for (int i = 0; i < NUM_LINKS; i++) link_obey_credit[i] = 0;
    if ($test$plusargs("no_links")) active_ports = port_mask_t'(7) << UPLINK_PORT_BASE;
    $display("test %s seed %0d", test_name, seed);

    // Port clocks sit up to 100 ppm either side of nominal
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_ppm[p] = int'(rand_range(0, 200)) - 100;
      port_phase[p] = rand_range(1, 6000);
      port_disturbed[p] = 0;
    end
    model = new();
    model.port_up = active_ports;
    board = new();
    pcap = new(pcap_path);
    running = 1;
    setup_test(test_name);

    // With +start_shift_ps the whole run starts later by a part of a clock,
    // which moves every stimulus against the free-running clocks
    if ($value$plusargs("start_shift_ps=%d", start_shift_ps) && start_shift_ps > 0)
      #(real'(start_shift_ps) * 0.001);
    power_on_reset();
    run_test(test_name);
    finish_test();
  end

  // Register accesses of the tests. This process comes after the test
  // selection, so that the simulator seeds that one as before.
  always begin
    wait (reg_busy);
    if (reg_request_write) begin
      u_apb.write(reg_request_addr, reg_request_data);
      model_settings_write(reg_request_addr, reg_request_data);
    end else begin
      u_apb.read(reg_request_addr, reg_response_data);
    end
    reg_busy = 0;
  end

endmodule
