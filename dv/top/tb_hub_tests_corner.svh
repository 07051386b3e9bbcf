// Corner cases and protocol model cases

// Port activity seen at the pins
int unsigned corner_link_starts [NUM_LINKS];
realtime     corner_link_start_at[NUM_LINKS];
int unsigned corner_uplink_starts[NUM_UPLINKS];
int unsigned corner_host_beats = 0;

for (genvar i = 0; i < NUM_LINKS; i++) begin : g_corner_link_watch
  always @(negedge link_clk[i])
    if (link_tx_k[i] == 2'b11 && link_tx_data[i] == {K_SLF, K_SLF}) begin
      corner_link_starts[i]++;
      corner_link_start_at[i] = $realtime;
    end
end

for (genvar j = 0; j < NUM_UPLINKS; j++) begin : g_corner_uplink_watch
  always @(negedge xgmii_clk[j])
    for (int lane = 0; lane < 8; lane += 4)
      if (xgmii_txc[j][lane] === 1'b1 && xgmii_txd[j][8*lane+:8] == 8'hFB) corner_uplink_starts[j]++;
end

always @(negedge host_clk) if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) corner_host_beats++;

// Largest gap between control block starts on one link while watched
int      corner_block_link = -1;
realtime corner_block_last = 0;
realtime corner_block_gap = 0;

