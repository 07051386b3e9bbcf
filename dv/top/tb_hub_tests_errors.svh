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

// Endpoint faults still to be sent on a link
function automatic int unsigned errors_faults_left(input int link);
  return link_bad_versions[link] + link_bogus_acks[link] + link_bogus_naks[link] +
      link_over_grants[link] + link_stale_syncs[link];
endfunction

task automatic errors_wait_used(input int link, input string what);
  realtime began;
  began = $realtime;
  while (errors_faults_left(link) != 0 && $realtime - began < 50_000) #100;
  if (errors_faults_left(link) != 0)
    tb_error($sformatf("link %0d: %0d %s left unsent", link, errors_faults_left(link), what));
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
  errors_wait_used(link, "version errors, acks and naks");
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
  errors_wait_used(over_link, "grants past the space");
  expected = 32'(1) << ERR_CREDIT_OVER;
  errors_expect_status(expected, "grant past the space");
  errors_expect_first(ERR_CREDIT_OVER, over_link, "grant past the space");
  errors_expect_irq(1, "credit over-return enabled");
  check_link_counter(over_link, STAT_CREDIT_CLAMPS, 1, "credit clamps");

  // Later errors of other kinds and sources leave the capture alone
  link_stale_syncs[under_link] = 1;
  errors_wait_used(under_link, "stale syncs");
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
  for (int i = 0; i < NUM_LINKS; i++) errors_wait_used(i, "grants past the space");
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

// Buffer RAM damage through the RAM models. Two bits of the lowest SECDED
// code word of each chosen word are flipped, and afterwards every word the
// hub has not written since is put back, because a free entry keeps its
// damage until it is used again.
typedef enum int {
  BUFFER_RAM_DESC,
  BUFFER_RAM_LINK,
  BUFFER_RAM_FRAME,
  BUFFER_RAM_OWNER
} buffer_ram_e;

logic [255:0] ram_saved[$];

