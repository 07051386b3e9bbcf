// Error sources, link errors and resets in mid-traffic

localparam int STAT_REPLAY_CORRECTED = 15;
localparam int ERRORS_FRAMES = 16;
localparam int REPLAY_RAM_WORDS = 512;
localparam int GRANT_STORM = 600;

task automatic errors_clear_capture();
  reg_write(REG_ERR_STATUS, 32'hFFFF_FFFF);
  reg_write(REG_ERR_FIRST, 32'h8000_0000);
endtask

task automatic errors_expect_first(input int kind, input int port, input string what);
  logic [31:0] first;
  logic [31:0] index;
  reg_read(REG_ERR_FIRST, first);
  reg_read(REG_ERR_FIRST_INDEX, index);
  $display("%s: ERR_FIRST %08x (port %0d, kind %0d), index %0d", what, first, first[11:8],
           first[4:0], index[15:0]);
  if (!first[31] || first[4:0] != 5'(kind) || (port >= 0 && first[11:8] != 4'(port)))
    tb_error($sformatf("%s: ERR_FIRST %08x, expected kind %0d at port %0d", what, first, kind, port
             ));
endtask

task automatic errors_expect_status(input logic [31:0] expected, input string what);
  logic [31:0] status;
  reg_read(REG_ERR_STATUS, status);
  if (status != expected)
    tb_error($sformatf("%s: ERR_STATUS %08x, expected %08x", what, status, expected));
endtask

task automatic errors_expect_irq(input bit expected, input string what);
  repeat (8) @(posedge apb_clk);
  if (irq !== expected) tb_error($sformatf("%s: irq %b, expected %b", what, irq, expected));
endtask

task automatic errors_wait_used(input int link, ref int unsigned knob[NUM_LINKS],
                                input string what);
  realtime began;
  began = $realtime;
  while (knob[link] != 0 && $realtime - began < 50_000) #100;
  if (knob[link] != 0) tb_error($sformatf("link %0d: %0d %s left unsent", link, knob[link], what));
  #3000;
endtask

// Link framing and protocol faults from one endpoint in mid-traffic, then a
// corrected replay RAM word on a timer replay
task automatic replay_flip_word(input int link, input tb_frame frame, output bit found);
  logic [63:0] pattern;
  for (int i = 0; i < 8; i++) pattern[8*i+:8] = frame.data[16+i];
  found = 0;
  for (int address = 0; address < REPLAY_RAM_WORDS && !found; address++) begin
    case (link)
      0:
      if (u_hub.g_link[0].u_link.u_replay.u_ram.g_flops.mem[address][63:0] === pattern) begin
        u_hub.g_link[0].u_link.u_replay.u_ram.g_flops.mem[address][5] ^= 1'b1;
        found = 1;
      end
      1:
      if (u_hub.g_link[1].u_link.u_replay.u_ram.g_flops.mem[address][63:0] === pattern) begin
        u_hub.g_link[1].u_link.u_replay.u_ram.g_flops.mem[address][5] ^= 1'b1;
        found = 1;
      end
      2:
      if (u_hub.g_link[2].u_link.u_replay.u_ram.g_flops.mem[address][63:0] === pattern) begin
        u_hub.g_link[2].u_link.u_replay.u_ram.g_flops.mem[address][5] ^= 1'b1;
        found = 1;
      end
      3:
      if (u_hub.g_link[3].u_link.u_replay.u_ram.g_flops.mem[address][63:0] === pattern) begin
        u_hub.g_link[3].u_link.u_replay.u_ram.g_flops.mem[address][5] ^= 1'b1;
        found = 1;
      end
      4:
      if (u_hub.g_link[4].u_link.u_replay.u_ram.g_flops.mem[address][63:0] === pattern) begin
        u_hub.g_link[4].u_link.u_replay.u_ram.g_flops.mem[address][5] ^= 1'b1;
        found = 1;
      end
      5:
      if (u_hub.g_link[5].u_link.u_replay.u_ram.g_flops.mem[address][63:0] === pattern) begin
        u_hub.g_link[5].u_link.u_replay.u_ram.g_flops.mem[address][5] ^= 1'b1;
        found = 1;
      end
      6:
      if (u_hub.g_link[6].u_link.u_replay.u_ram.g_flops.mem[address][63:0] === pattern) begin
        u_hub.g_link[6].u_link.u_replay.u_ram.g_flops.mem[address][5] ^= 1'b1;
        found = 1;
      end
      default:
      if (u_hub.g_link[7].u_link.u_replay.u_ram.g_flops.mem[address][63:0] === pattern) begin
        u_hub.g_link[7].u_link.u_replay.u_ram.g_flops.mem[address][5] ^= 1'b1;
        found = 1;
      end
    endcase
    if (found)
      $display(
          "%t replay RAM: single-bit error placed in word %0d of link %0d", $realtime, address, link
      );
  end
endtask

task automatic test_link_faults();
  int              link;
  tb_frame         frame;
  bit              found;
  int unsigned     seen;
  longint unsigned timer_before;
  longint unsigned corrected_before;
  realtime         began;
  link = rand_range(0, NUM_LINKS - 1);
  learn_stations();
  program_groups(4);

  // Version errors, acks and naks out of range
  link_bad_versions[link] = 3;
  link_bogus_acks[link]   = 2;
  link_bogus_naks[link]   = 1;
  all_traffic(ERRORS_FRAMES, 800, 60, 1518, 30, 8'h3F);
  drain();
  errors_wait_used(link, link_bad_versions, "bad versions");
  errors_wait_used(link, link_bogus_acks, "bogus acks");
  errors_wait_used(link, link_bogus_naks, "bogus naks");
  check_link_counter(link, STAT_LINK_FRAMING, link_injected_framing[link], "framing errors");
  check_link_counter(link, STAT_PROTOCOL_ERRORS, 3, "protocol errors");
  check_link_counter(link, STAT_BAD_CRC, 0, "bad CRC");
  check_link_counter(link, STAT_LINK_DISCARDS, link_hub_discards[link], "out of sequence");
  check_link_counter(link, STAT_NAKS_SENT, link_naks_seen[link], "naks sent");
  if (link_injected_framing[link] != 3)
    tb_error($sformatf(
             "link %0d: %0d version errors sent, expected 3", link, link_injected_framing[link]));

  // One frame whose ack is lost, replayed by the timer from a word with a
  // single-bit error
  stat_read(stat_index(link, STAT_TIMER_REPLAYS), timer_before);
  stat_read(stat_index(link, STAT_REPLAY_CORRECTED), corrected_before);
  frame = make_frame(UPLINK_PORT_BASE, station_mac(link, 0), 200, 3'd1);
  link_drop_acks[link] = 1;
  seen = egress_seen[link];
  void'(send(frame));
  began = $realtime;
  while (egress_seen[link] == seen && $realtime - began < 20_000) #20;
  replay_flip_word(link, frame, found);
  if (!found)
    tb_error($sformatf("link %0d: frame %0d not found in the replay RAM", link, frame.id));
  #12_000;
  drain();
  check_link_counter(link, STAT_TIMER_REPLAYS, timer_before + 1, "timer replays");
  check_link_counter(link, STAT_REPLAY_CORRECTED, corrected_before + 1, "replay words corrected");
  check_link_counter(link, STAT_FRAMES_RESENT, link_resent_seen[link], "frames resent");
  if (link_drop_acks[link] != 0) tb_error($sformatf("link %0d: the ack was never dropped", link));
  unicast_sweep(rand_range(60, 1518));
endtask

// Remote and local fault ordered sets on one uplink in mid-traffic
task automatic uplink_send_fault(input int index, input int unsigned words, input bit remote);
  if (index == 0) g_xgmii[0].u_bfm.send_fault(words, remote);
  else g_xgmii[1].u_bfm.send_fault(words, remote);
endtask

function automatic int unsigned uplink_faults_seen(input int index);
  return index == 0 ? g_xgmii[0].u_bfm.faults_seen : g_xgmii[1].u_bfm.faults_seen;
endfunction

task automatic uplink_fault_phase(input int index, input bit remote);
  localparam int unsigned FAULT_WORDS = 2000;
  logic        [31:0] status;
  int                 port;
  int unsigned        faults_before;
  string              what;
  port = UPLINK_PORT_BASE + index;
  what = $sformatf("uplink %0d %s fault", index, remote ? "remote" : "local");
  faults_before = uplink_faults_seen(index);
  port_disturbed[port] = 1;
  board.make_port_optional(port);
  fork
    uplink_send_fault(index, FAULT_WORDS, remote);
    begin
      #(FAULT_WORDS * 6.4 / 2);
      reg_read(port_reg(port, PORT_STATUS), status);
      $display("%s: PORT_STATUS %08x, %0d ordered sets back", what, status, uplink_faults_seen(
               index) - faults_before);
      if (status[0] || status[3] != !remote || status[4] != remote)
        tb_error($sformatf("%s: PORT_STATUS %08x during the fault", what, status));
    end
  join

  // Remote faults answer a local fault, idles a remote one
  if (remote && uplink_faults_seen(index) != faults_before)
    tb_error($sformatf(
             "%s: the hub sent %0d ordered sets", what, uplink_faults_seen(index) - faults_before));
  if (!remote && uplink_faults_seen(index) == faults_before)
    tb_error($sformatf("%s: the hub sent no remote fault", what));
  #3000;
  reg_read(port_reg(port, PORT_STATUS), status);
  if (!status[0] || status[3] || status[4])
    tb_error($sformatf("%s: PORT_STATUS %08x after the fault", what, status));
  errors_expect_status(32'(1) << ERR_PORT_DOWN, what);
  errors_expect_first(ERR_PORT_DOWN, port, what);
  errors_clear_capture();
  #2000;
  port_disturbed[port] = 0;
endtask

task automatic test_uplink_faults();
  int index;
  drop_counts_exact = 0;
  check_tx_stats = 0;
  index = rand_range(0, NUM_UPLINKS - 1);
  learn_stations();
  program_groups(4);
  errors_clear_capture();
  fork
    all_traffic(ERRORS_FRAMES, 800, 60, 1518, 30, 8'h3F);
    begin
      #(rand_range(5_000, 10_000));
      uplink_fault_phase(index, 1);
      uplink_fault_phase(index, 0);
      reg_write(REG_ERR_STATUS, 32'hFFFF_FFFF);
    end
  join
  drain();
  errors_expect_status(0, "after traffic");
  unicast_sweep(rand_range(60, 1518));
endtask

// Credit errors and a refused gate list swap through the first-error capture
task automatic errors_refuse_swap(input int port);
  logic [31:0] control;
  reg_write(gcl_reg(port, GCL_SWAP_NS), 0);
  reg_write(gcl_reg(port, GCL_SWAP_SEC), 0);
  reg_write(gcl_reg(port, GCL_CTRL), 32'h2);
  #500;
  reg_read(gcl_reg(port, GCL_CTRL), control);
  if (control[1]) tb_error($sformatf("port %0d: GCL_CTRL %08x, swap still armed", port, control));
endtask

function automatic bit storm_running();
  int busy;
  busy = 0;
  for (int i = 0; i < NUM_LINKS; i++) if (link_over_grants[i] != 0) busy++;
  return busy >= NUM_LINKS / 2;
endfunction

task automatic test_first_error();
  int                     over_link;
  int                     under_link;
  longint unsigned        clamps;
  logic            [31:0] first;
  logic            [31:0] expected;
  int unsigned            recaptured;
  int unsigned            clears;
  over_link  = rand_range(0, NUM_LINKS - 1);
  under_link = (over_link + rand_range(1, NUM_LINKS - 1)) % NUM_LINKS;
  learn_stations();
  #5000;
  errors_clear_capture();
  reg_read(REG_ERR_FIRST, first);
  if (first[31]) tb_error($sformatf("ERR_FIRST %08x after the clear", first));
  reg_write(REG_ERR_ENABLE, 32'(1) << ERR_CREDIT_OVER);
  errors_expect_irq(0, "nothing raised");

  // A grant past the receive space is captured first
  link_over_grants[over_link] = 1;
  errors_wait_used(over_link, link_over_grants, "grants past the space");
  expected = 32'(1) << ERR_CREDIT_OVER;
  errors_expect_status(expected, "grant past the space");
  errors_expect_first(ERR_CREDIT_OVER, over_link, "grant past the space");
  errors_expect_irq(1, "credit over-return enabled");
  check_link_counter(over_link, STAT_CREDIT_CLAMPS, 1, "credit clamps");

  // Later errors of other kinds and sources leave the capture alone
  link_stale_syncs[under_link] = 1;
  errors_wait_used(under_link, link_stale_syncs, "stale syncs");
  expected |= 32'(1) << ERR_CREDIT_UNDER;
  errors_expect_status(expected, "sync behind the granted count");
  check_link_counter(under_link, STAT_CREDIT_CLAMPS, 1, "ignored syncs");
  errors_refuse_swap(UPLINK_PORT_BASE);
  expected |= 32'(1) << ERR_GCL_SWAP;
  errors_expect_status(expected, "swap in the past");
  errors_expect_first(ERR_CREDIT_OVER, over_link, "held");

  // Clearing the enabled bit drops irq, clearing valid re-arms the capture
  reg_write(REG_ERR_STATUS, 32'(1) << ERR_CREDIT_OVER);
  expected &= ~(32'(1) << ERR_CREDIT_OVER);
  errors_expect_status(expected, "over-return cleared");
  errors_expect_irq(0, "enabled bit cleared");
  reg_write(REG_ERR_FIRST, 32'h8000_0000);
  reg_read(REG_ERR_FIRST, first);
  if (first[31]) tb_error($sformatf("ERR_FIRST %08x after valid was cleared", first));

  // ERR_SET raises the bit without a capture
  reg_write(REG_ERR_SET, 32'(1) << ERR_LEAK);
  errors_expect_status(expected | (32'(1) << ERR_LEAK), "ERR_SET of the leak bit");
  reg_read(REG_ERR_FIRST, first);
  if (first[31]) tb_error($sformatf("ERR_FIRST %08x after ERR_SET", first));
  reg_write(REG_ERR_STATUS, 32'(1) << ERR_LEAK);

  // The next error is captured, and irq follows its enable
  errors_refuse_swap(UPLINK_PORT_BASE + 1);
  errors_expect_first(ERR_GCL_SWAP, UPLINK_PORT_BASE + 1, "after the re-arm");
  errors_expect_irq(0, "swap error not enabled");
  reg_write(REG_ERR_ENABLE, 32'(1) << ERR_GCL_SWAP);
  errors_expect_irq(1, "swap error enabled");
  reg_write(REG_ERR_ENABLE, 0);
  errors_expect_irq(0, "every enable cleared");

  // Grants past the space from every endpoint at once, while the capture
  // is cleared again and again. A clear read back while the grants still
  // come must show a new capture.
  for (int i = 0; i < NUM_LINKS; i++) link_over_grants[i] = GRANT_STORM;
  #1000;
  clears = 0;
  recaptured = 0;
  while (storm_running()) begin
    reg_write(REG_ERR_FIRST, 32'h8000_0000);
    reg_read(REG_ERR_FIRST, first);
    if (!storm_running()) break;
    clears++;
    if (first[31] && first[4:0] == 5'(ERR_CREDIT_OVER)) recaptured++;
  end
  for (int i = 0; i < NUM_LINKS; i++)
    errors_wait_used(i, link_over_grants, "grants past the space");
  $display("first error: %0d of %0d clears followed by a capture during the grants", recaptured,
           clears);
  if (clears < 20 || recaptured != clears)
    tb_error($sformatf("%0d of %0d clears followed by a capture", recaptured, clears));
  for (int i = 0; i < NUM_LINKS; i++)
    check_link_counter(i, STAT_CREDIT_CLAMPS,
                       GRANT_STORM + 32'(i == over_link) + 32'(i == under_link), "clamps");
  required_errors = expected | (32'(1) << ERR_CREDIT_OVER);

  // Traffic flows as before
  unicast_sweep(rand_range(60, 1518));
endtask

task automatic run_errors_test(input string name, output bit found);
  found = 1;
  case (name)
    "link_faults": test_link_faults();
    "uplink_faults": test_uplink_faults();
    "first_error": test_first_error();
    default: found = 0;
  endcase
endtask