for (genvar i = 0; i < NUM_LINKS; i++) begin : g_corner_block_watch
  always @(negedge link_clk[i])
    if (corner_block_link == i && link_tx_k[i] == 2'b11 && link_tx_data[i] == {K_SCB, K_SCB}) begin
      if (corner_block_last != 0 && $realtime - corner_block_last > corner_block_gap)
        corner_block_gap = $realtime - corner_block_last;
      corner_block_last = $realtime;
    end
end

localparam int STAT_CELL_CORRECTED = STAT_BUFFER_BASE + 0;
localparam int STAT_CELL_UNCORRECTABLE = STAT_BUFFER_BASE + 1;

// Cell RAM damage
// Both banks hold one word per cell, and the lowest SECDED code word of each
// word starts at bit 0. We flip the same bits in every word of both banks,
// which is safe only while one frame is stored, because a free cell is
// written again before it is read.
task automatic corner_damage_cells(input bit double_error);
  int unsigned cells;
  cells = $size(u_hub.u_bufmgr.u_cellram.u_bank0.g_flops.mem);
  @(negedge core_clk);
  for (int word = 0; word < cells; word++) begin
    u_hub.u_bufmgr.u_cellram.u_bank0.g_flops.mem[word][0] ^= 1'b1;
    u_hub.u_bufmgr.u_cellram.u_bank1.g_flops.mem[word][0] ^= 1'b1;
    if (double_error) begin
      u_hub.u_bufmgr.u_cellram.u_bank0.g_flops.mem[word][1] ^= 1'b1;
      u_hub.u_bufmgr.u_cellram.u_bank1.g_flops.mem[word][1] ^= 1'b1;
    end
  end
  $display("%t cell ECC: %s error placed in every word of %0d cells", $realtime,
           double_error ? "double-bit" : "single-bit", cells);
endtask

// A frame whose copies must all end aborted or poisoned. The model still sees
// it, so learning and counts stay in step, but the scoreboard expects no good
// copy anywhere.
task automatic corner_send_poisoned(input tb_frame frame);
  copy_c copies[$];
  void'(model.predict(frame, copies));
  foreach (copies[i])
    if (copies[i].out_port >= NUM_LINKS) board.expect_poison(copies[i].out_port, frame.id);
  tx_queue[frame.in_port].push_back(frame);
endtask

function automatic bit corner_link_aborted(input int link, input int unsigned id);
  for (int i = 0; i < link_aborted_ids[link].size(); i++) if (link_aborted_ids[link][i] == id) return 1;
  return 0;
endfunction

// Credit in hand toward a link once everything sent has come back
task automatic corner_check_credit_rest(input int link, input int tclass, input string what);
  logic [31:0] counts;
  window_command(WIN_CREDIT, OP_READ, 8 * link + tclass);
  reg_read(WIN_CREDIT + WIN_DATA0 + 4, counts);
  if (16'(counts[15:0] - counts[31:16]) != 16'(link_rx_space[link]))
    tb_error($sformatf(
             "%s: link %0d class %0d holds %0d credits at rest (G %0d, C %0d), space %0d",
             what,
             link,
             tclass,
             16'(counts[15:0] - counts[31:16]),
             counts[15:0],
             counts[31:16],
             link_rx_space[link]
             ));
endtask

task automatic corner_check_first_error(input int kind, input string what);
  logic [31:0] status;
  logic [31:0] first;
  logic [31:0] index;
  reg_read(REG_ERR_STATUS, status);
  reg_read(REG_ERR_FIRST, first);
  reg_read(REG_ERR_FIRST_INDEX, index);
  $display("%s: ERR_STATUS %08x, ERR_FIRST %08x (port %0d, kind %0d), index %0d", what, status,
           first, first[11:8], first[4:0], index[15:0]);
  if (!status[kind]) tb_error($sformatf("%s: ERR_STATUS %08x lacks bit %0d", what, status, kind));
  if (!first[31] || first[4:0] != 5'(kind))
    tb_error($sformatf("%s: ERR_FIRST %08x does not capture kind %0d", what, first, kind));
  if (kind == ERR_CELL_ECC && index[15:0] >= NUM_CELLS)
    tb_error($sformatf("%s: ERR_FIRST_INDEX %0d is no cell", what, index[15:0]));

  // Re-arm the capture and clear the status for the next round
  reg_write(REG_ERR_FIRST, 32'h8000_0000);
  reg_write(REG_ERR_STATUS, 32'(1) << kind);
endtask

// Frames sent, where a copy that ended aborted or poisoned may or may not
// count as sent
task automatic corner_check_tx_counters(input int unsigned poisoned[NUM_PORTS]);
  for (int p = 0; p < NUM_PORTS; p++) begin
    longint unsigned frames;
    stat_read(stat_index(p, STAT_TX_FRAMES), frames);
    if (frames < board.sent_frames[p] || frames > board.sent_frames[p] + poisoned[p])
      tb_error($sformatf(
               "port %0d: %0d frames sent by the counter, %0d good and %0d poisoned seen",
               p,
               frames,
               board.sent_frames[p],
               poisoned[p]
               ));
  end
endtask

// Cell ECC while one frame is partly sent on two ports. Two links carry the
// first frame, uplink 8 and the host port the second, and the host stream is
// stalled inside its frame while the cells are damaged.
task automatic test_cell_ecc(input bit double_error);
  int                     link_a;
  int                     link_b;
  int unsigned            poisoned     [NUM_PORTS];
  longint unsigned        corrected    [2];
  longint unsigned        uncorrectable[2];
  longint unsigned        poison_drops [NUM_PORTS][2];
  port_mask_t             targets      [2];
  tb_frame                frames       [2];
  int unsigned            starts       [NUM_LINKS];
  int unsigned            uplink_start;
  int unsigned            beats;
  realtime                began;

  allowed_errors = double_error ? 32'(1) << ERR_CELL_ECC : 32'h0;
  check_tx_stats = 0;
  link_a = rand_range(0, NUM_LINKS - 1);
  do link_b = rand_range(0, NUM_LINKS - 1); while (link_b == link_a);
  targets[0] = (port_mask_t'(1) << link_a) | (port_mask_t'(1) << link_b);
  targets[1] = (port_mask_t'(1) << UPLINK_PORT_BASE) | (port_mask_t'(1) << HOST_PORT);
  foreach (poisoned[p]) poisoned[p] = 0;
  learn_stations();
  fdb_insert(group_mac(60), 12'd1, targets[0], 1);
  fdb_insert(group_mac(61), 12'd1, targets[1], 1);
  drain();
  check_free_lists();

  for (int round = 0; round < 2; round++) begin
    stat_read(STAT_CELL_CORRECTED, corrected[0]);
    stat_read(STAT_CELL_UNCORRECTABLE, uncorrectable[0]);
    for (int p = 0; p < NUM_PORTS; p++)
      if (targets[round][p]) stat_read(stat_index(p, STAT_DROP_BASE + DROP_POISON), poison_drops[p][0]);

    frames[round] = make_frame(UPLINK_PORT_BASE + 1, group_mac(60 + round), 1518, 3'd1);
    starts = corner_link_starts;
    uplink_start = corner_uplink_starts[0];
    beats = corner_host_beats;
    if (round == 1) host_sink_hold = 1'b1;
    if (double_error) corner_send_poisoned(frames[round]);
    else void'(send(frames[round]));

    // Wait until both copies are on the wire
    began = $realtime;
    if (round == 0) begin
      while ((corner_link_starts[link_a] == starts[link_a] ||
              corner_link_starts[link_b] == starts[link_b]) && $realtime - began < 20_000)
        #10;
      #300;
    end else begin
      while (corner_uplink_starts[0] == uplink_start && $realtime - began < 20_000) #1;
      host_sink_hold = 1'b0;
      while (corner_host_beats - beats < 2 && $realtime - began < 20_000) #1;
      host_sink_hold = 1'b1;
    end
    if ($realtime - began > 20_000) begin
      tb_error($sformatf("cell ECC round %0d: copies did not start", round));
      host_sink_hold = 1'b0;
      continue;
    end
    corner_damage_cells(double_error);
    if (round == 1) begin
      #1000;
      if (corner_host_beats - beats >= (1518 + 7) / 8)
        tb_error("cell ECC: the host took the whole frame while stalled");
      host_sink_hold = 1'b0;
    end
    drain();
    check_free_lists();

    // Outcome of each copy
    stat_read(STAT_CELL_CORRECTED, corrected[1]);
    stat_read(STAT_CELL_UNCORRECTABLE, uncorrectable[1]);
    $display("cell ECC round %0d: %0d words corrected, %0d uncorrectable", round,
             corrected[1] - corrected[0], uncorrectable[1] - uncorrectable[0]);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!targets[round][p]) continue;
      stat_read(stat_index(p, STAT_DROP_BASE + DROP_POISON), poison_drops[p][1]);
      if (poison_drops[p][1] - poison_drops[p][0] != (double_error ? 1 : 0))
        tb_error($sformatf(
                 "cell ECC: port %0d counts %0d poisoned copies",
                 p,
                 poison_drops[p][1] - poison_drops[p][0]
                 ));
      if (!double_error) continue;
      poisoned[p]++;
      if (p < NUM_LINKS) begin
        if (!corner_link_aborted(p, frames[round].id))
          tb_error($sformatf("cell ECC: link %0d did not end frame %0d with an abort", p,
                             frames[round].id));
      end else if (!board.poison_seen.exists(board.key_of(p, frames[round].id))) begin
        tb_error($sformatf("cell ECC: port %0d sent no poisoned copy of frame %0d", p,
                           frames[round].id));
      end
    end
    if (double_error) begin
      if (uncorrectable[1] - uncorrectable[0] < 2)
        tb_error("cell ECC: fewer uncorrectable words counted than copies damaged");
      corner_check_first_error(ERR_CELL_ECC, $sformatf("cell ECC round %0d", round));
    end else begin
      if (corrected[1] == corrected[0]) tb_error("cell ECC: no corrected word counted");
      if (uncorrectable[1] != uncorrectable[0])
        tb_error("cell ECC: a single-bit error counted as uncorrectable");
    end
    if (round == 0) begin
      corner_check_credit_rest(link_a, 1, "cell ECC");
      corner_check_credit_rest(link_b, 1, "cell ECC");
    end
  end

  // The ports carry good frames again
  for (int round = 0; round < 2; round++)
    void'(send(make_frame(UPLINK_PORT_BASE + 1, group_mac(60 + round), rand_range(60, 1518), 3'd1)));
  drain();
  corner_check_tx_counters(poisoned);
endtask

// An express copy to a link is poisoned by double-bit cell errors while it is
// on the wire, and the link then loses its PCS before the copy ends. The copy
// is counted once at that link, as a poisoned copy or as a port-down drop.
task automatic test_poison_link_down();
  int              link;
  tb_frame         frame;
  int unsigned     starts;
  longint unsigned poison_drops[2];
  longint unsigned down_drops  [2];
  longint unsigned counted;
  realtime         began;

  allowed_errors = (32'(1) << ERR_CELL_ECC) | (32'(1) << ERR_PORT_DOWN);
  check_tx_stats = 0;
  drop_counts_exact = 0;
  link_expect_resync = 1;
  link = rand_range(0, NUM_LINKS - 1);
  set_class_mode(link, 8'h02, 8'h00);
  learn_stations();
  drain();
  check_free_lists();
  stat_read(stat_index(link, STAT_DROP_BASE + DROP_POISON), poison_drops[0]);
  stat_read(stat_index(link, STAT_DROP_BASE + DROP_PORT_DOWN), down_drops[0]);

  frame = make_frame(UPLINK_PORT_BASE + 1, station_mac(link, 0), 1518, 3'd1);
  starts = corner_link_starts[link];
  corner_send_poisoned(frame);
  board.make_egress_optional(link);
  began = $realtime;
  while (corner_link_starts[link] == starts && $realtime - began < 20_000) #10;
  if (corner_link_starts[link] == starts) tb_error("poison link down: the copy never started");
  #300;
  corner_damage_cells(1);
  #1200;
  link_pcs_up[link] = 0;
  #2000;
  link_pcs_up[link] = 1;
  wait_ports_up();
  drain();
  check_free_lists();

  stat_read(stat_index(link, STAT_DROP_BASE + DROP_POISON), poison_drops[1]);
  stat_read(stat_index(link, STAT_DROP_BASE + DROP_PORT_DOWN), down_drops[1]);
  counted = (poison_drops[1] - poison_drops[0]) + (down_drops[1] - down_drops[0]);
  $display("poison link down: link %0d counts %0d poisoned and %0d port-down", link,
           poison_drops[1] - poison_drops[0], down_drops[1] - down_drops[0]);
  if (counted != 1)
    tb_error($sformatf("poison link down: link %0d counts the poisoned copy %0d times", link,
                       counted));
  corner_check_first_error(ERR_CELL_ECC, "poison link down");
  set_class_mode(link, 8'h00, 8'h00);
endtask

// The endpoint naks a preemptable fragment cut short by an express packet.
// The express packet is already on its way when the nak arrives, so the
// replay resends the fragment, the express packet and the rest in order.
// We send the express packet when one of the first four link frames of the
// long packet reaches the endpoint, so it is ready with more than 64 bytes of
// that link frame still to go. Ready any later, the link frame would end at
// its 256th byte as usual and nothing would be cut.
task automatic test_nak_cut_fragment();
  int              link;
  int unsigned     rounds;
  longint unsigned naks_before;
  longint unsigned naks_after;
  longint unsigned resent_before;
  longint unsigned resent_after;
  int unsigned     ahead_before;
  link = rand_range(0, NUM_LINKS - 1);
  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'hC0, 8'h00);
  learn_stations();
  rounds = 4;
  stat_read(stat_index(link, STAT_NAKS_RECEIVED), naks_before);
  stat_read(stat_index(link, STAT_FRAMES_RESENT), resent_before);
  ahead_before = link_ahead_discards[link];
  for (int n = 0; n < rounds; n++) begin
    tb_frame     long_frame;
    tb_frame     express_frame;
    realtime     began;
    int unsigned fragment;
    int unsigned heads;
    link_hdr_t   hdr;
    bit          found;
    link_nak_cuts[link] = 1;
    fragment = rand_range(0, 3);
    heads = link_rx_heads[link];
    long_frame = make_frame(UPLINK_PORT_BASE, station_mac(link, 1), rand_range(1200, 1518), 3'd1);
    void'(send(long_frame));

    // Wait for the chosen link frame of the long packet
    began = $realtime;
    found = 0;
    while (!found && $realtime - began < 20_000) begin
      #1;
      if (link_rx_heads[link] != heads) begin
        heads = link_rx_heads[link];
        hdr = link_hdr_t'({link_rx_head[link][0], link_rx_head[link][1], link_rx_head[link][2],
                           link_rx_head[link][3]});
        found = !hdr.express && hdr.tclass == 3'd1 && hdr.frag == LINK_FRAG_W'(fragment);
      end
    end
    if (!found)
      tb_error($sformatf("nak of a cut fragment: round %0d saw no link frame %0d on link %0d", n,
                         fragment, link));

    express_frame = make_frame(UPLINK_PORT_BASE + 1, station_mac(link, 2), rand_range(60, 300),
                               3'd7);
    void'(send(express_frame));
    drain();
    began = $realtime;
    while (link_nak_cuts[link] != 0 && $realtime - began < 5000) #100;
    if (link_nak_cuts[link] != 0)
      tb_error($sformatf("nak of a cut fragment: round %0d saw no cut on link %0d", n, link));
    link_nak_cuts[link] = 0;
  end
  stat_read(stat_index(link, STAT_NAKS_RECEIVED), naks_after);
  stat_read(stat_index(link, STAT_FRAMES_RESENT), resent_after);
  $display("nak of a cut fragment: link %0d, %0d naks received, %0d link frames resent, %0d discarded ahead",
           link, naks_after - naks_before, resent_after - resent_before,
           link_ahead_discards[link] - ahead_before);
  if (naks_after - naks_before != rounds)
    tb_error($sformatf("nak of a cut fragment: hub counts %0d naks received, %0d sent",
                       naks_after - naks_before, rounds));
  if (resent_after - resent_before < 2 * rounds)
    tb_error($sformatf("nak of a cut fragment: %0d link frames resent for %0d naks",
                       resent_after - resent_before, rounds));
  if (link_ahead_discards[link] - ahead_before < rounds)
    tb_error("nak of a cut fragment: no express link frame went out between the cut and the replay");
endtask

// Gate list swap inside a guard band
// The gate of class 0 on uplink 8 follows a list of two entries in a 10 us
// cycle. Each phase records its start, base, first entry and whether the
// first entry opens class 0.
localparam int unsigned SWAP_CYCLE_NS = 10_000;
localparam int unsigned SWAP_GUARD_NS = 1_500;
localparam int unsigned SWAP_EARLY_NS = 700;

real swap_phase_start[$];
real swap_phase_base [$];
real swap_phase_first[$];
bit  swap_phase_open [$];

function automatic bit swap_gate_open(input real ptp_ns);
  int  k;
  real phase;
  k = -1;
  foreach (swap_phase_start[i]) if (swap_phase_start[i] <= ptp_ns) k = i;
  if (k < 0) return 1;
  phase = ptp_ns - swap_phase_base[k];
  phase = phase - SWAP_CYCLE_NS * $floor(phase / SWAP_CYCLE_NS);
  return phase < swap_phase_first[k] ? swap_phase_open[k] : !swap_phase_open[k];
endfunction

task automatic swap_program(input int port, input real base_ns, input real swap_ns,
                            input int unsigned first_ns, input bit first_open);
  logic [31:0] data;
  int          bank;
  reg_read(gcl_reg(port, GCL_CTRL), data);
  bank = data[4] ? 0 : 1;
  reg_write(WIN_GCL + WIN_DATA0, first_open ? 32'h0000_00FF : 32'h0000_00FE);
  reg_write(WIN_GCL + WIN_DATA0 + 4, first_ns);
  window_command(WIN_GCL, OP_WRITE, (port << 9) | (bank << 8) | 0);
  reg_write(WIN_GCL + WIN_DATA0, first_open ? 32'h0000_00FE : 32'h0000_00FF);
  reg_write(WIN_GCL + WIN_DATA0 + 4, SWAP_CYCLE_NS - first_ns);
  window_command(WIN_GCL, OP_WRITE, (port << 9) | (bank << 8) | 1);
  reg_write(gcl_reg(port, GCL_ADMIN_LEN), 2);
  reg_write(gcl_reg(port, GCL_ADMIN_BASE_NS), 32'(longint'(base_ns)));
  reg_write(gcl_reg(port, GCL_ADMIN_BASE_SEC), 0);
  reg_write(gcl_reg(port, GCL_ADMIN_CYCLE), SWAP_CYCLE_NS);
  reg_write(gcl_reg(port, GCL_GUARD), SWAP_GUARD_NS);
  reg_write(gcl_reg(port, GCL_SWAP_NS), 32'(longint'(swap_ns)));
  reg_write(gcl_reg(port, GCL_SWAP_SEC), 0);
  reg_write(gcl_reg(port, GCL_CTRL), 32'h3);
  swap_phase_start.push_back(swap_ns);
  swap_phase_base.push_back(base_ns);
  swap_phase_first.push_back(first_ns);
  swap_phase_open.push_back(first_open);
endtask

// PTP time of the hub in ns, from simulation time
function automatic real swap_now();
  return $realtime - core_release;
endfunction

// Class-0 frames from uplink 9 that keep uplink 8 backlogged from 4 us
// before the swap until 4 us after it
task automatic swap_backlog(input real swap_ns);
  #(swap_ns - 4000.0 - swap_now());
  for (int n = 0; n < 50; n++) begin
    void'(send(make_frame(UPLINK_PORT_BASE + 1, station_mac(UPLINK_PORT_BASE, n % 4), 200, 3'd0)));
  end
  #(swap_ns + 8000.0 - swap_now());