task automatic buffer_ram_damage(input buffer_ram_e ram, input int unsigned words);
  ram_saved.delete();
  @(negedge core_clk);
  for (int w = 0; w < words; w++) begin
    case (ram)
      BUFFER_RAM_DESC: begin
        ram_saved.push_back(256'(u_hub.u_bufmgr.u_desc.u_desc.g_flops.mem[w]));
        u_hub.u_bufmgr.u_desc.u_desc.g_flops.mem[w][1:0] ^= 2'b11;
      end
      BUFFER_RAM_LINK: begin
        ram_saved.push_back(256'(u_hub.u_bufmgr.u_walk.u_link.g_flops.mem[w]));
        u_hub.u_bufmgr.u_walk.u_link.g_flops.mem[w][1:0] ^= 2'b11;
      end
      BUFFER_RAM_FRAME: begin
        ram_saved.push_back(256'(u_hub.u_bufmgr.u_frame.u_frame.g_flops.mem[w]));
        u_hub.u_bufmgr.u_frame.u_frame.g_flops.mem[w][1:0] ^= 2'b11;
      end
      default: begin
        ram_saved.push_back(256'(u_hub.u_bufmgr.u_frame.u_owner.g_flops.mem[w]));
        u_hub.u_bufmgr.u_frame.u_owner.g_flops.mem[w][1:0] ^= 2'b11;
      end
    endcase
  end
  $display("%t buffer RAM %s: double-bit error placed in words 0 to %0d", $realtime, ram.name(),
           words - 1);
endtask

task automatic buffer_ram_restore(input buffer_ram_e ram);
  logic [255:0] damaged;
  int unsigned restored;
  restored = 0;
  @(negedge core_clk);
  foreach (ram_saved[w]) begin
    damaged = ram_saved[w] ^ 256'h3;
    case (ram)
      BUFFER_RAM_DESC:
      if (256'(u_hub.u_bufmgr.u_desc.u_desc.g_flops.mem[w]) === damaged) begin
        u_hub.u_bufmgr.u_desc.u_desc.g_flops.mem[w] = ram_saved[w];
        restored++;
      end
      BUFFER_RAM_LINK:
      if (256'(u_hub.u_bufmgr.u_walk.u_link.g_flops.mem[w]) === damaged) begin
        u_hub.u_bufmgr.u_walk.u_link.g_flops.mem[w] = ram_saved[w];
        restored++;
      end
      BUFFER_RAM_FRAME:
      if (256'(u_hub.u_bufmgr.u_frame.u_frame.g_flops.mem[w]) === damaged) begin
        u_hub.u_bufmgr.u_frame.u_frame.g_flops.mem[w] = ram_saved[w];
        restored++;
      end
      default:
      if (256'(u_hub.u_bufmgr.u_frame.u_owner.g_flops.mem[w]) === damaged) begin
        u_hub.u_bufmgr.u_frame.u_owner.g_flops.mem[w] = ram_saved[w];
        restored++;
      end
    endcase
  end
  $display("%t buffer RAM %s: %0d of %0d damaged words put back", $realtime, ram.name(), restored,
           ram_saved.size());
endtask

// Frames toward the stalled host port, damage while they wait, then release
task automatic buffer_ram_round(input buffer_ram_e ram, input int unsigned frames,
                                input int unsigned length, output tb_frame sent[$]);
  sent.delete();
  host_sink_hold = 1'b1;
  for (int n = 0; n < frames; n++) begin
    sent.push_back(make_frame(UPLINK_PORT_BASE, station_mac(HOST_PORT, n % 4), length, 3'd2));
    if (ram == BUFFER_RAM_DESC) board.lost_sideband[sent[n].id] = 1;
    void'(send(sent[n]));
  end
  #5000;
  buffer_ram_damage(ram, ram == BUFFER_RAM_DESC ? NUM_DESC : NUM_CELLS);
  host_sink_hold = 1'b0;
  drain();
  #3000;
  buffer_ram_restore(ram);
endtask

// A copy whose descriptor fails is still sent, released through its queue
// link entry. A host copy then carries in_port and ts 0. Copies leave their
// queue in order, so once one has met a damaged descriptor every later one
// must have too, while those taken before the damage keep their sideband.
task automatic test_desc_ecc();
  logic            [31:0] index;
  tb_frame                sent     [$];
  host_tuser_out_t        sideband;
  int unsigned            lost;
  check_tx_stats = 0;
  learn_stations();
  errors_clear_capture();
  buffer_ram_round(BUFFER_RAM_DESC, 6, 300, sent);
  errors_expect_status(32'(1) << ERR_DESC_ECC, "descriptor damage");
  errors_expect_first(ERR_DESC_ECC, -1, "descriptor damage");
  reg_read(REG_ERR_FIRST_INDEX, index);
  if (index[15:0] >= NUM_DESC)
    tb_error($sformatf("descriptor damage: ERR_FIRST_INDEX %0d is no descriptor", index[15:0]));

  // The testbench keeps the low 64 bits of the sideband, which hold the
  // nanoseconds of the stamp, and the ingress port on its own
  lost = 0;
  foreach (sent[n]) begin
    if (!board.lost_port.exists(sent[n].id)) continue;
    sideband = host_receive_stamp[sent[n].id];
    $display("descriptor damage: frame %0d reaches the host with in_port %0d, ts ns %0d",
             sent[n].id, board.lost_port[sent[n].id], sideband.ts.ns);
    if (board.lost_port[sent[n].id] == 0) begin
      lost++;
      if (sideband.ts.ns != 0)
        tb_error($sformatf("descriptor damage: frame %0d has in_port 0 but a stamp", sent[n].id));
    end else if (board.lost_port[sent[n].id] != UPLINK_PORT_BASE) begin
      tb_error(
          $sformatf(
          "descriptor damage: frame %0d gives in_port %0d", sent[n].id, board.lost_port[sent[n].id]
          ));
    end else if (lost != 0) begin
      tb_error($sformatf(
               "descriptor damage: frame %0d keeps its sideband after a lost one", sent[n].id));
    end
  end
  if (lost == 0) tb_error("descriptor damage: no host copy lost its sideband");
  check_free_lists();
  errors_clear_capture();
  unicast_sweep(rand_range(60, 1518));
endtask

// The free walk takes the next pointer kept with the cell data
task automatic test_link_ecc();
  tb_frame sent[$];
  check_tx_stats = 0;
  learn_stations();
  errors_clear_capture();
  buffer_ram_round(BUFFER_RAM_LINK, 2, 1000, sent);
  errors_expect_status(32'(1) << ERR_LINK_ECC, "cell link damage");
  errors_expect_first(ERR_LINK_ECC, -1, "cell link damage");
  check_free_lists();
  errors_clear_capture();
  unicast_sweep(rand_range(60, 1518));
endtask

// The leak audit skips a cell whose owner entry fails and reads it again
// in the next sweep. We damage the owner entries of every cell while frames
// wait for the stalled host port, and then those of a few free cells.
task automatic owner_sweeps(input int unsigned words, input string what);
  buffer_ram_damage(BUFFER_RAM_OWNER, words);
  wait_audit_sweeps(2, what);
  buffer_ram_restore(BUFFER_RAM_OWNER);
  errors_expect_status(32'(1) << ERR_OWNER_ECC, what);
  errors_expect_first(ERR_OWNER_ECC, -1, what);
  errors_clear_capture();
endtask

task automatic test_owner_ecc();
  check_tx_stats = 0;
  learn_stations();
  errors_clear_capture();

  host_sink_hold = 1'b1;
  for (int n = 0; n < 4; n++)
    void'(send(make_frame(UPLINK_PORT_BASE, station_mac(HOST_PORT, n), 1000, 3'd2)));
  #5000;
  owner_sweeps(NUM_CELLS, "owner damage under stored frames");
  host_sink_hold = 1'b0;
  drain();
  check_free_lists();

  owner_sweeps(4, "owner damage of free cells");
  wait_audit_sweeps(1, "with the owner entries put back");
  errors_expect_status(0, "owner entries put back");
  unicast_sweep(rand_range(60, 1518));
endtask

// A frame whose state entry fails is quarantined and its cells stay taken
// through later audit sweeps. Only a core reset gives them back.
task automatic test_frame_ecc();
  localparam int unsigned FRAMES = 2;
  localparam int unsigned LENGTH = 500;
  logic            [31:0] cells;
  longint unsigned        leaked   [2];
  int unsigned            expected;
  tb_frame                sent     [$];
  check_tx_stats = 0;
  allowed_errors = 32'(1) << ERR_PORT_DOWN;
  learn_stations();
  errors_clear_capture();
  stat_read(STAT_LEAKS_FREED, leaked[0]);
  buffer_ram_round(BUFFER_RAM_FRAME, FRAMES, LENGTH, sent);
  errors_expect_status(32'(1) << ERR_FRAME_ECC, "frame state damage");
  errors_expect_first(ERR_FRAME_ECC, -1, "frame state damage");

  expected = NUM_CELLS - FRAMES * ((LENGTH + CELL_BYTES - 1) / CELL_BYTES);
  for (int round = 0; round < 2; round++) begin
    reg_read(REG_FREE_CELLS, cells);
    stat_read(STAT_LEAKS_FREED, leaked[1]);
    $display("frame state damage: FREE_CELLS %0d, %0d cells freed as leaked", cells[13:0],
             leaked[1] - leaked[0]);
    if (cells[13:0] != expected || leaked[1] != leaked[0])
      tb_error($sformatf(
               "frame state damage: FREE_CELLS %0d and %0d leaks, expected %0d and 0",
               cells[13:0],
               leaked[1] - leaked[0],
               expected
               ));
    if (round == 0) wait_audit_sweeps(3, "after the quarantine");
  end
  errors_expect_status(32'(1) << ERR_FRAME_ECC, "after the audit sweeps");

  // Core reset, then traffic as before
  drop_counts_exact  = 0;
  link_expect_resync = 1;
  reset_one(RESET_CORE, 0);
  drain();
  for (int p = 0; p < NUM_PORTS; p++) port_disturbed[p] = 0;
  traffic_stop = 0;
  learn_stations();
  unicast_sweep(rand_range(60, 1518));
endtask

task automatic run_errors_test(input string name, output bit found);
  found = 1;
  case (name)
    "link_faults": test_link_faults();
    "uplink_faults": test_uplink_faults();
    "first_error": test_first_error();
    "desc_ecc": test_desc_ecc();
    "link_ecc": test_link_ecc();
    "owner_ecc": test_owner_ecc();
    "frame_ecc": test_frame_ecc();
    default: found = 0;
  endcase
endtask
