// Settings and framing at the port crossings

// Global settings as each link and uplink sees them. They must change only
// at a port clock on which the crossing loads the port's settings, and never
// at the first port clock after the core register changed, because the
// handshake takes two port clocks to bring a new copy across.
localparam int SETTINGS_PORTS = NUM_LINKS + NUM_UPLINKS;

bit                             settings_watch = 0;
logic      [SETTINGS_PORTS-1:0] settings_written;
global_cfg_t                    settings_core_value;
int unsigned                    settings_loads [SETTINGS_PORTS];
global_cfg_t                    settings_port_value [SETTINGS_PORTS];

always @(u_hub.regs_global_cfg) begin
  settings_core_value = u_hub.regs_global_cfg;
  settings_written    = '1;
end

for (genvar p = 0; p < SETTINGS_PORTS; p++) begin : g_settings_watch
  logic        port_clock;
  global_cfg_t port_value;
  logic        port_seen;
  global_cfg_t value_before;
  logic        seen_before;

  if (p < NUM_LINKS) begin : g_port
    assign port_clock = link_clk[p];
    assign port_value = u_hub.g_link[p].u_link.global_cfg;
    assign port_seen  = u_hub.g_link[p].u_xing.cfg_port_seen;
  end else begin : g_port
    assign port_clock = xgmii_clk[p-NUM_LINKS];
    assign port_value = u_hub.g_uplink[p-NUM_LINKS].u_mac.global_cfg;
    assign port_seen  = u_hub.g_uplink[p-NUM_LINKS].u_xing.cfg_port_seen;
  end

  always @(negedge port_clock) begin
    if (settings_watch) begin
      if (port_value !== value_before) begin
        settings_loads[p]++;
        if (port_seen === seen_before)
          tb_error($sformatf("port %0d: global settings changed outside a handshake load", p));
      end
      if (settings_written[p] && port_value === settings_core_value &&
          value_before !== settings_core_value)
        tb_error($sformatf("port %0d: global settings followed the core register at once", p));
    end
    settings_written[p] = 1'b0;
    settings_port_value[p] = port_value;
    value_before = port_value;
    seen_before  = port_seen;
  end
end

task automatic settings_check_ports(input string what);
  for (int p = 0; p < SETTINGS_PORTS; p++) begin
    if (settings_port_value[p] !== u_hub.regs_global_cfg)
      tb_error($sformatf("%s: port %0d holds global settings %h, core %h", what, p,
                         settings_port_value[p], u_hub.regs_global_cfg));
  end
endtask