endtask

function automatic int unsigned swap_starts_between(input real from_ns, input real to_ns);
  int unsigned count;
  count = 0;
  foreach (gate_log[i]) begin
    real start;
    if (gate_log[i].tclass != 0) continue;
    start = gate_log[i].t_first - core_release;
    if (start >= from_ns && start < to_ns) count++;
  end
  return count;
endfunction

task automatic test_swap_guard();
  int  port;
  real now;
  real swap_ns [2];
  real close_ns;
  port = UPLINK_PORT_BASE;
  learn_stations();
  gate_log.delete();
  gate_watch = 1;

  // Operating list: class 0 open for the first 6 us of every cycle
  now = swap_now();
  swap_program(port, 0.0, SWAP_CYCLE_NS * $ceil((now + 12_000.0) / SWAP_CYCLE_NS), 6_000, 1);
  #(swap_phase_start[0] + 1000.0 - swap_now());

  // Swap 700 ns before class 0 closes, to a list that closes it for 3 us
  close_ns = SWAP_CYCLE_NS * $ceil((swap_now() + 14_000.0) / SWAP_CYCLE_NS) + 6_000;
  swap_ns[0] = close_ns - SWAP_EARLY_NS;
  swap_program(port, swap_ns[0], swap_ns[0], 3_000, 0);
  swap_backlog(swap_ns[0]);

  // Swap 700 ns before the new list closes class 0 again, to a list that
  // keeps it open for 5 us
  close_ns = swap_ns[0] + SWAP_CYCLE_NS * $ceil((swap_now() + 14_000.0 - swap_ns[0]) / SWAP_CYCLE_NS);
  swap_ns[1] = close_ns - SWAP_EARLY_NS;
  swap_program(port, swap_ns[1], swap_ns[1], 5_000, 1);
  swap_backlog(swap_ns[1]);
  drain();
  gate_watch = 0;

  // Every class-0 frame within its gate, guard band included, with 20 ns
  // for the sampling half clock and the reset synchronizer
  foreach (gate_log[i]) begin
    real start;
    real finish;
    if (gate_log[i].tclass != 0) continue;
    start  = gate_log[i].t_first - core_release;
    finish = start + uplink_projected_ns(gate_log[i].data.size()) + SWAP_GUARD_NS;
    for (real t = start + 20.0; t < finish - 20.0; t += 5.0) begin
      if (!swap_gate_open(t)) begin
        tb_error($sformatf(
                 "swap in guard band: class 0 frame %0d from %0.1f to %0.1f ns with guard, gate closed at %0.1f",
                 gate_log[i].id, start, finish, t));
        break;
      end
    end
  end

  // First swap: the old list alone would have allowed starts up to 979 ns
  // before the swap, the new list's closing allows none in the last 1.68 us.
  // New list open 3 us after the swap.
  $display("swap in guard band: swaps at %0.0f and %0.0f ns, %0d frames logged", swap_ns[0],
           swap_ns[1], gate_log.size());
  $display("swap in guard band: class-0 starts %0d in the first new opening, %0d before the second swap",
           swap_starts_between(swap_ns[0] + 3_000, swap_ns[0] + 3_500),
           swap_starts_between(swap_ns[1] - 900, swap_ns[1] - 100));
  if (swap_starts_between(swap_ns[0] + 3_000, swap_ns[0] + 3_500) == 0)
    tb_error("swap in guard band: no class-0 start in the first opening of the new list");

  // Second swap: the new list keeps class 0 open, so starts continue up to
  // the swap where the old list's guard band would have stopped them
  if (swap_starts_between(swap_ns[1] - 900, swap_ns[1] - 100) == 0)
    tb_error("swap in guard band: class 0 stopped before a swap to a list that keeps it open");
endtask

// Credit counts toward a link, G in the low half and C in the high half
task automatic corner_read_credit(input int link, input int tclass, output logic [15:0] granted,
                                  output logic [15:0] consumed);
  logic [31:0] counts;
  window_command(WIN_CREDIT, OP_READ, 8 * link + tclass);
  reg_read(WIN_CREDIT + WIN_DATA0 + 4, counts);
  granted  = counts[15:0];
  consumed = counts[31:16];
endtask

