// Four hubs and the tool controller in a ring through their uplinks
`timescale 1ns / 1ps

module tb_ring;
  import ptl_pkg::*;
  import ptl_tb_pkg::*;
  import ptl_tb_model_pkg::*;
  import ptl_tb_regs_pkg::*;

  localparam real CORE_PERIOD_NS = 3.125;
  localparam int NUM_HUBS = 4;
  localparam int NUM_SEGMENTS = NUM_HUBS + 1;
  localparam int TOOL_SLOT = NUM_HUBS * NUM_LINKS;
  localparam int TOOL = -1;
  localparam int STREAM_PCP = 6;
  localparam int BACKGROUND_PCP = 0;
  localparam int HISTORY = 16;
  localparam port_mask_t UPLINK_MASK = port_mask_t'(3) << UPLINK_PORT_BASE;
  localparam int STAT_STREAM_BASE = 'h1000;

  // Segment s joins the tool controller's port A to hub 0 (s = 0), hub s-1
  // to hub s, and hub 3 to the tool controller's port B (s = 4). Clockwise
  // runs from port A toward port B. Both directions of a segment share one
  // clock, so the cable needs no rate matching.
  logic                                     core_clk;
  logic                                     apb_clk;
  logic            [NUM_SEGMENTS-1:0]       segment_clk;
  int                                       segment_ppm  [NUM_SEGMENTS];
  int                                       segment_phase[NUM_SEGMENTS];
  int                                       link_ppm     [    NUM_HUBS] [  NUM_LINKS];
  int                                       link_phase   [    NUM_HUBS] [  NUM_LINKS];

  logic                                     core_rst_n;
  logic                                     apb_rst_n;
  logic                                     host_rst_n;
  logic            [   NUM_LINKS-1:0]       link_rst_n;
  logic            [ NUM_UPLINKS-1:0]       xgmii_rst_n;
  logic            [   NUM_LINKS-1:0]       pcs_up_of    [    NUM_HUBS];

  wire             [NUM_SEGMENTS-1:0][63:0] cw_txd;
  wire             [NUM_SEGMENTS-1:0][ 7:0] cw_txc;
  wire             [NUM_SEGMENTS-1:0][63:0] cw_rxd;
  wire             [NUM_SEGMENTS-1:0][ 7:0] cw_rxc;
  wire             [NUM_SEGMENTS-1:0][63:0] ccw_txd;
  wire             [NUM_SEGMENTS-1:0][ 7:0] ccw_txc;
  wire             [NUM_SEGMENTS-1:0][63:0] ccw_rxd;
  wire             [NUM_SEGMENTS-1:0][ 7:0] ccw_rxc;
  bit                                       cw_cut       [NUM_SEGMENTS];
  bit                                       ccw_cut      [NUM_SEGMENTS];
  int unsigned                              cw_error_ppm [NUM_SEGMENTS];
  int unsigned                              ccw_error_ppm[NUM_SEGMENTS];
  int unsigned                              cw_corrupted [NUM_SEGMENTS];
  int unsigned                              ccw_corrupted[NUM_SEGMENTS];
  longint unsigned                          cw_data_bits [NUM_SEGMENTS];
  longint unsigned                          ccw_data_bits[NUM_SEGMENTS];
  wire             [            15:0]       bfm_granted  [   TOOL_SLOT] [NUM_CLASSES];
  int unsigned                              host_frames  [    NUM_HUBS];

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

  for (genvar s = 0; s < NUM_SEGMENTS; s++) begin : g_segment
    ptl_tb_clock #(
        .PERIOD_FS(6_400_000)
    ) u_clock (
        .ppm     (segment_ppm[s]),
        .phase_ps(segment_phase[s]),
        .clk     (segment_clk[s])
    );

    ptl_tb_xgmii_channel #(
        .CHANNEL (2 * s),
        .CHANNELS(2 * NUM_SEGMENTS)
    ) u_cw (
        .clk      (segment_clk[s]),
        .cut      (cw_cut[s]),
        .error_ppm(cw_error_ppm[s]),
        .txd      (cw_txd[s]),
        .txc      (cw_txc[s]),
        .rxd      (cw_rxd[s]),
        .rxc      (cw_rxc[s])
    );

    ptl_tb_xgmii_channel #(
        .CHANNEL (2 * s + 1),
        .CHANNELS(2 * NUM_SEGMENTS)
    ) u_ccw (
        .clk      (segment_clk[s]),
        .cut      (ccw_cut[s]),
        .error_ppm(ccw_error_ppm[s]),
        .txd      (ccw_txd[s]),
        .txc      (ccw_txc[s]),
        .rxd      (ccw_rxd[s]),
        .rxc      (ccw_rxc[s])
    );

    always @* cw_corrupted[s] = u_cw.frames_corrupted;
    always @* ccw_corrupted[s] = u_ccw.frames_corrupted;
    always @* cw_data_bits[s] = u_cw.data_bits;
    always @* ccw_data_bits[s] = u_ccw.data_bits;
  end

  // Hubs
  for (genvar h = 0; h < NUM_HUBS; h++) begin : g_hub
    logic [       NUM_LINKS-1:0]       link_clk;
    wire  [       NUM_LINKS-1:0][15:0] link_rx_data;
    wire  [       NUM_LINKS-1:0][ 1:0] link_rx_k;
    logic [       NUM_LINKS-1:0][15:0] link_tx_data;
    logic [       NUM_LINKS-1:0][ 1:0] link_tx_k;
    logic [     NUM_UPLINKS-1:0][63:0] xgmii_txd;
    logic [     NUM_UPLINKS-1:0][ 7:0] xgmii_txc;
    logic [                63:0]       m_axis_tdata;
    logic [                 7:0]       m_axis_tkeep;
    logic                              m_axis_tlast;
    logic [HOST_TUSER_OUT_W-1:0]       m_axis_tuser;
    logic                              m_axis_tvalid;
    logic                              s_axis_tready;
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

    for (genvar i = 0; i < NUM_LINKS; i++) begin : g_link_clock
      ptl_tb_clock #(
          .PERIOD_FS(6_400_000)
      ) u_clock (
          .ppm     (link_ppm[h][i]),
          .phase_ps(link_phase[h][i]),
          .clk     (link_clk[i])
      );
    end

    // Links past +links stay down and idle
    for (genvar i = 0; i < NUM_LINKS; i++) begin : g_link
      ptl_tb_link_bfm #(
          .PORT(i),
          .SLOT(NUM_LINKS * h + i)
      ) u_bfm (
          .clk       (link_clk[i]),
          .peer_rst_n(link_rst_n[i] && core_rst_n),
          .pcs_up    (pcs_up_of[h][i]),
          .tx_data   (link_rx_data[i]),
          .tx_k      (link_rx_k[i]),
          .rx_data   (link_tx_data[i]),
          .rx_k      (link_tx_k[i])
      );

      for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_granted
        assign bfm_granted[NUM_LINKS*h+i][c] = u_bfm.rx_granted[c];
      end
    end

    // Uplink 0 faces clockwise toward segment h, uplink 1 segment h+1
    assign ccw_txd[h]  = xgmii_txd[0];
    assign ccw_txc[h]  = xgmii_txc[0];
    assign cw_txd[h+1] = xgmii_txd[1];
    assign cw_txc[h+1] = xgmii_txc[1];

    ptl_hub u_hub (
        .core_clk     (core_clk),
        .core_rst_n   (core_rst_n),
        .link_clk     (link_clk),
        .link_rst_n   (link_rst_n),
        .link_pcs_up  (pcs_up_of[h]),
        .link_rx_data (link_rx_data),
        .link_rx_k    (link_rx_k),
        .link_tx_data (link_tx_data),
        .link_tx_k    (link_tx_k),
        .xgmii_clk    ({segment_clk[h+1], segment_clk[h]}),
        .xgmii_rst_n  (xgmii_rst_n),
        .xgmii_rxd    ({ccw_rxd[h+1], cw_rxd[h]}),
        .xgmii_rxc    ({ccw_rxc[h+1], cw_rxc[h]}),
        .xgmii_txd    (xgmii_txd),
        .xgmii_txc    (xgmii_txc),
        .host_clk     (link_clk[0]),
        .host_rst_n   (host_rst_n),
        .s_axis_tdata (64'h0),
        .s_axis_tkeep (8'h0),
        .s_axis_tlast (1'b0),
        .s_axis_tuser ('0),
        .s_axis_tvalid(1'b0),
        .s_axis_tready(s_axis_tready),
        .m_axis_tdata (m_axis_tdata),
        .m_axis_tkeep (m_axis_tkeep),
        .m_axis_tlast (m_axis_tlast),
        .m_axis_tuser (m_axis_tuser),
        .m_axis_tvalid(m_axis_tvalid),
        .m_axis_tready(1'b1),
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

    // Only background frames go to a host port
    always @(posedge link_clk[0])
      if (m_axis_tvalid === 1'b1 && m_axis_tlast === 1'b1)
        host_frames[h]++;
  end

  // Tool controller ports, A on segment 0 and B on segment 4
  ptl_tb_xgmii_bfm #(
      .UPLINK(0),
      .SLOT  (TOOL_SLOT)
  ) u_tool_a (
      .clk       (segment_clk[0]),
      .peer_rst_n(xgmii_rst_n[0]),
      .txd       (cw_txd[0]),
      .txc       (cw_txc[0]),
      .rxd       (ccw_rxd[0]),
      .rxc       (ccw_rxc[0])
  );

  ptl_tb_xgmii_bfm #(
      .UPLINK(1),
      .SLOT  (TOOL_SLOT + 1)
  ) u_tool_b (
      .clk       (segment_clk[NUM_HUBS]),
      .peer_rst_n(xgmii_rst_n[1]),
      .txd       (ccw_txd[NUM_HUBS]),
      .txc       (ccw_txc[NUM_HUBS]),
      .rxd       (cw_rxd[NUM_HUBS]),
      .rxc       (cw_rxc[NUM_HUBS])
  );

  // Register access by hub
  task automatic hub_access(input int hub, input bit write, input logic [15:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata, output bit error);
    case (hub)
      0: g_hub[0].u_apb.access(write, addr, wdata, rdata, error);
      1: g_hub[1].u_apb.access(write, addr, wdata, rdata, error);
      2: g_hub[2].u_apb.access(write, addr, wdata, rdata, error);
      3: g_hub[3].u_apb.access(write, addr, wdata, rdata, error);
      default: $fatal(1, "no hub %0d", hub);
    endcase
  endtask

  task automatic reg_write(input int hub, input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit          error;
    hub_access(hub, 1, addr, data, unused, error);
    if (error) tb_error($sformatf("hub %0d: write of %04x answers pslverr", hub, addr));
  endtask

  task automatic reg_read(input int hub, input logic [15:0] addr, output logic [31:0] data);
    bit error;
    hub_access(hub, 0, addr, 0, data, error);
    if (error) tb_error($sformatf("hub %0d: read of %04x answers pslverr", hub, addr));
  endtask

  task automatic window_command(input int hub, input logic [15:0] base, input int op,
                                input int unsigned index);
    logic [31:0] status;
    int          polls;
    reg_write(hub, base + WIN_CMD, (32'(op) << 16) | 32'(index[15:0]));
    polls = 0;
    do begin
      reg_read(hub, base + WIN_WSTATUS, status);
      polls++;
      if (polls > 1000) $fatal(1, "hub %0d window %04x: busy after %0d polls", hub, base, polls);
    end while (status[0]);
    if (status[1])
      tb_error($sformatf(
               "hub %0d window %04x: operation %0d on %0d reports an error", hub, base, op, index));
  endtask

  task automatic fdb_insert(input int hub, input mac_t mac, input port_mask_t mask,
                            input int stream);
    logic [9:0] handle;
    handle = stream >= 0 ? 10'(stream) : 10'h0;
    reg_write(hub, WIN_FDB + WIN_DATA0, mac[31:0]);
    reg_write(hub, WIN_FDB + WIN_DATA0 + 4, {4'h0, 12'd1, mac[47:32]});
    reg_write(hub, WIN_FDB + WIN_DATA0 + 8, {
              1'b0, 1'b0, 1'b1, 1'b1, 1'b0, stream >= 0, handle, 5'h0, mask});
    window_command(hub, WIN_FDB, OP_INSERT, 0);
  endtask

  task automatic stream_write(input int hub, input int stream, input bit generation,
                              input bit recovery, input logic [15:0] first_seq);
    reg_write(hub, WIN_STREAM + WIN_DATA0, {
              16'd1000, 6'h0, 6'(HISTORY), 1'b0, 1'b1, recovery, generation});
    reg_write(hub, WIN_STREAM + WIN_DATA0 + 4, {16'h0, first_seq});
    reg_write(hub, WIN_STREAM + WIN_DATA0 + 8, 32'h0);
    reg_write(hub, WIN_STREAM + WIN_DATA0 + 12, 32'h0);
    window_command(hub, WIN_STREAM, OP_WRITE, stream);
  endtask

  task automatic stat_read(input int hub, input int index, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    reg_write(hub, REG_STAT_SEL, 32'(index));
    reg_read(hub, REG_STAT_LO, low);
    reg_read(hub, REG_STAT_HI, high);
    value = {high, low};
  endtask

  // Consecutive counters, read with the auto-increment of STAT_SEL
  task automatic stat_read_block(input int hub, input int index, input int count,
                                 output longint unsigned values[$]);
    logic [31:0] low;
    logic [31:0] high;
    values.delete();
    reg_write(hub, REG_STAT_SEL, 32'h8000_0000 | 32'(index));
    for (int n = 0; n < count; n++) begin
      reg_read(hub, REG_STAT_LO, low);
      reg_read(hub, REG_STAT_HI, high);
      values.push_back({high, low});
    end
  endtask

  // Ring streams
  class ring_stream;
    int                 index;
    int                 talker_hub;
    int                 talker_link;
    int                 listener_hub;
    int                 listener_link;
    mac_t               da;
    mac_t               sa;
    logic        [15:0] first_seq;
    int unsigned        ids           [$];
    bytes_t             sent          [$];
    int unsigned        delivered;
  endclass

  ring_stream         streams             [           $];
  int                 stream_of_id        [int unsigned];
  int                 position_of_id      [int unsigned];
  bit                 tool_seen           [longint unsigned];
  hub_model           tool_recovery;
  int unsigned        next_id = 1;
  int unsigned        frames_per_stream;
  int unsigned        period_ns;
  int unsigned        tool_duplicates = 0;
  int unsigned        tool_forwarded = 0;
  logic        [15:0] ring_ethertype;
  int                 active_links;
  bit                 errors_both_ways;

  // Background frames by id, with where they must arrive and the uplink of
  // the receiving hub they come in on (-1 for none)
  bit                 background_on;
  bit                 background_stop = 0;
  int                 background_node     [int unsigned];
  int                 background_port     [int unsigned];
  int                 background_uplink   [int unsigned];
  bytes_t             background_sent     [int unsigned];
  bit                 background_delivered[int unsigned];
  int unsigned        host_background     [    NUM_HUBS];
  int unsigned        ring_background_in  [NUM_HUBS + 1]     [2];
  int unsigned        tool_bad_fcs        [           2];

  function automatic string node_name(input int hub, input int link);
    if (hub == TOOL) return "tool controller";
    return $sformatf("hub %0d link %0d", hub, link);
  endfunction

  function automatic void add_stream(input int talker_hub, input int talker_link,
                                     input int listener_hub, input int listener_link);
    ring_stream stream;
    stream = new();
    stream.index = streams.size();
    stream.talker_hub = talker_hub;
    stream.talker_link = talker_link;
    stream.listener_hub = listener_hub;
    stream.listener_link = listener_link;
    stream.da = 48'h0200_00A0_0000 | 48'(stream.index);
    stream.sa = talker_hub == TOOL ? 48'h0200_00C0_0000 :
        48'h0200_00B0_0000 | (48'(talker_hub) << 8) | 48'(talker_link);
    // Half the streams start close to the end of the sequence space, so
    // their numbers wrap during the run
    stream.first_seq = rand_pct(50) ? 16'(rand_range(65536 - 20, 65535)) : 16'(rand32());
    stream.delivered = 0;
    streams.push_back(stream);
  endfunction

  // Each hub talks to the next one, to the one across the ring and to the
  // tool controller, and listens to the tool controller
  function automatic void plan_streams();
    for (int h = 0; h < NUM_HUBS; h++) begin
      add_stream(h, 0, (h + 1) % NUM_HUBS, 1);
      add_stream(h, 1, (h + 2) % NUM_HUBS, 2);
      add_stream(h, 2, TOOL, 0);
      add_stream(TOOL, 0, h, 3);
    end
    if (active_links < NUM_LINKS) return;
    for (int h = 0; h < NUM_HUBS; h++) begin
      add_stream(h, 4, (h + NUM_HUBS - 1) % NUM_HUBS, 5);
      add_stream(h, 6, TOOL, 0);
      add_stream(TOOL, 0, h, 7);
    end
  endfunction

  // Background, best effort
  function automatic mac_t background_mac(input int node, input int port);
    return 48'h0200_00D0_0000 | (48'(node == TOOL ? NUM_HUBS : node) << 8) | 48'(port);
  endfunction

  // Neighbour of a hub across one of its uplinks
  function automatic int neighbour(input int hub, input int uplink);
    if (uplink == 0) return hub == 0 ? TOOL : hub - 1;
    return hub == NUM_HUBS - 1 ? TOOL : hub + 1;
  endfunction

  task automatic send_background(input int node, input int port, input int dest_node,
                                 input int dest_port, input int dest_uplink);
    tb_frame     frame;
    mac_t        da;
    mac_t        sa;
    int unsigned length;
    frame = new();
    frame.id = next_id++;
    da = background_mac(dest_node, dest_port);
    sa = 48'h0200_00E0_0000 | (48'(node == TOOL ? NUM_HUBS : node) << 8) | 48'(port);
    length = rand_range(60, 600);
    frame.data = build_frame(da, sa, 1, 3'(BACKGROUND_PCP), 12'd1, length, frame.id);
    frame.tclass = BACKGROUND_PCP;
    frame.express = 0;
    background_node[frame.id] = dest_node;
    background_port[frame.id] = dest_port;
    background_uplink[frame.id] = dest_uplink;
    background_sent[frame.id] = frame.data;
    if (dest_port == HOST_PORT) host_background[dest_node]++;
    if (node == TOOL) begin
      tx_queue[TOOL_SLOT+port].push_back(frame);
    end else begin
      frame.in_port = port;
      tx_queue[NUM_LINKS*node+port].push_back(frame);
    end
  endtask

  // Each link sends in turn to the next link of its hub, to its host port
  // and to a link of each neighbour, and the tool controller to a link of
  // the hub on each side
  task automatic talk_background(input int node, input int port);
    for (int n = 0; !background_stop; n++) begin
      int other;
      #(real'(period_ns) * real'(rand_range(30, 70)) / 100.0);
      if (background_stop) break;
      if (node == TOOL) begin
        other = port == 0 ? 0 : NUM_HUBS - 1;
        send_background(node, port, other, rand_range(0, active_links - 1), port);
        continue;
      end
      case (n % 4)
        0: send_background(node, port, node, (port + 1) % active_links, -1);
        1: send_background(node, port, node, HOST_PORT, -1);
        default: begin
          int uplink;
          uplink = n % 4 == 2 ? 1 : 0;
          other  = neighbour(node, uplink);
          if (other == TOOL) send_background(node, port, TOOL, uplink, uplink);
          else send_background(node, port, other, port, 1 - uplink);
        end
      endcase
    end
  endtask

  function automatic bit deliver_background(input int hub, input int port, input tb_frame frame);
    int unsigned id;
    id = frame.id;
    if (!background_node.exists(id)) return 0;
    if (background_node[id] != hub || background_port[id] != port)
      tb_error($sformatf(
               "%s received background frame %0d for %s",
               node_name(
                   hub, port
               ),
               id,
               node_name(
                   background_node[id], background_port[id]
               )
               ));
    else if (background_delivered.exists(id))
      tb_error($sformatf("%s received background frame %0d twice", node_name(hub, port), id));
    else if (frame.data != background_sent[id])
      tb_error($sformatf(
               "background frame %0d differs at %s\n  expected %s\n  seen     %s",
               id,
               node_name(
                   hub, port
               ),
               hex_of(
                   background_sent[id], 96
               ),
               hex_of(
                   frame.data, 96
               )
               ));
    background_delivered[id] = 1;
    if (background_uplink[id] >= 0)
      ring_background_in[hub==TOOL?NUM_HUBS : hub][background_uplink[id]]++;
    return 1;
  endfunction

  // Delivery at a listener: each frame once, in order, unchanged
  function automatic void deliver(input int hub, input int link, input tb_frame frame);
    ring_stream stream;
    int         position;
    if (!frame.bad_fcs && deliver_background(hub, link, frame)) return;
    if (frame.bad_fcs || !stream_of_id.exists(frame.id)) begin
      tb_error(
          $sformatf(
          "%s received an unknown or damaged frame: %s", node_name(hub, link), hex_of(frame.data)));
      return;
    end
    stream   = streams[stream_of_id[frame.id]];
    position = position_of_id[frame.id];
    if (stream.listener_hub != hub || (hub != TOOL && stream.listener_link != link)) begin
      tb_error($sformatf(
               "%s received frame %0d of stream %0d, whose listener is %s",
               node_name(
                   hub, link
               ),
               frame.id,
               stream.index,
               node_name(
                   stream.listener_hub, stream.listener_link
               )
               ));
      return;
    end
    if (frame.data != stream.sent[position])
      tb_error($sformatf(
               "stream %0d frame %0d differs\n  expected %s\n  seen     %s",
               stream.index,
               frame.id,
               hex_of(
                   stream.sent[position], 96
               ),
               hex_of(
                   frame.data, 96
               )
               ));
    if (position < int'(stream.delivered))
      tb_error($sformatf(
               "stream %0d delivered frame %0d (number %0d) again or late, after %0d",
               stream.index,
               frame.id,
               position,
               stream.delivered - 1
               ));
    else if (position > int'(stream.delivered))
      tb_error($sformatf(
               "stream %0d lost frames %0d to %0d, delivered %0d next",
               stream.index,
               stream.delivered,
               position - 1,
               position
               ));
    if (position >= int'(stream.delivered)) stream.delivered = position + 1;
  endfunction

  // Talkers
  task automatic talk(input ring_stream stream);
    for (int n = 0; n < frames_per_stream; n++) begin
      tb_frame frame;
      #(real'(period_ns) * real'(rand_range(80, 120)) / 100.0);
      frame = new();
      frame.id = next_id++;
      frame.data = build_frame(stream.da, stream.sa, 1, 3'(STREAM_PCP), 12'd1, rand_range(60, 1000),
                               frame.id);
      frame.tclass = STREAM_PCP;
      frame.express = 1;
      stream_of_id[frame.id] = stream.index;
      position_of_id[frame.id] = stream.ids.size();
      stream.ids.push_back(frame.id);
      stream.sent.push_back(frame.data);
      if (stream.talker_hub == TOOL) begin
        tb_frame twin;
        frame.data = insert_rtag(frame.data, stream.first_seq + 16'(n));
        twin = frame.copy();
        tx_queue[TOOL_SLOT].push_back(frame);
        tx_queue[TOOL_SLOT+1].push_back(twin);
      end else begin
        frame.in_port = stream.talker_link;
        tx_queue[NUM_LINKS*stream.talker_hub+stream.talker_link].push_back(frame);
      end
    end
  endtask

  // Endpoint listeners
  task automatic listen_links();
    forever begin
      @(posedge core_clk);
      for (int slot = 0; slot < TOOL_SLOT; slot++)
      while (rx_queue[slot].size() != 0)
      deliver(slot / NUM_LINKS, slot % NUM_LINKS, rx_queue[slot].pop_front());
    end
  endtask

  // The tool controller keeps frames of its own streams, eliminating the
  // twins itself, and passes every other frame on to its other port.
  // Every frame on the ring must carry the number its talker gave it.
  task automatic listen_tool();
    forever begin
      @(posedge core_clk);
      for (int side = 0; side < 2; side++) begin
        while (rx_queue[TOOL_SLOT+side].size() != 0) begin
          tb_frame           frame;
          tb_frame           kept;
          logic       [15:0] seq;
          ring_stream        stream;
          int                position;
          frame = rx_queue[TOOL_SLOT+side].pop_front();
          kept  = frame.copy();
          if (frame.bad_fcs) begin
            tool_bad_fcs[side]++;
            if (!errors_both_ways)
              tb_error($sformatf(
                       "tool controller port %0d received a bad FCS: %s", side, hex_of(frame.data)
                       ));
            continue;
          end
          if (deliver_background(TOOL, side, frame)) continue;
          if (!strip_rtag(frame.data, seq)) begin
            tb_error($sformatf(
                     "tool controller port %0d received a frame without R-tag: %s",
                     side,
                     hex_of(
                         frame.data
                     )
                     ));
            continue;
          end
          if (!stream_of_id.exists(frame.id)) begin
            tb_error(
                $sformatf(
                "tool controller port %0d received an unknown frame: %s", side, hex_of(frame.data)
                ));
            continue;
          end
          stream   = streams[stream_of_id[frame.id]];
          position = position_of_id[frame.id];
          if (seq != stream.first_seq + 16'(position))
            tb_error($sformatf(
                     "stream %0d frame %0d carries sequence %0d, expected %0d",
                     stream.index,
                     frame.id,
                     seq,
                     stream.first_seq + 16'(position)
                     ));
          if (stream.listener_hub != TOOL) begin
            tool_forwarded++;
            tx_queue[TOOL_SLOT+1-side].push_back(kept);
            continue;
          end
          if (tool_seen.exists({32'(side), frame.id}))
            tb_error($sformatf("tool controller port %0d received frame %0d twice", side, frame.id
                     ));
          tool_seen[{32'(side), frame.id}] = 1;
          case (tool_recovery.recover(
              stream.index, seq
          ))
            DROP_NONE: deliver(TOOL, 0, frame);
            DROP_DUPLICATE: tool_duplicates++;
            default: ;
          endcase
        end
      end
    end
  endtask

  // Resets, configuration and start
  task automatic wait_init_done(input int hub);
    logic [31:0] status;
    bit          error;
    int          polls;
    polls = 0;
    do begin
      hub_access(hub, 0, REG_STATUS, 0, status, error);
      polls++;
      if (polls > 2000) $fatal(1, "hub %0d: init_done not set after %0d polls", hub, polls);
    end while (!status[STATUS_INIT_DONE]);
  endtask

  task automatic configure_hub(input int hub);
    wait_init_done(hub);
    reg_write(hub, REG_RTAG_CFG, 32'(ring_ethertype));
    for (int i = 0; i < active_links; i++)
      reg_write(hub, port_reg(i, PORT_CLASS_MODE), {16'h0, 8'(1 << STREAM_PCP), 8'hC0});

    // Talker hubs number a stream and send it both ways, listener hubs
    // eliminate, and every other hub passes it from one uplink to the other
    foreach (streams[g]) begin
      if (streams[g].talker_hub == hub) begin
        fdb_insert(hub, streams[g].da, UPLINK_MASK, g);
        stream_write(hub, g, 1, 0, streams[g].first_seq);
      end else if (streams[g].listener_hub == hub) begin
        fdb_insert(hub, streams[g].da, port_mask_t'(1) << streams[g].listener_link, g);
        stream_write(hub, g, 0, 1, 16'h0);
      end else begin
        fdb_insert(hub, streams[g].da, UPLINK_MASK, -1);
      end
    end

    if (!background_on) return;
    for (int i = 0; i < active_links; i++)
      fdb_insert(hub, background_mac(hub, i), port_mask_t'(1) << i, -1);
    fdb_insert(hub, background_mac(hub, HOST_PORT), port_mask_t'(1) << HOST_PORT, -1);
    for (int u = 0; u < NUM_UPLINKS; u++) begin
      port_mask_t mask;
      int         other;
      mask  = port_mask_t'(1) << (UPLINK_PORT_BASE + u);
      other = neighbour(hub, u);
      if (other == TOOL) fdb_insert(hub, background_mac(TOOL, u), mask, -1);
      else
        for (int i = 0; i < active_links; i++) fdb_insert(hub, background_mac(other, i), mask, -1);
    end
  endtask

  task automatic wait_ring_up(input int unsigned timeout_ns = 300_000);
    realtime        start;
    logic    [31:0] up_mask;
    up_mask = 32'(UPLINK_MASK) | ((32'(1) << active_links) - 1);
    start   = $realtime;
    forever begin
      bit all_up;
      all_up = 1;
      for (int slot = 0; slot < TOOL_SLOT; slot++)
      if (slot % NUM_LINKS < active_links && !link_up[slot]) all_up = 0;
      for (int h = 0; h < NUM_HUBS && all_up; h++) begin
        logic [31:0] ports;
        reg_read(h, REG_PORT_UP, ports);
        if ((ports & up_mask) != up_mask) all_up = 0;
      end
      if (all_up) break;
      if ($realtime - start > timeout_ns) $fatal(1, "ring not up after %0d ns", timeout_ns);
      #1000;
    end
  endtask

  task automatic power_on_reset();
    core_rst_n  = 1;
    apb_rst_n   = 1;
    host_rst_n  = 1;
    link_rst_n  = '1;
    xgmii_rst_n = '1;
    foreach (pcs_up_of[h]) pcs_up_of[h] = '0;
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
    core_rst_n = 1;
    for (int h = 0; h < NUM_HUBS; h++) begin
      automatic int hub = h;
      fork
        configure_hub(hub);
      join_none
    end
    wait fork;
    foreach (pcs_up_of[h]) pcs_up_of[h] = NUM_LINKS'((1 << active_links) - 1);
    wait_ring_up();
  endtask

  // The cut
  int cut_segment = -1;
  bit cut_clockwise;
  int cut_receiver;
  int cut_sender;

  // One direction into a hub stays cut from a random time on. The hub that
  // loses its signal sees a local fault, and its neighbour then a remote one.
  // +cut_segment and +cut_clockwise choose the cut, which may then also
  // fall on the direction into the tool controller
  task automatic cut_ring(input realtime at_ns);
    int choice;
    int forced_clockwise;
    if ($value$plusargs("cut_segment=%d", cut_segment)) begin
      if (!$value$plusargs("cut_clockwise=%d", forced_clockwise)) forced_clockwise = 1;
      cut_clockwise = forced_clockwise != 0;
    end else begin
      choice = rand_range(0, 2 * NUM_HUBS - 1);
      cut_clockwise = choice < NUM_HUBS;
      cut_segment = cut_clockwise ? choice : choice - NUM_HUBS + 1;
    end
    if (cut_segment < 0 || cut_segment >= NUM_SEGMENTS) $fatal(1, "no segment %0d", cut_segment);
    if (cut_clockwise) begin
      cut_receiver = cut_segment == NUM_HUBS ? TOOL : cut_segment;
      cut_sender   = cut_segment == 0 ? TOOL : cut_segment - 1;
    end else begin
      cut_receiver = cut_segment == 0 ? TOOL : cut_segment - 1;
      cut_sender   = cut_segment == NUM_HUBS ? TOOL : cut_segment;
    end

    // Ring bit errors stop well before the cut, so no frame can lose both
    // of its copies
    #(at_ns - 30_000);
    foreach (cw_error_ppm[s]) cw_error_ppm[s] = 0;
    foreach (ccw_error_ppm[s]) ccw_error_ppm[s] = 0;
    for (int s = 0; s < NUM_SEGMENTS; s++)
      $display(
          "%t ring bit errors stop: segment %0d data bits %0d and %0d, frames damaged %0d and %0d",
          $realtime,
          s,
          cw_data_bits[s],
          ccw_data_bits[s],
          cw_corrupted[s],
          ccw_corrupted[s]
      );
    #30_000;

    // The tool controller model takes a cut inside a frame for a fault of
    // its own, so a cut into it falls between two frames
    if (cut_receiver == TOOL) begin
      if (cut_clockwise)
        do begin
          @(posedge segment_clk[NUM_HUBS]);
          #0.1;
        end while (g_segment[NUM_HUBS].u_cw.in_frame);
      else
        do begin
          @(posedge segment_clk[0]);
          #0.1;
        end while (g_segment[0].u_ccw.in_frame);
    end
    $display("%t cut %s segment %0d, into %s", $realtime,
             cut_clockwise ? "clockwise" : "counter-clockwise", cut_segment,
             cut_receiver == TOOL ? "the tool controller" : $sformatf("hub %0d", cut_receiver));
    if (cut_clockwise) cw_cut[cut_segment] = 1;
    else ccw_cut[cut_segment] = 1;
  endtask

  function automatic int receiver_port();
    return cut_clockwise ? UPLINK_PORT_BASE : UPLINK_PORT_BASE + 1;
  endfunction

  function automatic int sender_port();
    return cut_clockwise ? UPLINK_PORT_BASE + 1 : UPLINK_PORT_BASE;
  endfunction

  function automatic int unsigned pending_frames();
    int unsigned count;
    count = 0;
    foreach (streams[g]) count += streams[g].ids.size() - streams[g].delivered;
    return count;
  endfunction

  task automatic drain(input int unsigned timeout_ns);
    realtime start;
    start = $realtime;
    while (pending_frames() != 0) begin
      if ($realtime - start > timeout_ns) begin
        tb_error($sformatf(
                 "drain: %0d frames undelivered after %0d ns", pending_frames(), timeout_ns));
        break;
      end
      #500;
    end
  endtask

  // Checks at the end
  task automatic check_free_lists(input int hub);
    logic [31:0] cells;
    logic [31:0] descs;
    int          polls;
    polls = 0;
    do begin
      reg_read(hub, REG_FREE_CELLS, cells);
      reg_read(hub, REG_FREE_DESC, descs);
      polls++;
      if (cells[13:0] == NUM_CELLS && descs[13:0] == NUM_DESC) break;
      #1000;
    end while (polls < 20);
    if (cells[13:0] != NUM_CELLS || descs[13:0] != NUM_DESC)
      tb_error($sformatf(
               "hub %0d: FREE_CELLS %0d, FREE_DESC %0d at the end, expected %0d and %0d",
               hub,
               cells[13:0],
               descs[13:0],
               NUM_CELLS,
               NUM_DESC
               ));
  endtask

  // The tool controller model sends no remote fault, so a hub that sends
  // into a cut toward it sees no fault
  function automatic bit cut_hub(input int hub);
    return hub == cut_receiver || (hub == cut_sender && cut_receiver != TOOL);
  endfunction

  // Port-down is the only error, raised by the hubs on either side of the
  // cut and captured first there
  task automatic check_errors(input int hub);
    logic [31:0] status;
    logic [31:0] first;
    logic [31:0] port_status;
    logic [31:0] up;
    int          port;
    reg_read(hub, REG_ERR_STATUS, status);
    reg_read(hub, REG_ERR_FIRST, first);
    if (!cut_hub(hub)) begin
      if (status != 0 || first[31])
        tb_error($sformatf(
                 "hub %0d: ERR_STATUS %08x, ERR_FIRST %08x away from the cut", hub, status, first));
      return;
    end
    port = hub == cut_receiver ? receiver_port() : sender_port();
    if (status != 32'(1 << ERR_PORT_DOWN))
      tb_error($sformatf(
               "hub %0d: ERR_STATUS %08x beside the cut, expected %08x",
               hub,
               status,
               32'(1 << ERR_PORT_DOWN)
               ));
    if (!first[31] || first[4:0] != 5'(ERR_PORT_DOWN) || first[11:8] != 4'(port))
      tb_error($sformatf("hub %0d: ERR_FIRST %08x, expected port-down of port %0d", hub, first, port
               ));
    reg_read(hub, REG_PORT_UP, up);
    if (up[port])
      tb_error($sformatf("hub %0d: PORT_UP %03x shows the faulted port %0d up", hub, up[10:0], port
               ));
    reg_read(hub, port_reg(port, PORT_STATUS), port_status);
    if (port_status[0] || !port_status[hub==cut_receiver?3 : 4])
      tb_error($sformatf(
               "hub %0d: PORT_STATUS %08x of port %0d shows no %s fault",
               hub,
               port_status,
               port,
               hub == cut_receiver ? "local" : "remote"
               ));
  endtask

  // Drops by reason: each one seen must come from an injected error
  longint unsigned ring_crc_drops = 0;

  // Frames damaged on their way into an uplink of a hub
  function automatic int unsigned uplink_corrupted(input int hub, input int uplink);
    return uplink == 0 ? cw_corrupted[hub] : ccw_corrupted[hub+1];
  endfunction

  task automatic check_drops(input int hub);
    for (int p = 0; p < NUM_PORTS; p++) begin
      longint unsigned values[$];
      stat_read_block(hub, stat_index(p, STAT_DROP_BASE + 1), NUM_DROP_REASONS - 1, values);
      for (int r = 1; r < NUM_DROP_REASONS; r++) begin
        longint unsigned value;
        drop_reason_e    reason;
        bit              allowed;
        reason = drop_reason_e'(r);
        value  = values[r-1];
        if (value == 0) continue;
        $display("hub %0d port %0d drop reason %s: %0d", hub, p, reason.name(), value);
        allowed = 0;
        if (reason == DROP_DUPLICATE && p >= UPLINK_PORT_BASE && p < HOST_PORT) allowed = 1;
        if (reason inside {DROP_PORT_DOWN, DROP_FRAMING} && cut_hub(
                hub
            ) && p == (hub == cut_receiver ? receiver_port() : sender_port()))
          allowed = 1;
        // Ring traffic that enters a hub beside the cut and finds the cut
        // uplink flushed has no port left once it is out of the lookup
        if (reason == DROP_NO_ROUTE && cut_hub(hub) && p >= UPLINK_PORT_BASE && p < HOST_PORT)
          allowed = 1;
        // So has background from a link toward the cut uplink
        if (reason == DROP_NO_ROUTE && cut_hub(hub) && background_on && p < active_links)
          allowed = 1;
        if (reason == DROP_CRC && p >= UPLINK_PORT_BASE && p < HOST_PORT) begin
          allowed = 1;
          ring_crc_drops += value;
          if (value != uplink_corrupted(hub, p - UPLINK_PORT_BASE))
            tb_error($sformatf(
                     "hub %0d: %0d FCS drops on uplink %0d, %0d frames corrupted",
                     hub,
                     value,
                     p - UPLINK_PORT_BASE,
                     uplink_corrupted(
                         hub, p - UPLINK_PORT_BASE
                     )
                     ));
        end
        if (!allowed)
          tb_error($sformatf(
                   "hub %0d port %0d: %0d drops of reason %s", hub, p, value, reason.name()));
      end
      if (p >= UPLINK_PORT_BASE && p < HOST_PORT) begin
        longint unsigned bad;
        stat_read(hub, stat_index(p, STAT_BAD_CRC), bad);
        if (bad != uplink_corrupted(hub, p - UPLINK_PORT_BASE))
          tb_error($sformatf(
                   "hub %0d: %0d bad FCS counted on uplink %0d, %0d frames corrupted",
                   hub,
                   bad,
                   p - UPLINK_PORT_BASE,
                   uplink_corrupted(
                       hub, p - UPLINK_PORT_BASE
                   )
                   ));
      end
    end
  endtask

  // Stream counters of every listener hub
  task automatic check_stream_counters(input int hub);
    foreach (streams[g]) begin
      longint unsigned passed;
      longint unsigned duplicates;
      longint unsigned rogue;
      longint unsigned out_of_order;
      longint unsigned matched;
      longint unsigned values       [$];
      int unsigned     sent;
      if (streams[g].talker_hub != hub && streams[g].listener_hub != hub) continue;
      sent = streams[g].ids.size();
      stat_read_block(hub, STAT_STREAM_BASE + 16 * g, 10, values);
      matched = values[0];
      passed = values[1];
      duplicates = values[7];
      rogue = values[8];
      out_of_order = values[9];
      if (streams[g].talker_hub == hub && (matched != sent || passed != sent))
        tb_error($sformatf(
                 "hub %0d talker of stream %0d: matched %0d, passed %0d, sent %0d",
                 hub,
                 g,
                 matched,
                 passed,
                 sent
                 ));
      if (streams[g].listener_hub != hub) continue;
      if (passed != sent || rogue != 0 || out_of_order != 0 || duplicates == 0 || duplicates > sent)
        tb_error($sformatf(
                 "hub %0d listener of stream %0d: passed %0d, duplicates %0d, rogue %0d, out of order %0d, sent %0d",
                 hub,
                 g,
                 passed,
                 duplicates,
                 rogue,
                 out_of_order,
                 sent
                 ));
    end
  endtask

  // Lost credit returns are repaired by the periodic sync, so once traffic
  // stops the hub's granted count equals the endpoint's
  task automatic check_credit(input int hub);
    for (int i = 0; i < active_links; i++) begin
      logic [31:0] counts;
      window_command(hub, WIN_CREDIT, OP_READ, 8 * i + STREAM_PCP);
      reg_read(hub, WIN_CREDIT + WIN_DATA0 + 4, counts);
      if (counts[15:0] != bfm_granted[NUM_LINKS*hub+i][STREAM_PCP])
        tb_error($sformatf(
                 "hub %0d link %0d: granted count %0d, endpoint granted %0d",
                 hub,
                 i,
                 counts[15:0],
                 bfm_granted[NUM_LINKS*hub+i][STREAM_PCP]
                 ));
    end
  endtask

  task automatic check_hub(input int hub);
    if (host_frames[hub] != host_background[hub])
      tb_error($sformatf(
               "hub %0d sent %0d frames to its host port, %0d background frames went there",
               hub,
               host_frames[hub],
               host_background[hub]
               ));
    check_free_lists(hub);
    check_errors(hub);
    check_drops(hub);
    check_stream_counters(hub);
    check_credit(hub);
  endtask

  // Background inside a hub arrives in full, and background across every
  // uplink arrives in part at least, since the cut and ring errors lose some
  task automatic check_background();
    int unsigned local_lost;
    int unsigned ring_sent;
    int unsigned ring_delivered;
    local_lost = 0;
    ring_sent = 0;
    ring_delivered = 0;
    foreach (background_node[id]) begin
      if (background_port[id] == HOST_PORT) continue;
      if (background_uplink[id] < 0) begin
        if (!background_delivered.exists(id)) local_lost++;
      end else begin
        ring_sent++;
        if (background_delivered.exists(id)) ring_delivered++;
      end
    end
    $display(
        "background: %0d frames, %0d of %0d across the ring delivered, host ports %0d %0d %0d %0d",
        background_node.size(), ring_delivered, ring_sent, host_frames[0], host_frames[1],
        host_frames[2], host_frames[3]);
    if (local_lost != 0) tb_error($sformatf("%0d background frames inside a hub lost", local_lost));
    for (int n = 0; n <= NUM_HUBS; n++)
      for (int u = 0; u < NUM_UPLINKS; u++)
        if (ring_background_in[n][u] == 0)
          tb_error($sformatf(
                   "no background arrived at %s through its uplink %0d",
                   n == NUM_HUBS ? "the tool controller" : $sformatf(
                       "hub %0d", n
                   ),
                   u
                   ));
  endtask

  // The tool controller drops what ring errors damaged on its way in
  task automatic check_tool_errors();
    int unsigned corrupted[2];
    corrupted[0] = ccw_corrupted[0];
    corrupted[1] = cw_corrupted[NUM_HUBS];
    for (int side = 0; side < 2; side++) begin
      if (tool_bad_fcs[side] != corrupted[side])
        tb_error($sformatf(
                 "tool controller port %0d: %0d bad FCS received, %0d frames corrupted",
                 side,
                 tool_bad_fcs[side],
                 corrupted[side]
                 ));
    end
  endtask

  // Link errors both ways, counted by the hubs
  task automatic check_link_errors();
    longint unsigned rx_errors;
    longint unsigned tx_errors;
    rx_errors = 0;
    tx_errors = 0;
    for (int h = 0; h < NUM_HUBS; h++) begin
      for (int i = 0; i < active_links; i++) begin
        longint unsigned value;
        stat_read(h, stat_index(i, STAT_BAD_CRC), value);
        rx_errors += value;
        stat_read(h, stat_index(i, STAT_LINK_FRAMING), value);
        rx_errors += value;
        stat_read(h, stat_index(i, STAT_BLOCKS_DROPPED), value);
        rx_errors += value;
        stat_read(h, stat_index(i, STAT_NAKS_RECEIVED), value);
        tx_errors += value;
        stat_read(h, stat_index(i, STAT_TIMER_REPLAYS), value);
        tx_errors += value;
      end
    end
    $display(
        "link errors: %0d words damaged toward the hubs, %0d counted there; %0d bad link frames at the endpoints, %0d naks and timer replays counted; %0d credit returns lost",
        sum(link_tx_flips), rx_errors, sum(link_rx_bad_frames), tx_errors, sum(link_credits_dropped
        ));
    if (sum(link_tx_flips) == 0 || sum(link_rx_bad_frames) == 0 || sum(link_credits_dropped) == 0)
      tb_error("a link error kind was never injected, so the run is too short to check it");
    if (rx_errors == 0 || rx_errors > sum(link_tx_flips))
      tb_error("hub receive error counters do not match the damaged words");
    if (tx_errors == 0) tb_error("no nak or timer replay counted for damaged link frames");
  endtask

  function automatic int unsigned sum(input int unsigned values[NUM_LINKS]);
    int unsigned total;
    total = 0;
    foreach (values[i]) total += values[i];
    return total;
  endfunction

  // Watchdog
  longint core_cycles = 0;
  longint watchdog_cycles;

  always @(posedge core_clk) begin
    core_cycles++;
    if (core_cycles > watchdog_cycles)
      $fatal(
          1, "watchdog: %0d frames undelivered after %0d core cycles", pending_frames(), core_cycles
      );
  end

  initial begin
    int unsigned seed;
    int          timeout_us;
    int unsigned error_ppm;
    realtime     start;
    realtime     traffic_ns;
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    if (!$value$plusargs("frames=%d", frames_per_stream)) frames_per_stream = 8;
    if (!$value$plusargs("period_ns=%d", period_ns)) period_ns = 20_000;
    if (!$value$plusargs("ring_error_ppm=%d", error_ppm)) error_ppm = 10;
    if (!$value$plusargs("timeout_us=%d", timeout_us)) timeout_us = 4000;
    if (!$value$plusargs("links=%d", active_links)) active_links = 4;
    if (active_links < 4 || active_links > NUM_LINKS) $fatal(1, "+links=%0d", active_links);
    background_on = $test$plusargs("background");
    errors_both_ways = $test$plusargs("errors_both_ways");
    watchdog_cycles = longint'(real'(timeout_us) * 1000.0 / CORE_PERIOD_NS);
    rng_seed(seed);
    knobs_default();
    link_trace = $test$plusargs("link_trace");
    $display("test ring_recovery seed %0d, %0d links a hub%s%s", seed, active_links,
             background_on ? ", background" : "",
             errors_both_ways ? ", ring errors both ways" : "");

    // Clocks up to 100 ppm either side of nominal
    for (int s = 0; s < NUM_SEGMENTS; s++) begin
      segment_ppm[s] = int'(rand_range(0, 200)) - 100;
      segment_phase[s] = rand_range(1, 6000);
      cw_cut[s] = 0;
      ccw_cut[s] = 0;
      cw_error_ppm[s] = errors_both_ways || s < NUM_HUBS ? error_ppm : 0;
      ccw_error_ppm[s] = errors_both_ways ? error_ppm : 0;
    end
    for (int h = 0; h < NUM_HUBS; h++) begin
      host_frames[h] = 0;
      host_background[h] = 0;
      for (int i = 0; i < NUM_LINKS; i++) begin
        link_ppm[h][i]   = int'(rand_range(0, 200)) - 100;
        link_phase[h][i] = rand_range(1, 6000);
      end
    end

    // Endpoints grant the receive space the hub holds after reset, and their
    // links run at a bit error rate of 1e-5 both ways with 5% of credit
    // returns lost
    for (int i = 0; i < NUM_LINKS; i++) begin
      link_rx_space[i] = 32;
      link_ber_ppm[i] = 10;
      link_rx_ber_ppm[i] = 10;
      link_drop_credit_pct[i] = 5;
    end

    ring_ethertype = 16'hF1C0 | 16'(rand_range(2, 15));
    rtag_ethertype = ring_ethertype;
    tool_recovery  = new();
    plan_streams();
    foreach (streams[g])
    if (streams[g].listener_hub == TOOL) tool_recovery.set_stream(g, 0, 1, 1, HISTORY);

    power_on_reset();
    $display("%t ring up, R-tag EtherType %04x", $realtime, ring_ethertype);
    fork
      listen_links();
      listen_tool();
    join_none

    if (background_on) begin
      for (int h = 0; h < NUM_HUBS; h++)
      for (int i = 0; i < active_links; i++) begin
        automatic int hub = h;
        automatic int link = i;
        fork
          talk_background(hub, link);
        join_none
      end
      for (int side = 0; side < 2; side++) begin
        automatic int tool_side = side;
        fork
          talk_background(TOOL, tool_side);
        join_none
      end
    end

    // Traffic, with one direction of one segment cut half way
    start = $realtime;
    traffic_ns = real'(frames_per_stream) * real'(period_ns);
    fork
      cut_ring(traffic_ns * real'(rand_range(40, 60)) / 100.0);
      begin
        foreach (streams[g]) begin
          automatic ring_stream stream = streams[g];
          fork
            talk(stream);
          join_none
        end
        wait fork;
      end
    join
    background_stop = 1;
    drain(200_000);
    #(20_000);

    // Checks
    foreach (streams[g])
    if (streams[g].delivered != streams[g].ids.size())
      tb_error($sformatf(
               "stream %0d from %s to %s: %0d of %0d frames delivered",
               g,
               node_name(
                   streams[g].talker_hub, streams[g].talker_link
               ),
               node_name(
                   streams[g].listener_hub, streams[g].listener_link
               ),
               streams[g].delivered,
               streams[g].ids.size()
               ));
    fork
      check_hub(0);
      check_hub(1);
      check_hub(2);
      check_hub(3);
    join
    check_link_errors();
    check_tool_errors();
    if (background_on) check_background();
    if (ring_crc_drops == 0) tb_error("no ring frame was corrupted before the cut");
    $display(
        "ring: %0d frames in %0d streams, %0d passed on by the tool controller, %0d twins eliminated there, %0d ring frames corrupted",
        next_id - 1, streams.size(), tool_forwarded, tool_duplicates, ring_crc_drops);
    $display("simulated %0.1f us", $realtime / 1000.0);
    if (tb_errors == 0) $display("PASS ring_recovery");
    else $display("FAIL ring_recovery with %0d errors", tb_errors);
    $finish;
  end

endmodule