// Writes of MAX_FRAME, REPLAY_CFG and RTAG_CFG under traffic, each at every
// link and uplink within 1 us
task automatic test_settings_crossing();
  learn_stations();
  settings_watch = 1;
  fork
    all_traffic(test_frames, 800, 60, 1518, 0, 8'h3F);
    for (int round = 0; round < 8; round++) begin
      bit odd;
      odd = round % 2 == 1;
      #(rand_range(1_000, 4_000));
      reg_write(REG_REPLAY_CFG, odd ? 32'h0008_1770 : 32'h0007_1770);
      #(rand_range(200, 1_000));
      reg_write(REG_MAX_FRAME, odd ? 32'h0000_05F2 : 32'h0000_05F6);
      #(rand_range(200, 1_000));
      reg_write(REG_RTAG_CFG, odd ? 32'h0000_F1C1 : 32'h0000_F1C3);
      #1_000;
      settings_check_ports($sformatf("round %0d", round));
    end
  join
  drain();
  settings_watch = 0;
  for (int p = 0; p < SETTINGS_PORTS; p++)
    if (settings_loads[p] < 24)
      tb_error($sformatf("port %0d: %0d changes of its global settings, 24 written", p,
                         settings_loads[p]));
endtask

// Uplink frames with the start character outside lanes 0 and 4, each
// counted as a framing error, then a good frame
function automatic void settings_push_stray(input int uplink, input int first_lane,
                                            input int lanes, input bytes_t data);
  bytes_t line_bytes;
  line_bytes = append_fcs(data);
  case (uplink)
    0: begin
      for (int i = 0; i < first_lane; i++) g_xgmii[0].u_bfm.push(8'h07, 1);
      for (int i = 0; i < lanes; i++) g_xgmii[0].u_bfm.push(8'hFB, 1);
      for (int i = 0; i < 6; i++) g_xgmii[0].u_bfm.push(8'h55, 0);
      g_xgmii[0].u_bfm.push(8'hD5, 0);
      foreach (line_bytes[i]) g_xgmii[0].u_bfm.push(line_bytes[i], 0);
      g_xgmii[0].u_bfm.push(8'hFD, 1);
      g_xgmii[0].u_bfm.push_gap(11);
    end
    default: begin
      for (int i = 0; i < first_lane; i++) g_xgmii[1].u_bfm.push(8'h07, 1);
      for (int i = 0; i < lanes; i++) g_xgmii[1].u_bfm.push(8'hFB, 1);
      for (int i = 0; i < 6; i++) g_xgmii[1].u_bfm.push(8'h55, 0);
      g_xgmii[1].u_bfm.push(8'hD5, 0);
      foreach (line_bytes[i]) g_xgmii[1].u_bfm.push(line_bytes[i], 0);
      g_xgmii[1].u_bfm.push(8'hFD, 1);
      g_xgmii[1].u_bfm.push_gap(11);
    end
  endcase
endfunction

function automatic bit settings_uplink_idle(input int uplink);
  if (tx_queue[UPLINK_PORT_BASE+uplink].size() != 0) return 0;
  return uplink == 0 ? g_xgmii[0].u_bfm.lane_byte.size() == 0 :
      g_xgmii[1].u_bfm.lane_byte.size() == 0;
endfunction

task automatic test_uplink_start_lanes();
  localparam int CASES = 3;
  localparam int FIRST[CASES] = '{2, 5, 1};
  localparam int LANES[CASES] = '{1, 1, 3};
  longint unsigned framing[NUM_UPLINKS];
  longint unsigned value;
  learn_stations();
  for (int j = 0; j < NUM_UPLINKS; j++) begin
    int port;
    port = UPLINK_PORT_BASE + j;
    stat_read(stat_index(port, STAT_DROP_BASE + DROP_FRAMING), framing[j]);
    for (int k = 0; k < CASES; k++) begin
      tb_frame frame;
      frame = make_frame(port, station_mac(random_port(port), 0), rand_range(60, 300), 3'd0);
      while (!settings_uplink_idle(j)) @(posedge xgmii_clk[j]);
      settings_push_stray(j, FIRST[k], LANES[k], frame.data);
      model.drops[port][DROP_FRAMING]++;
    end
    while (!settings_uplink_idle(j)) @(posedge xgmii_clk[j]);
    void'(send(make_frame(port, station_mac(random_port(port), 0), rand_range(60, 300), 3'd0)));
  end
  drain();
  for (int j = 0; j < NUM_UPLINKS; j++) begin
    int port;
    port = UPLINK_PORT_BASE + j;
    stat_read(stat_index(port, STAT_DROP_BASE + DROP_FRAMING), value);
    if (value != framing[j] + CASES)
      tb_error($sformatf("uplink %0d: %0d framing drops counted, %0d sent", j,
                         value - framing[j], CASES));
  end
endtask

// Figures of the specification checked at the ports and registers
localparam int SPEC_INIT_CYCLES = 16_500;
localparam int SPEC_IDLE_NS = 2_000;
localparam int SPEC_MASKS = 4;
localparam int SPEC_COPY_FRAMES = 3;
localparam int SPEC_CONFIG_INDEX = 4;

task automatic spec_expect_free_cells(input string what);
  logic [31:0] cells;
  #(SPEC_IDLE_NS + rand_range(0, 500));
  reg_read(REG_FREE_CELLS, cells);
  $display("spec: %s, FREE_CELLS %0d", what, cells[13:0]);
  if (cells[13:0] != NUM_CELLS)
    tb_error($sformatf("spec: %s, FREE_CELLS reads %0d 2 us after the last traffic, expected %0d",
                       what, cells[13:0], NUM_CELLS));
endtask

task automatic spec_expect_capture(input bit valid, input int port, input int kind,
                                   input int index, input string what);
  logic [31:0] first;
  logic [31:0] first_index;
  reg_read(REG_ERR_FIRST, first);
  reg_read(REG_ERR_FIRST_INDEX, first_index);
  if (first[31] != valid || first[11:8] != 4'(port) || first[4:0] != 5'(kind) ||
      first_index[15:0] != 16'(index))
    tb_error($sformatf(
             "spec: %s, ERR_FIRST valid %0d port %0d kind %0d index %0d, expected valid %0d port %0d kind %0d index %0d",
             what,
             first[31],
             first[11:8],
             first[4:0],
             first_index[15:0],
             valid,
             port,
             kind,
             index
             ));
endtask

task automatic spec_wait_capture(input string what);
  logic [31:0] first;
  realtime     start;
  start = $realtime;
  do begin
    reg_read(REG_ERR_FIRST, first);
    if (first[31]) return;
    #200;
  end while ($realtime - start < 5_000);
  tb_error($sformatf("spec: %s, ERR_FIRST.valid still clear after 5 us, expected a capture",
                     what));
endtask

// A hold class at fan-out 0 on one link raises ERR_CONFIG with index bit 2
task automatic spec_raise_config(input int link);
  int tclass;
  tclass = rand_range(0, NUM_CLASSES - 1);
  reg_write(port_reg(link, PORT_FANOUT), 32'h2222_2222 & ~(32'hF << (4 * tclass)));
  reg_write(port_reg(link, PORT_CLASS_MODE), 32'(1) << (8 + tclass));
  spec_wait_capture("hold class at fan-out 0");
  reg_write(port_reg(link, PORT_CLASS_MODE), 32'h0);
  reg_write(port_reg(link, PORT_FANOUT), 32'h2222_2222);
endtask

// Every PORT_STATUS read of an uplink gives link state 2 with bit 0 set and
// 0 without it, and the host port gives link state 0 either way
task automatic spec_check_port_status(input int port, input string what, output int down_reads,
                                      output int up_reads);
  logic [31:0] status;
  int          expected;
  reg_read(port_reg(port, PORT_STATUS), status);
  expected = port < HOST_PORT && status[0] ? 2 : 0;
  if (status[2:1] != 2'(expected))
    tb_error($sformatf("spec: %s, port %0d PORT_STATUS %08x, link state %0d with up %0d, expected %0d",
                       what, port, status, status[2:1], status[0], expected));
  if (status[0]) up_reads++;
  else down_reads++;
endtask

task automatic spec_port_outage(input int port, input bit cut, input string what);
  int      down_reads;
  int      up_reads;
  int      down_ns;
  realtime start;
  down_ns    = rand_range(2_000, 4_000);
  down_reads = 0;
  up_reads   = 0;
  port_disturbed[port] = 1;
  board.make_port_optional(port);

  // Take the port down
  if (port == HOST_PORT) host_rst_n = 0;
  else if (cut) xgmii_cut[port-UPLINK_PORT_BASE] = 1;
  else xgmii_rst_n[port-UPLINK_PORT_BASE] = 0;
  start = $realtime;
  while ($realtime - start < down_ns) begin
    spec_check_port_status(port, {what, ", down"}, down_reads, up_reads);
    #(rand_range(100, 300));
  end
  if (down_reads == 0)
    tb_error($sformatf("spec: %s, port %0d never read down, expected bit 0 clear", what, port));

  // Bring it back
  if (port == HOST_PORT) host_rst_n = 1;
  else if (cut) xgmii_cut[port-UPLINK_PORT_BASE] = 0;
  else xgmii_rst_n[port-UPLINK_PORT_BASE] = 1;
  up_reads = 0;
  start = $realtime;
  while ($realtime - start < 10_000 && up_reads < 4) begin
    spec_check_port_status(port, {what, ", coming up"}, down_reads, up_reads);
    #(rand_range(100, 300));
  end
  if (up_reads == 0)
    tb_error($sformatf("spec: %s, port %0d not up 10 us after the outage, expected bit 0 set",
                       what, port));
  wait_ports_up();
  #3000;
  port_disturbed[port] = 0;
endtask

// Copies of frames to one FDB entry, per egress port
task automatic spec_check_copies(input int port, input mac_t mac, input port_mask_t mask,
                                 input bit multicast);
  int unsigned earlier  [NUM_PORTS];
  port_mask_t  expected;
  foreach (earlier[p]) earlier[p] = egress_seen[p];
  fdb_insert(mac, 12'd1, mask, multicast);
  for (int n = 0; n < SPEC_COPY_FRAMES; n++)
    void'(send(make_frame(port, mac, rand_range(60, 1518), 3'(rand_range(0, 5)))));
  drain();
  #1000;

  expected = mask & active_ports & ~(port_mask_t'(1) << port);
  for (int p = 0; p < NUM_PORTS; p++) begin
    int unsigned copies;
    copies = expected[p] ? SPEC_COPY_FRAMES : 0;
    if (egress_seen[p] - earlier[p] != copies)
      tb_error($sformatf(
               "spec: FDB entry %012x mask %03x multicast %0d, port %0d received %0d copies, expected %0d",
               mac,
               mask,
               multicast,
               p,
               egress_seen[p] - earlier[p],
               copies
               ));
  end
endtask

task automatic spec_forward_round(input int port, input int round);
  port_mask_t masks[SPEC_MASKS];
  port_mask_t others;
  others   = active_ports & ~(port_mask_t'(1) << port);
  masks[0] = port_mask_t'(1) << random_port(port);
  masks[1] = (port_mask_t'(1) << port) | (port_mask_t'(1) << random_port(port));
  for (int k = 2; k < SPEC_MASKS; k++)
    do masks[k] = port_mask_t'(rand32()) & active_ports; while ($countones(masks[k] & others) < 2);

  // Unicast and group keys, each with and without the flag
  for (int k = 0; k < SPEC_MASKS; k++) begin
    for (int key = 0; key < 4; key++) begin
      int   number;
      mac_t mac;
      number = 16 * round + 4 * k + key;
      mac = key[1] ? group_mac(8'h40 + number) : 48'h0200_00A0_0000 | 48'(number);
      spec_check_copies(port, mac, masks[k], key[0]);
    end
  end
  spec_expect_free_cells($sformatf("round %0d, after the FDB frames", round));

  port_traffic(port, 24, 1500, 60, 1518, 0, 8'h3F);
  drain();
  spec_expect_free_cells($sformatf("round %0d, after traffic from port %0d", round, port));
endtask

task automatic spec_core_reset(input int round);
  logic   [31:0] status;
  bit            error;
  longint        released;
  longint        poll_start;
  longint        last_clear;
  longint        seen;
  core_rst_n  = 0;
  link_pcs_up = '0;
  #(rand_range(200, 1000) + real'(rand_range(0, 3124)) * 0.001);

  // Release and poll STATUS
  core_rst_n = 1;
  released   = core_cycles;
  last_clear = released;
  do begin
    poll_start = core_cycles;
    u_apb.access(0, REG_STATUS, 0, status, error);
    if (error) tb_error("spec: STATUS answered with pslverr during the init sweep");
    if (!status[STATUS_INIT_DONE]) last_clear = poll_start;
  end while (!status[STATUS_INIT_DONE] && core_cycles - released < 4 * SPEC_INIT_CYCLES);
  seen = core_cycles - released;
  $display("spec: core reset %0d, init_done read %0d core cycles after release, clear at %0d",
           round, seen, last_clear - released);
  if (seen > SPEC_INIT_CYCLES)
    tb_error($sformatf(
             "spec: core reset %0d, init_done read %0d core cycles after release (clear at %0d), expected at most %0d",
             round,
             seen,
             last_clear - released,
             SPEC_INIT_CYCLES
             ));
  spec_expect_free_cells($sformatf("core reset %0d, after init_done", round));

  // Links and model back to the state after reset
  configure_links();
  link_pcs_up = active_ports[NUM_LINKS-1:0];
  wait_ports_up();
  model.reset();
  model.port_up = active_ports;
  if (active_ports != '1) vlan_write(12'd1, active_ports);
  for (int p = 0; p < NUM_PORTS; p++) begin
    board.sent_frames[p] = 0;
    board.sent_bytes[p]  = 0;
  end
  #5000;
endtask

task automatic test_spec_statements();
  int port;
  int uplink;
  int link;
  if (!$value$plusargs("spec_port=%d", port)) port = rand_range(0, NUM_LINKS - 1);
  uplink = port >= UPLINK_PORT_BASE && port < HOST_PORT ? port :
      rand_range(UPLINK_PORT_BASE, HOST_PORT - 1);
  link = rand_range(0, NUM_LINKS - 1);
  $display("spec: traffic from port %0d, uplink %0d, link %0d", port, uplink, link);
  allowed_errors = 32'(1 << ERR_PORT_DOWN) | 32'(1 << ERR_CONFIG);
  link_expect_resync = 1;
  learn_stations();

  // Link state of the uplinks and the host port while up
  for (int p = UPLINK_PORT_BASE; p <= HOST_PORT; p++) begin
    int down_reads;
    int up_reads;
    down_reads = 0;
    up_reads   = 0;
    spec_check_port_status(p, "all ports up", down_reads, up_reads);
    if (down_reads != 0)
      tb_error($sformatf("spec: port %0d reads down with every port up, expected up", p));
  end

  // First capture and a capture kept after valid is cleared
  reg_write(REG_ERR_STATUS, 32'hFFFF_FFFF);
  reg_write(REG_ERR_FIRST, 32'h8000_0000);
  spec_raise_config(link);
  spec_expect_capture(1, 0, ERR_CONFIG, SPEC_CONFIG_INDEX, "ERR_CONFIG captured");
  reg_write(REG_ERR_FIRST, 32'h8000_0000);
  spec_expect_capture(0, 0, ERR_CONFIG, SPEC_CONFIG_INDEX, "valid cleared after ERR_CONFIG");

  // ERR_SET is no capture
  reg_write(REG_ERR_SET, 32'(1 << ERR_LEAK));
  reg_expect(REG_ERR_STATUS, 32'(1 << ERR_CONFIG) | 32'(1 << ERR_LEAK), "ERR_SET of a leak");
  #(rand_range(3_000, 6_000));
  spec_expect_capture(0, 0, ERR_CONFIG, SPEC_CONFIG_INDEX, "ERR_SET after valid was cleared");
  reg_write(REG_ERR_STATUS, 32'(1 << ERR_LEAK));

  // Uplink reset, uplink fault and host reset, each a new capture
  spec_port_outage(uplink, 0, "uplink reset");
  spec_expect_capture(1, uplink, ERR_PORT_DOWN, 0, "uplink reset captured");
  reg_write(REG_ERR_FIRST, 32'h8000_0000);
  spec_expect_capture(0, uplink, ERR_PORT_DOWN, 0, "valid cleared after the uplink reset");

  spec_port_outage(uplink, 1, "uplink fault");
  spec_expect_capture(1, uplink, ERR_PORT_DOWN, 0, "uplink fault captured");
  reg_write(REG_ERR_FIRST, 32'h8000_0000);

  spec_port_outage(HOST_PORT, 0, "host reset");
  spec_expect_capture(1, HOST_PORT, ERR_PORT_DOWN, 0, "host reset captured");
  reg_write(REG_ERR_FIRST, 32'h8000_0000);
  spec_expect_capture(0, HOST_PORT, ERR_PORT_DOWN, 0, "valid cleared after the host reset");

  spec_raise_config(link);
  spec_expect_capture(1, 0, ERR_CONFIG, SPEC_CONFIG_INDEX, "ERR_CONFIG after a port-down capture");
  reg_write(REG_ERR_FIRST, 32'h8000_0000);
  spec_expect_capture(0, 0, ERR_CONFIG, SPEC_CONFIG_INDEX, "valid cleared again");

  // Forwarding, free cells and the init sweep over two core resets
  for (int round = 0; round < 2; round++) begin
    spec_forward_round(port, round);
    spec_core_reset(round);
    learn_stations();
  end
  spec_forward_round(port, 2);
endtask

// One MAX_FRAME setting against uplink 8 frames of the given wire lengths
// and link 0 packets of the given lengths, all to a station behind the host
// port. The uplink far end takes no frame over 1,600 bytes, so the long
// frames that pass go to the host.
task automatic max_frame_round(input int unsigned value, input int unsigned uplink_lengths[$],
                               input int unsigned link_lengths[$], input int unsigned uplink_over,
                               input int unsigned link_over);
  localparam int UPLINK = UPLINK_PORT_BASE;
  localparam int LINK = 0;
  longint unsigned oversize_before [2];
  longint unsigned oversize_after  [2];
  longint unsigned truncated_before[2];
  longint unsigned truncated_after [2];
  int              ports           [2];
  int unsigned     expected        [2];

  ports    = '{UPLINK, LINK};
  expected = '{uplink_over, link_over};
  reg_write(REG_MAX_FRAME, value);
  model.max_frame = value > 1924 ? 1924 : value;
  #2000;
  foreach (ports[k]) begin
    stat_read(stat_index(ports[k], STAT_DROP_BASE + DROP_OVERSIZE), oversize_before[k]);
    stat_read(stat_index(ports[k], STAT_DROP_BASE + DROP_TRUNCATED), truncated_before[k]);
  end

  foreach (uplink_lengths[i])
    void'(send(make_frame(UPLINK, station_mac(HOST_PORT, 0), uplink_lengths[i] - 4, 3'd0)));
  foreach (link_lengths[i])
    void'(send(make_frame(LINK, station_mac(HOST_PORT, 0), link_lengths[i], 3'd0)));
  drain();
  #3000;

  foreach (ports[k]) begin
    stat_read(stat_index(ports[k], STAT_DROP_BASE + DROP_OVERSIZE), oversize_after[k]);
    stat_read(stat_index(ports[k], STAT_DROP_BASE + DROP_TRUNCATED), truncated_after[k]);
    $display("max frame %0d: port %0d, %0d DROP_OVERSIZE (expected %0d), %0d DROP_TRUNCATED",
             value, ports[k], oversize_after[k] - oversize_before[k], expected[k],
             truncated_after[k] - truncated_before[k]);
    if (oversize_after[k] - oversize_before[k] != expected[k])
      tb_error($sformatf(
               "max frame %0d: port %0d counted %0d DROP_OVERSIZE, expected %0d",
               value,
               ports[k],
               oversize_after[k] - oversize_before[k],
               expected[k]
               ));
    if (truncated_after[k] != truncated_before[k])
      tb_error($sformatf(
               "max frame %0d: port %0d counted %0d DROP_TRUNCATED, expected 0",
               value,
               ports[k],
               truncated_after[k] - truncated_before[k]
               ));
  end
endtask

// MAX_FRAME above 1,924 acts as 1,924 at the uplinks and the links
task automatic test_max_frame_clamp();
  int unsigned uplink_lengths[$];
  int unsigned link_lengths  [$];
  for (int p = 0; p < NUM_PORTS; p++) fdb_insert(station_mac(p, 0), 12'd1, port_mask_t'(1) << p, 0);

  // Far above the clamp, every frame oversize
  for (int n = 0; n < 12; n++) begin
    uplink_lengths.push_back(rand_range(1925, 1955));
    link_lengths.push_back(rand_range(1921, 1955));
  end
  max_frame_round(2295, uplink_lengths, link_lengths, 12, 12);

  // Just above the clamp
  uplink_lengths = '{};
  link_lengths   = '{1955};
  max_frame_round(1959, uplink_lengths, link_lengths, 0, 1);

  // At the clamp, the longest frames pass and one byte more is oversize
  uplink_lengths = '{1924, 1925};
  link_lengths   = '{1920, 1921};
  max_frame_round(1924, uplink_lengths, link_lengths, 1, 1);

  reg_write(REG_MAX_FRAME, 1522);
  model.max_frame = 1522;
endtask

task automatic run_settings_test(input string name, output bit found);
  found = 1;
  case (name)
    "settings_crossing": test_settings_crossing();
    "uplink_start_lanes": test_uplink_start_lanes();
    "spec_statements": test_spec_statements();
    "max_frame_clamp": test_max_frame_clamp();
    default: found = 0;
  endcase
endtask