// Frames of one class queued to a link until its credit is used up, with
// the endpoint holding its returns. The last frame stays waiting.
task automatic corner_exhaust_credit(input int link, input int tclass, input int unsigned length,
                                     output tb_frame waiting);
  tb_frame     frames     [$];
  int unsigned cells;
  int unsigned count;
  realtime     began;
  logic [15:0] granted;
  logic [15:0] consumed;
  link_credit_hold[link] = 1;
  corner_read_credit(link, tclass, granted, consumed);
  cells = (length + CELL_BYTES - 1) / CELL_BYTES;
  count = 16'(granted - consumed) / cells;
  for (int n = 0; n <= count; n++) begin
    frames.push_back(make_frame(UPLINK_PORT_BASE, station_mac(link, n % 4), length, 3'(tclass)));
    void'(send(frames[n]));
  end
  waiting = frames[count];
  began = $realtime;
  while (!egress_start.exists({32'(link), frames[count-1].id}) && $realtime - began < 50_000) #100;
  #3000;
  if (egress_start.exists({32'(link), waiting.id}))
    tb_error($sformatf("link %0d class %0d: frame sent with no credit in hand", link, tclass));
  corner_read_credit(link, tclass, granted, consumed);
  if (granted != consumed)
    tb_error($sformatf("link %0d class %0d: %0d credits left with a frame waiting", link, tclass,
                       16'(granted - consumed)));
endtask

// A CB_SYNC arrives while the credit of a class is zero and a frame waits.
// The frame must follow within the idle-link express latency budget of the
// sync's last word, and G must equal the sync value.
task automatic test_sync_at_zero();
  int          link;
  tb_frame     waiting;
  logic [15:0] granted;
  logic [15:0] consumed;
  realtime     sync_at;
  realtime     start_at;
  realtime     began;
  int unsigned starts;
  link = rand_range(0, NUM_LINKS - 1);
  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'hC0, 8'h00);
  learn_stations();
  for (int round = 0; round < 2; round++) begin
    int tclass;
    tclass = round == 0 ? 7 : 1;
    corner_exhaust_credit(link, tclass, 1024, waiting);
    sync_at = link_sync_sent_at[link];
    starts = corner_link_starts[link];
    link_sync_class[link] = tclass;
    link_sync_grants[link] = 16;
    began = $realtime;
    while (link_sync_sent_at[link] == sync_at && $realtime - began < 20_000) #1;
    sync_at = link_sync_sent_at[link];
    while (corner_link_starts[link] == starts && $realtime - began < 20_000) #1;
    start_at = corner_link_start_at[link];
    $display("sync at zero: link %0d class %0d, sync of %0d at %0.1f ns, start word %0.1f ns later",
             link, tclass, link_sync_sent_value[link], sync_at, start_at - sync_at);
    if (corner_link_starts[link] == starts)
      tb_error($sformatf("sync at zero: class %0d frame not sent after the sync", tclass));
    else if (start_at - sync_at > LATENCY_TARGET_CYCLES * CORE_PERIOD_NS)
      tb_error($sformatf("sync at zero: class %0d frame started %0.1f ns after the sync", tclass,
                         start_at - sync_at));
    corner_read_credit(link, tclass, granted, consumed);
    if (granted != link_sync_sent_value[link])
      tb_error($sformatf("sync at zero: G %0d after a sync of %0d", granted,
                         link_sync_sent_value[link]));
    link_credit_hold[link] = 0;
    drain();
    #3000;
    corner_check_credit_rest(link, tclass, "sync at zero");
  end
endtask

function automatic int unsigned corner_pending_to(input int port);
  int unsigned count;
  count = 0;
  foreach (board.by_key[key]) if (board.by_key[key].out_port == port) count++;
  return count;
endfunction

// Keep a port's far end busy with frames to one destination. A link's far
// end takes its whole queue at once, so it is fed by what it holds. With a
// backlog limit, frames wait while that many copies to the destination are
// still on their way.
task automatic corner_feed(input int port, input int destination, input int unsigned min_length,
                           input int unsigned max_length, input realtime stop_at,
                           inout tb_frame sent[$], input int unsigned backlog = 0);
  int n;
  n = 0;
  while ($realtime < stop_at) begin
    tb_frame frame;
    while (backlog != 0 && corner_pending_to(destination) >= backlog && $realtime < stop_at) #20;
    frame = make_frame(port, station_mac(destination, n % 4), rand_range(min_length, max_length),
                       3'd1);
    void'(send(frame));
    sent.push_back(frame);
    n++;
    while ((port < NUM_LINKS ? tx_queue[port].size() != 0 || link_outstanding[port] > 40 :
            tx_queue[port].size() > 6) && $realtime < stop_at)
      #20;
  end
endtask

function automatic int unsigned corner_count_between(input tb_frame frames[$], input realtime from,
                                                     input realtime to);
  int unsigned count;
  count = 0;
  foreach (frames[i]) if (frames[i].t_last >= from && frames[i].t_last < to) count++;
  return count;
endfunction

// Every port receiving 65-byte frames at its full rate, the host as fast as
// the hub takes them. Links pass to the next link, uplink 9 to uplink 8,
// uplink 8 to the host and the host to uplink 9, all in a hold class.
task automatic test_cell_rate();
  localparam real LINK_FRAME_NS = 42 * 6.4;
  localparam real UPLINK_FRAME_NS = (65 + 24) * 0.8;
  tb_frame         sent           [NUM_PORTS][$];
  realtime         load_start;
  realtime         load_end;
  realtime         sweep_at       [$];
  longint unsigned sweeps;
  longint unsigned last_sweeps;
  real             total_cells;
  int unsigned     load_us;
  real             load_ns;

  // A sweep takes at most 0.2 ms, so 0.22 ms of load must see one end
  if (!$value$plusargs("load_us=%d", load_us)) load_us = 220;
  load_ns = real'(load_us) * 1000.0;
  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'h00, 8'h3F);
  learn_stations();
  load_start = $realtime + 5000.0;
  load_end = load_start + load_ns;
  stat_read(STAT_AUDIT_SWEEPS, last_sweeps);
  fork
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int port = p;
      automatic int destination;
      if (port < NUM_LINKS) destination = (port + 1) % NUM_LINKS;
      else if (port == UPLINK_PORT_BASE) destination = HOST_PORT;
      else if (port == UPLINK_PORT_BASE + 1) destination = UPLINK_PORT_BASE;
      else destination = UPLINK_PORT_BASE + 1;
      fork
        corner_feed(port, destination, 65, 65, load_end, sent[port]);
      join_none
    end
    while ($realtime < load_end) begin
      #5000;
      stat_read(STAT_AUDIT_SWEEPS, sweeps);
      if (sweeps != last_sweeps) sweep_at.push_back($realtime);
      last_sweeps = sweeps;
    end
  join
  drain();

  // Ingress rate of every port over the loaded time, after 5 us of start-up
  total_cells = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    int unsigned frames;
    real         rate;
    real         line;
    frames = corner_count_between(sent[p], load_start, load_end);
    rate = real'(frames) / (load_end - load_start);
    total_cells += 2.0 * rate;
    line = p < NUM_LINKS ? 1.0 / LINK_FRAME_NS : p < HOST_PORT ? 1.0 / UPLINK_FRAME_NS : 1.0 / 64.0;
    $display("cell rate: port %0d took %0d frames, %0.2f M frames/s, %0.1f%% of its rate", p,
             frames, rate * 1000.0, 100.0 * rate / line);
  end
  $display("cell rate: %0.1f M cells/s written, %0.1f%% of the %0.1f M cell slots",
           total_cells * 1000.0, 100.0 * total_cells * CORE_PERIOD_NS * 2.0,
           1000.0 / (2.0 * CORE_PERIOD_NS));

  // No drop of any kind, and no link frame refused for room
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int r = 1; r < NUM_DROP_REASONS; r++) begin
      longint unsigned value;
      drop_reason_e    reason;
      reason = drop_reason_e'(r);
      stat_read(stat_index(p, STAT_DROP_BASE + r), value);
      if (value != 0)
        tb_error($sformatf("cell rate: port %0d counts %0d drops of %s", p, value, reason.name()));
    end
    if (p < NUM_LINKS) check_link_counter(p, STAT_NAKS_SENT, 0, "naks sent");
  end

  // The audit keeps sweeping under load, each sweep within 0.2 ms
  $display("cell rate: %0d audit sweeps ended during %0d us of load", sweep_at.size(), load_us);
  sweep_at.push_front(load_start - 5000.0);
  sweep_at.push_back(load_end);
  for (int i = 1; i < sweep_at.size(); i++)
    if (sweep_at[i] - sweep_at[i-1] > 205_000.0)
      tb_error($sformatf("cell rate: no audit sweep ended in %0.1f us under load",
                         (sweep_at[i] - sweep_at[i-1]) / 1000.0));
endtask

// A steady backlog of short packets toward a link whose endpoint also sends
// without pause. Acks and credit must keep flowing, so neither side replays
// on its timer and the link never re-syncs.
task automatic test_short_backlog();
  localparam real LOAD_NS = 120_000.0;
  int              link;
  tb_frame         toward        [$];
  tb_frame         from_link     [$];
  tb_frame         unused        [$];
  realtime         load_end;
  int unsigned     resyncs;
  int unsigned     replays;
  int unsigned     thin_samples;
  int unsigned     starved;
  longint unsigned ups_before;
  link = rand_range(0, NUM_LINKS - 1);
  learn_stations();
  resyncs = link_resyncs[link];
  replays = link_replays[link];
  stat_read(stat_index(link, STAT_LINK_UPS), ups_before);
  load_end = $realtime + LOAD_NS;
  thin_samples = 0;
  fork
    corner_feed(UPLINK_PORT_BASE, link, 60, 256, load_end, toward, 16);
    corner_feed(UPLINK_PORT_BASE + 1, link, 60, 256, load_end, toward, 16);
    corner_feed(link, UPLINK_PORT_BASE + link % 2, 60, 256, load_end, from_link);
    begin
      #20_000;
      corner_block_gap = 0;
      corner_block_last = 0;
      corner_block_link = link;
      starved = link_credit_starved[link];
      while ($realtime < load_end - 5000.0) begin
        int pending;
        #5000;
        pending = 0;
        foreach (board.by_key[key]) if (board.by_key[key].out_port == link) pending++;
        if (pending < 4) thin_samples++;
      end
      corner_block_link = -1;
      starved = link_credit_starved[link] - starved;
    end
  join
  drain();
  $display("short backlog: link %0d, widest gap between blocks %0.1f ns (%0.0f words)", link,
           corner_block_gap, corner_block_gap / 6.4);
  if (thin_samples != 0)
    tb_error($sformatf("short backlog: queue toward link %0d thin in %0d samples", link,
                       thin_samples));
  // A grant is pending within one pass over the links and classes after
  // the cells are freed and then waits at most 138 words, far less than the
  // endpoint's credit window lasts, so the endpoint never waits for credit
  $display("short backlog: endpoint waited %0d link clocks for credit", starved);
  if (starved != 0)
    tb_error($sformatf("short backlog: endpoint waited %0.1f us for credit", starved * 6.4 / 1000.0));
  if (link_resyncs[link] != resyncs) tb_error("short backlog: the endpoint re-synced");
  if (link_replays[link] != replays) tb_error("short backlog: the endpoint replayed");
  check_link_counter(link, STAT_LINK_UPS, ups_before, "link up events");
  check_link_counter(link, STAT_TIMER_REPLAYS, 0, "timer replays");
  check_link_counter(link, STAT_NAKS_SENT, 0, "naks sent");

  // A block becomes pending at the latest one endpoint link frame (134
  // words) after the last, and then waits at most 138 words
  if (corner_block_gap > (4 + 134 + 138) * 6.4 + 6.4)
    tb_error($sformatf("short backlog: %0.0f words between control blocks", corner_block_gap / 6.4));
endtask

// Protocol model directed cases, driven from the endpoint side

localparam int STAT_UNACKED_DROPPED = 13;
localparam int STAT_PROTOCOL_ERRORS = 14;

task automatic model_case_prepare(input int link);
  learn_stations();
  drain();
  port_disturbed[link] = 0;
endtask

task automatic model_case_disturb(input int link);
  drop_counts_exact = 0;
  check_tx_stats = 0;
  link_expect_resync = 1;
  allowed_errors |= 32'(1) << ERR_PORT_DOWN;
  port_disturbed[link] = 1;
  board.make_port_optional(link);
endtask

task automatic wait_sync_sent(input int link, input realtime previous);
  realtime began;
  began = $realtime;
  while (link_sync_sent_at[link] == previous && $realtime - began < 20_000) #10;
  if (link_sync_sent_at[link] == previous) tb_error($sformatf("link %0d sent no sync", link));
  #1000;
endtask

task automatic check_credit_in_hand(input int link, input int tclass, input int expected,
                                    input string what);
  logic [15:0] granted;
  logic [15:0] consumed;
  corner_read_credit(link, tclass, granted, consumed);
  $display("%s: link %0d class %0d G %0d C %0d, %0d in hand", what, link, tclass, granted,
           consumed, 16'(granted - consumed));
  if (16'(granted - consumed) > 16'(link_rx_space[link]))
    tb_error($sformatf("%s: %0d credits in hand above the space of %0d", what,
                       16'(granted - consumed), link_rx_space[link]));
  if (expected >= 0 && 16'(granted - consumed) != 16'(expected))
    tb_error($sformatf("%s: %0d credits in hand, expected %0d", what, 16'(granted - consumed),
                       expected));
endtask

// 1: a grant carried by the sync alone, then a stale return after a sync
task automatic test_model_case1();
  int          link;
  int          tclass;
  logic [15:0] granted;
  logic [15:0] consumed;
  logic [31:0] status;
  realtime     previous;
  link = rand_range(0, NUM_LINKS - 1);
  tclass = 2;
  allowed_errors = 32'(1) << ERR_CREDIT_OVER;
  model_case_prepare(link);
  for (int round = 0; round < 2; round++) begin
    link_credit_hold[link] = 1;
    void'(send(make_frame(UPLINK_PORT_BASE, station_mac(link, 0), 128, 3'(tclass))));
    drain();
    #2000;
    check_credit_in_hand(link, tclass, link_rx_space[link] - 2, "model case 1");
    previous = link_sync_sent_at[link];
    link_stale_credit[link] = round == 1;
    link_sync_class[link] = tclass;
    link_sync_grants[link] = 2;
    wait_sync_sent(link, previous);
    #2000;
    corner_read_credit(link, tclass, granted, consumed);
    reg_read(REG_ERR_STATUS, status);
    if (round == 0) begin
      if (granted != link_sync_sent_value[link])
        tb_error($sformatf("model case 1: G %0d after a sync of %0d", granted,
                           link_sync_sent_value[link]));
      if (status[ERR_CREDIT_OVER]) tb_error("model case 1: credit over-return on a plain sync");
    end else begin
      if (!status[ERR_CREDIT_OVER]) tb_error("model case 1: stale return not reported");
    end
    check_credit_in_hand(link, tclass, link_rx_space[link], "model case 1");
    link_stale_credit[link] = 0;
    link_credit_hold[link] = 0;
  end
  corner_check_first_error(ERR_CREDIT_OVER, "model case 1");
endtask

// 2: the endpoint restarts while the hub holds unacked link frames
task automatic test_model_case2();
  int              link;
  tb_frame         frame;
  longint unsigned unacked[2];
  longint unsigned port_down[2];
  realtime         reset_at;
  link = rand_range(0, NUM_LINKS - 1);
  model_case_prepare(link);
  stat_read(stat_index(link, STAT_UNACKED_DROPPED), unacked[0]);
  stat_read(stat_index(link, STAT_DROP_BASE + DROP_PORT_DOWN), port_down[0]);
  link_drop_ack_pct[link] = 100;
  frame = make_frame(UPLINK_PORT_BASE, station_mac(link, 0), 1518, 3'd1);
  void'(send(frame));
  while (!egress_start.exists({32'(link), frame.id})) #10;
  model_case_disturb(link);
  reset_at = $realtime;
  link_endpoint_reset[link] = 1;
  link_drop_ack_pct[link] = 0;
  #2000;
  wait_ports_up();
  #5000;
  stat_read(stat_index(link, STAT_UNACKED_DROPPED), unacked[1]);
  stat_read(stat_index(link, STAT_DROP_BASE + DROP_PORT_DOWN), port_down[1]);
  $display("model case 2: link %0d dropped %0d unacked link frames, %0d port-down copies", link,
           unacked[1] - unacked[0], port_down[1] - port_down[0]);
  if (unacked[1] - unacked[0] != 6)
    tb_error($sformatf("model case 2: %0d unacked link frames counted, 6 were outstanding",
                       unacked[1] - unacked[0]));
  if (port_down[1] - port_down[0] != 1)
    tb_error($sformatf("model case 2: %0d port-down drops for the copy that lost its link frames",
                       port_down[1] - port_down[0]));
  for (int i = 0; i < link_init_tx[link].size(); i++)
    if (link_init_tx_at[link][i] > reset_at && link_init_tx[link][i].flag)
      tb_error("model case 2: the endpoint offered kept state after its reset");

  // Every count restarts at zero, so the hub holds exactly the space again
  for (int c = 0; c < NUM_CLASSES; c++) begin
    logic [15:0] granted;
    logic [15:0] consumed;
    corner_read_credit(link, c, granted, consumed);
    if (consumed != 0 || granted != 16'(link_rx_space[link]))
      tb_error($sformatf("model case 2: class %0d G %0d C %0d after the restart", c, granted,
                         consumed));
  end
  port_disturbed[link] = 0;
  void'(send(make_frame(UPLINK_PORT_BASE, station_mac(link, 1), 300, 3'd1)));
  void'(send(make_frame(link, station_mac(UPLINK_PORT_BASE, 1), 300, 3'd1)));
endtask

// 3: the hub re-syncs at its replay limit, and the link is lost after the
// hub went up but before the endpoint took its acknowledge
task automatic test_model_case3();
  int              link;
  longint unsigned ups[2];
  logic [31:0]     status;
  realtime         began;
  realtime         back_at;
  int unsigned     resyncs;
  link = rand_range(0, NUM_LINKS - 1);
  model_case_prepare(link);
  model_case_disturb(link);
  allowed_errors |= 32'(1) << ERR_REPLAY_LIMIT;
  link_restart_rule[link] = 1;
  link_ignore_init_acks[link] = 1;
  link_nak_all[link] = 1;
  stat_read(stat_index(link, STAT_LINK_UPS), ups[0]);
  void'(send(make_frame(UPLINK_PORT_BASE, station_mac(link, 0), 300, 3'd1)));
  began = $realtime;
  do begin
    #2000;
    reg_read(REG_ERR_STATUS, status);
  end while (!status[ERR_REPLAY_LIMIT] && $realtime - began < 200_000);
  link_nak_all[link] = 0;
  if (!status[ERR_REPLAY_LIMIT]) tb_error("model case 3: replay limit not reached");
  resyncs = link_resyncs[link];
  reg_write(REG_ERR_FIRST, 32'h8000_0000);
  reg_write(REG_ERR_STATUS, 32'(1) << ERR_REPLAY_LIMIT);
  began = $realtime;
  do begin
    #500;
    stat_read(stat_index(link, STAT_LINK_UPS), ups[1]);
  end while (ups[1] == ups[0] && $realtime - began < 100_000);
  if (ups[1] == ups[0]) tb_error("model case 3: the hub did not go up after its re-sync");
  if (link_resyncs[link] != resyncs) tb_error("model case 3: the endpoint went up too early");
  link_pcs_up[link] = 0;
  #1000;
  link_ignore_init_acks[link] = 0;
  back_at = $realtime;
  link_pcs_up[link] = 1;
  wait_ports_up();
  #20_000;
  for (int i = 0; i < link_init_tx[link].size(); i++)
    if (link_init_tx_at[link][i] > back_at && link_init_tx[link][i].flag)
      tb_error("model case 3: the endpoint offered kept state in the new epoch");
  reg_read(REG_ERR_STATUS, status);
  if (status[ERR_REPLAY_LIMIT]) tb_error("model case 3: replay limit raised again after the cut");
  check_link_counter(link, STAT_PROTOCOL_ERRORS, 0, "protocol errors");
  port_disturbed[link] = 0;
  void'(send(make_frame(UPLINK_PORT_BASE, station_mac(link, 1), 300, 3'd1)));
  void'(send(make_frame(link, station_mac(UPLINK_PORT_BASE, 1), 300, 3'd1)));
endtask

// 4: the endpoint misses the hub's acknowledges and keeps asking
task automatic test_model_case4();
  int              link;
  longint unsigned ups[2];
  realtime         began;
  realtime         hub_up_at;
  realtime         both_up_at;
  int unsigned     answered;
  int unsigned     asked;
  link = rand_range(0, NUM_LINKS - 1);
  model_case_prepare(link);
  model_case_disturb(link);
  stat_read(stat_index(link, STAT_LINK_UPS), ups[0]);
  link_ignore_init_acks[link] = 1;
  link_pcs_up[link] = 0;
  #1000;
  link_pcs_up[link] = 1;
  began = $realtime;
  do begin
    #500;
    stat_read(stat_index(link, STAT_LINK_UPS), ups[1]);
  end while (ups[1] == ups[0] && $realtime - began < 100_000);
  hub_up_at = $realtime;
  if (ups[1] == ups[0]) tb_error("model case 4: the hub did not go up");

  // Three repeated requests, each answered
  #20_000;
  asked = 0;
  answered = 0;
  for (int i = 0; i < link_init_tx[link].size(); i++) begin
    realtime sent_at;
    sent_at = link_init_tx_at[link][i];
    if (sent_at < hub_up_at || link_init_tx[link][i].aux[1]) continue;
    asked++;
    for (int k = 0; k < link_init_rx[link].size(); k++)
      if (link_init_rx_at[link][k] > sent_at &&
          link_init_rx_at[link][k] < sent_at + (138 + 4) * 6.4 + 1000.0 &&
          link_init_rx[link][k].aux[0]) begin
        answered++;
        break;
      end
  end
  $display("model case 4: %0d endpoint requests after the hub went up, %0d answered", asked,
           answered);
  if (asked < 2) tb_error("model case 4: the endpoint did not keep asking");
  if (answered != asked) tb_error("model case 4: the hub left a request unanswered");
  link_ignore_init_acks[link] = 0;
  wait_ports_up();
  both_up_at = $realtime;
  #30_000;
  for (int i = 0; i < link_init_rx_at[link].size(); i++)
    if (link_init_rx_at[link][i] > both_up_at + 1000.0)
      tb_error($sformatf("model case 4: hub CB_INIT at %0.1f ns with both ends up",
                         link_init_rx_at[link][i]));
  for (int i = 0; i < link_init_tx_at[link].size(); i++)
    if (link_init_tx_at[link][i] > both_up_at + 1000.0)
      tb_error($sformatf("model case 4: endpoint CB_INIT at %0.1f ns with both ends up",
                         link_init_tx_at[link][i]));
  port_disturbed[link] = 0;
  void'(send(make_frame(UPLINK_PORT_BASE, station_mac(link, 1), 300, 3'd1)));
  void'(send(make_frame(link, station_mac(UPLINK_PORT_BASE, 1), 300, 3'd1)));
endtask

// 5: two credits in hand, a 1-cell and a 2-cell packet waiting
task automatic test_model_case5();
  int      link;
  int      tclass;
  tb_frame short_frame;
  tb_frame long_frame;
  realtime previous;
  link = rand_range(0, NUM_LINKS - 1);
  tclass = 3;
  model_case_prepare(link);
  link_credit_hold[link] = 1;
  for (int n = 0; n < link_rx_space[link] / 2; n++)
    void'(send(make_frame(UPLINK_PORT_BASE, station_mac(link, n % 4), 128, 3'(tclass))));
  drain();
  #2000;
  check_credit_in_hand(link, tclass, 0, "model case 5");
  short_frame = make_frame(UPLINK_PORT_BASE, station_mac(link, 0), 60, 3'(tclass));
  long_frame = make_frame(UPLINK_PORT_BASE, station_mac(link, 1), 128, 3'(tclass));
  void'(send(short_frame));
  void'(send(long_frame));
  #3000;
  previous = link_sync_sent_at[link];
  link_sync_class[link] = tclass;
  link_sync_grants[link] = 2;
  wait_sync_sent(link, previous);
  #10_000;
  if (!egress_start.exists({32'(link), short_frame.id}))
    tb_error("model case 5: the 1-cell packet was not sent on two credits");
  if (egress_start.exists({32'(link), long_frame.id}))
    tb_error("model case 5: the 2-cell packet was sent on the one credit left");
  check_credit_in_hand(link, tclass, 1, "model case 5");
  link_credit_hold[link] = 0;
endtask

// 6: during a timer replay the endpoint acks the frame at the replay
// pointer and the one after it
task automatic test_model_case6();
  int              link;
  tb_frame         frame;
  longint unsigned replays[2];
  realtime         began;
  link = rand_range(0, NUM_LINKS - 1);
  model_case_prepare(link);
  stat_read(stat_index(link, STAT_TIMER_REPLAYS), replays[0]);
  link_drop_ack_pct[link] = 100;
  frame = make_frame(UPLINK_PORT_BASE, station_mac(link, 0), 1518, 3'd1);
  void'(send(frame));
  while (!egress_start.exists({32'(link), frame.id})) #10;
  link_ack_ahead_at[link] = 0;
  link_acked_resent[link] = 0;
  link_after_ack_ahead[link] = 0;
  link_ack_ahead[link] = 1;
  began = $realtime;
  while (link_ack_ahead_at[link] == 0 && $realtime - began < 30_000) #10;
  if (link_ack_ahead_at[link] == 0) tb_error("model case 6: no replay seen");
  #2000;
  link_drop_ack_pct[link] = 0;
  drain();
  #10_000;
  stat_read(stat_index(link, STAT_TIMER_REPLAYS), replays[1]);
  $display("model case 6: ack of %0d, %0d later frames replayed, %0d acked frames resent, %0d timer replays",
           link_ack_ahead_seq[link], link_after_ack_ahead[link], link_acked_resent[link],
           replays[1] - replays[0]);
  if (link_acked_resent[link] != 0)
    tb_error($sformatf("model case 6: link frame %0d resent after its ack", link_ack_ahead_seq[link]));
  if (link_after_ack_ahead[link] == 0)
    tb_error("model case 6: the replay did not continue after the acknowledged frames");
  if (replays[1] == replays[0]) tb_error("model case 6: no timer replay counted");
  link_ack_ahead_at[link] = 0;
endtask

// 9: a lost ack, then a timer replay of a frame the endpoint holds
task automatic test_model_case9();
  int              link;
  longint unsigned replays[2];
  longint unsigned resent[2];
  longint unsigned ups[2];
  int unsigned     duplicates;
  logic [31:0]     status;
  link = rand_range(0, NUM_LINKS - 1);
  model_case_prepare(link);
  #2000;
  stat_read(stat_index(link, STAT_TIMER_REPLAYS), replays[0]);
  stat_read(stat_index(link, STAT_FRAMES_RESENT), resent[0]);
  stat_read(stat_index(link, STAT_LINK_UPS), ups[0]);
  duplicates = link_resent_seen[link];
  link_drop_acks[link] = 1;
  void'(send(make_frame(UPLINK_PORT_BASE, station_mac(link, 0), 200, 3'd1)));
  drain();
  #15_000;
  stat_read(stat_index(link, STAT_TIMER_REPLAYS), replays[1]);
  stat_read(stat_index(link, STAT_FRAMES_RESENT), resent[1]);
  stat_read(stat_index(link, STAT_LINK_UPS), ups[1]);
  $display("model case 9: %0d timer replays, %0d link frames resent, %0d duplicates discarded",
           replays[1] - replays[0], resent[1] - resent[0], link_resent_seen[link] - duplicates);
  if (link_drop_acks[link] != 0) tb_error("model case 9: the ack was never dropped");
  if (replays[1] - replays[0] != 1 || resent[1] - resent[0] != 1)
    tb_error("model case 9: expected exactly one timer replay of one link frame");
  if (link_resent_seen[link] - duplicates != 1)
    tb_error("model case 9: the endpoint did not see exactly one duplicate");
  if (ups[1] != ups[0]) tb_error("model case 9: the link re-synced");
  reg_read(REG_ERR_STATUS, status);
  if (status[ERR_REPLAY_LIMIT]) tb_error("model case 9: replay limit reached");
endtask

// 10: reset of the hub's link domain with frames outstanding both ways
task automatic test_model_case10();
  int          link;
  tb_frame     toward[$];
  tb_frame     from_link[$];
  realtime     reset_at;
  bit          first_seen;
  link = rand_range(0, NUM_LINKS - 1);
  model_case_prepare(link);
  fork
    corner_feed(UPLINK_PORT_BASE, link, 60, 1518, $realtime + 20_000, toward);
    corner_feed(link, UPLINK_PORT_BASE + 1, 60, 1518, $realtime + 20_000, from_link);
    begin
      #10_000;
      model_case_disturb(link);
      link_drop_ack_pct[link] = 100;
      #1500;
      reset_at = $realtime;
      link_rst_n[link] = 0;
      #(rand_range(1000, 3000));
      link_rst_n[link] = 1;
      link_drop_ack_pct[link] = 0;
    end
  join
  wait_ports_up();
  #5000;
  first_seen = 0;
  for (int i = 0; i < link_init_rx[link].size(); i++) begin
    if (link_init_rx_at[link][i] < reset_at) continue;
    $display("model case 10: first hub CB_INIT after the reset: epoch %0d, aux %02x, flag %0d",
             link_init_rx[link][i].value[15:12], link_init_rx[link][i].aux,
             link_init_rx[link][i].flag);
    if (link_init_rx[link][i].value[15:12] != 4'd1 || link_init_rx[link][i].aux[0] ||
        link_init_rx[link][i].flag)
      tb_error("model case 10: the hub's first CB_INIT after its reset is not a request of epoch 1 without state");
    first_seen = 1;
    break;
  end
  if (!first_seen) tb_error("model case 10: no CB_INIT from the hub after its reset");
  check_link_counter(link, STAT_PROTOCOL_ERRORS, 0, "protocol errors");
  drain();
  port_disturbed[link] = 0;
  void'(send(make_frame(UPLINK_PORT_BASE, station_mac(link, 1), 300, 3'd1)));
  void'(send(make_frame(link, station_mac(UPLINK_PORT_BASE, 1), 300, 3'd1)));
endtask

// 11: the endpoint repeats an acknowledge of hub epoch 1 across a reset of
// the hub's link domain, which restarts at epoch 1
task automatic test_model_case11();
  int              link;
  realtime         release_at;
  longint unsigned ups[2];
  link = rand_range(0, NUM_LINKS - 1);
  model_case_prepare(link);
  model_case_disturb(link);
  stat_read(stat_index(link, STAT_LINK_UPS), ups[0]);
  link_rst_n[link] = 0;
  #200;
  link_reinit_seen[link] = 1;
  #(rand_range(1000, 3000));
  release_at = $realtime;
  link_rst_n[link] = 1;
  wait_ports_up();
  #5000;
  stat_read(stat_index(link, STAT_LINK_UPS), ups[1]);
  for (int i = 0; i < link_init_tx[link].size(); i++) begin
    if (link_init_tx_at[link][i] < release_at) continue;
    if (!link_init_tx[link][i].aux[0] || link_init_tx[link][i].aux[7:4] != 4'd1)
      $display("model case 11: note, the endpoint's first block after the reset was not an acknowledge of epoch 1");
    break;
  end
  for (int i = 0; i < link_init_rx[link].size(); i++)
    if (link_init_rx_at[link][i] > release_at && link_init_rx[link][i].value[15:12] == 4'd1 &&
        link_init_rx[link][i].aux[1])
      tb_error("model case 11: the hub went up in epoch 1 on a stale acknowledge");
  $display("model case 11: endpoint went up with hub epoch %0d, %0d hub up events",
           link_up_peer_epoch[link], ups[1] - ups[0]);
  if (link_up_peer_epoch[link] != 4'd2)
    tb_error($sformatf("model case 11: handshake completed in hub epoch %0d, expected 2",
                       link_up_peer_epoch[link]));
  if (ups[1] - ups[0] != 1)
    tb_error($sformatf("model case 11: %0d hub up events, expected 1", ups[1] - ups[0]));
  check_link_counter(link, STAT_PROTOCOL_ERRORS, 0, "protocol errors");
  port_disturbed[link] = 0;
  void'(send(make_frame(UPLINK_PORT_BASE, station_mac(link, 1), 300, 3'd1)));
  void'(send(make_frame(link, station_mac(UPLINK_PORT_BASE, 1), 300, 3'd1)));
endtask

// Replay RAM damage on one link. Each word holds 64 data bits and their
// check bits, and a link frame's payload is stored from byte 0 up in
// little-endian words. We flip two bits of every word that holds a frame's
// first eight payload bytes, which may also hit older copies in free space.
localparam int REPLAY_LINK = 2;
localparam int REPLAY_WORDS = 512;

task automatic replay_damage_payload(input bytes_t head, output bit found);
  logic [63:0] little;
  for (int i = 0; i < 8; i++) little[8*i+:8] = head[4+i];
  found = 0;
  for (int address = 0; address < REPLAY_WORDS; address++) begin
    if (u_hub.g_link[REPLAY_LINK].u_link.u_replay.u_ram.g_flops.mem[address][63:0] === little)
    begin
      u_hub.g_link[REPLAY_LINK].u_link.u_replay.u_ram.g_flops.mem[address][0] ^= 1'b1;
      u_hub.g_link[REPLAY_LINK].u_link.u_replay.u_ram.g_flops.mem[address][1] ^= 1'b1;
      $display("%t replay RAM: double-bit error placed in word %0d of link %0d", $realtime,
               address, REPLAY_LINK);
      found = 1;
    end
  end
endtask

// 7 and 8: an uncorrectable replay RAM word in the first link frame of a
// three-fragment preemptable packet. The replay timer is cut to 300 ns so
// that it expires inside that first link frame, before the second one.
task automatic test_model_replay_ecc(input bit accepted);
  int              link;
  tb_frame         frame;
  copy_c           copies        [$];
  int unsigned     heads;
  int unsigned     resent;
  int unsigned     aborts;
  int unsigned     zero_aborts;
  longint unsigned ups[2];
  realtime         began;
  bit              found;
  link_hdr_t       hdr;
  string           what;
  int unsigned     ended[NUM_PORTS];
  link = REPLAY_LINK;
  what = $sformatf("model case %0d", accepted ? 7 : 8);
  allowed_errors = 32'(1) << ERR_REPLAY_ECC;
  check_tx_stats = 0;
  foreach (ended[p]) ended[p] = 0;
  ended[link] = 1;
  model_case_prepare(link);
  link_orphans_after_abort[link] = 1;
  stat_read(stat_index(link, STAT_LINK_UPS), ups[0]);
  resent = link_resent_seen[link];
  aborts = link_aborts[link];
  zero_aborts = link_zero_aborts[link];
  heads = link_rx_heads[link];
  reg_write(REG_REPLAY_CFG, 32'h0008_012C);
  if (accepted) link_drop_ack_pct[link] = 100;
  else link_fake_naks[link] = 1;

  // The copy must end aborted, so the scoreboard expects none
  frame = make_frame(UPLINK_PORT_BASE, station_mac(link, 0), 600, 3'd1);
  void'(model.predict(frame, copies));
  tx_queue[frame.in_port].push_back(frame);

  began = $realtime;
  while (link_rx_heads[link] == heads && $realtime - began < 20_000) #1;
  hdr = link_hdr_t'({link_rx_head[link][0], link_rx_head[link][1], link_rx_head[link][2],
                     link_rx_head[link][3]});
  if (link_rx_heads[link] == heads || !hdr.first || hdr.express) begin
    tb_error($sformatf("%s: first link frame of the packet not seen", what));
  end else begin
    replay_damage_payload(link_rx_head[link], found);
    if (!found) tb_error($sformatf("%s: first link frame not found in the replay RAM", what));
  end
  while (link_zero_aborts[link] == zero_aborts && $realtime - began < 30_000) #10;
  link_drop_ack_pct[link] = 0;
  drain();
  #10_000;
  reg_write(REG_REPLAY_CFG, 32'h0008_1770);
  stat_read(stat_index(link, STAT_LINK_UPS), ups[1]);

  $display("%s: %0d substitute frames, %0d packets aborted, %0d duplicates", what,
           link_zero_aborts[link] - zero_aborts, link_aborts[link] - aborts,
           link_resent_seen[link] - resent);
  if (link_zero_aborts[link] == zero_aborts)
    tb_error($sformatf("%s: no K_ABORT substitute with zero payload seen", what));
  if (accepted && !corner_link_aborted(link, frame.id))
    tb_error($sformatf("%s: the packet was not ended by an abort", what));
  if (!accepted && link_aborts[link] == aborts)
    tb_error($sformatf("%s: the endpoint dropped no packet", what));
  if (ups[1] != ups[0]) tb_error($sformatf("%s: the link re-synced", what));
  begin
    logic [31:0] index;
    reg_read(REG_ERR_FIRST_INDEX, index);
    if (index[11:0] != hdr.seq)
      tb_error($sformatf("%s: ERR_FIRST_INDEX %0d, damaged link frame %0d", what, index[15:0],
                         hdr.seq));
  end
  corner_check_first_error(ERR_REPLAY_ECC, what);
  corner_check_credit_rest(link, 1, what);
  void'(send(make_frame(UPLINK_PORT_BASE, station_mac(link, 1), 600, 3'd1)));
  drain();
  corner_check_tx_counters(ended);
endtask

// As model case 7, with a 1,518-byte packet whose cells are also damaged
// once its first link frame has reached the endpoint, so the copy is both
// poisoned and replaced while it is still being sent. It is counted once at
// the link, as a poisoned copy or as a replaced copy.
task automatic test_poison_replaced();
  localparam int STAT_REPLACED = 20;
  int              link;
  tb_frame         frame;
  copy_c           copies       [$];
  int unsigned     heads;
  int unsigned     zero_aborts;
  longint unsigned poison_drops [2];
  longint unsigned replaced     [2];
  longint unsigned counted;
  realtime         began;
  bit              found;
  link_hdr_t       hdr;
  link = REPLAY_LINK;
  allowed_errors = (32'(1) << ERR_REPLAY_ECC) | (32'(1) << ERR_CELL_ECC);
  check_tx_stats = 0;
  drop_counts_exact = 0;
  model_case_prepare(link);
  link_orphans_after_abort[link] = 1;
  stat_read(stat_index(link, STAT_DROP_BASE + DROP_POISON), poison_drops[0]);
  stat_read(stat_index(link, STAT_REPLACED), replaced[0]);
  zero_aborts = link_zero_aborts[link];
  heads = link_rx_heads[link];
  reg_write(REG_REPLAY_CFG, 32'h0008_012C);
  link_drop_ack_pct[link] = 100;

  frame = make_frame(UPLINK_PORT_BASE, station_mac(link, 0), 1518, 3'd1);
  void'(model.predict(frame, copies));
  tx_queue[frame.in_port].push_back(frame);

  began = $realtime;
  while (link_rx_heads[link] == heads && $realtime - began < 20_000) #1;
  hdr = link_hdr_t'({link_rx_head[link][0], link_rx_head[link][1], link_rx_head[link][2],
                     link_rx_head[link][3]});
  if (link_rx_heads[link] == heads || !hdr.first || hdr.express) begin
    tb_error("poison replaced: first link frame of the packet not seen");
  end else begin
    replay_damage_payload(link_rx_head[link], found);
    if (!found) tb_error("poison replaced: first link frame not found in the replay RAM");
    corner_damage_cells(1);
  end
  while (link_zero_aborts[link] == zero_aborts && $realtime - began < 30_000) #10;
  link_drop_ack_pct[link] = 0;
  drain();
  #10_000;
  reg_write(REG_REPLAY_CFG, 32'h0008_1770);
  check_free_lists();

  stat_read(stat_index(link, STAT_DROP_BASE + DROP_POISON), poison_drops[1]);
  stat_read(stat_index(link, STAT_REPLACED), replaced[1]);
  counted = (poison_drops[1] - poison_drops[0]) + (replaced[1] - replaced[0]);
  $display("poison replaced: link %0d counts %0d poisoned and %0d replaced", link,
           poison_drops[1] - poison_drops[0], replaced[1] - replaced[0]);
  if (link_zero_aborts[link] == zero_aborts)
    tb_error("poison replaced: no K_ABORT substitute with zero payload seen");
  if (counted != 1)
    tb_error($sformatf("poison replaced: link %0d counts the copy %0d times", link, counted));
endtask

// One fork per test, as in run_test
task automatic run_corner_test(input string name, output bit found);
  found = 1;
  case (name)
    "cell_ecc_double": fork
      test_cell_ecc(1);
    join
    "cell_ecc_single": fork
      test_cell_ecc(0);
    join
    "poison_link_down": fork
      test_poison_link_down();
    join
    "poison_replaced": fork
      test_poison_replaced();
    join
    "nak_cut_fragment": fork
      test_nak_cut_fragment();
    join
    "swap_guard": fork
      test_swap_guard();
    join
    "sync_at_zero": fork
      test_sync_at_zero();
    join
    "cell_rate": fork
      test_cell_rate();
    join
    "short_backlog": fork
      test_short_backlog();
    join
    "model_case1": fork
      test_model_case1();
    join
    "model_case2": fork
      test_model_case2();
    join
    "model_case3": fork
      test_model_case3();
    join
    "model_case4": fork
      test_model_case4();
    join
    "model_case5": fork
      test_model_case5();
    join
    "model_case6": fork
      test_model_case6();
    join
    "model_case7": fork
      test_model_replay_ecc(1);
    join
    "model_case8": fork
      test_model_replay_ecc(0);
    join
    "model_case9": fork
      test_model_case9();
    join
    "model_case10": fork
      test_model_case10();
    join
    "model_case11": fork
      test_model_case11();
    join
    default: found = 0;
  endcase
endtask
