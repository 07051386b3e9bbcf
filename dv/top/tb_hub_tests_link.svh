// Endpoint link preemption, holds and stamps

// One gate list entry of the admin bank
task automatic gcl_entry(input int port, input int bank, input int index, input logic [7:0] gates,
                         input int unsigned op, input int unsigned interval_ns);
  reg_write(WIN_GCL + WIN_DATA0, {22'h0, 2'(op), gates});
  reg_write(WIN_GCL + WIN_DATA0 + 4, interval_ns);
  window_command(WIN_GCL, OP_WRITE, (port << 9) | (bank << 8) | index);
endtask

// A hold 500 ns ahead of an express window on link 2, released 1 us after
// the window opens. Preemptable class 0 keeps the link busy with 600-byte
// frames, short enough to wait out the hold inside their windows, and one
// express class 7 frame waits for each window. We measure on the wire where
// the preemptable stream stops and where the express frame starts.
task automatic test_hold_timing();
  localparam int LINK = 2;
  localparam int unsigned CYCLE_NS = 20_000;
  localparam int unsigned HOLD_AT_NS = 8_000;
  localparam int unsigned WINDOW_AT_NS = 8_500;
  localparam int unsigned RELEASE_AT_NS = 9_500;
  localparam int unsigned CYCLES = 6;
  // Tail of a cut link frame: 64 payload bytes, CRC and terminator, 35 words
  localparam real CUT_NS = 224.0;
  localparam real CLOCK_NS = 6.4;
  logic [31:0] data;
  logic [31:0] now_ns;
  int          bank;
  real         first_cycle;
  int unsigned checked_stops;
  int unsigned checked_starts;
  real         worst_stop;
  real         worst_start;

  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'h80, 8'h00);
  learn_stations();
  ptp_calibrate();

  // Class 7 open only in its window, every preemptable class always open
  reg_read(gcl_reg(LINK, GCL_CTRL), data);
  bank = data[4] ? 0 : 1;
  gcl_entry(LINK, bank, 0, 8'h7F, 0, HOLD_AT_NS);
  gcl_entry(LINK, bank, 1, 8'h7F, 1, WINDOW_AT_NS - HOLD_AT_NS);
  gcl_entry(LINK, bank, 2, 8'hFF, 0, RELEASE_AT_NS - WINDOW_AT_NS);
  gcl_entry(LINK, bank, 3, 8'h7F, 2, CYCLE_NS - RELEASE_AT_NS);
  reg_write(gcl_reg(LINK, GCL_ADMIN_LEN), 4);
  reg_write(gcl_reg(LINK, GCL_ADMIN_BASE_NS), 0);
  reg_write(gcl_reg(LINK, GCL_ADMIN_BASE_SEC), 0);
  reg_write(gcl_reg(LINK, GCL_ADMIN_CYCLE), CYCLE_NS);
  reg_write(gcl_reg(LINK, GCL_GUARD), 0);
  reg_read(REG_TIME_NS, now_ns);
  reg_write(gcl_reg(LINK, GCL_SWAP_NS), now_ns + 20_000);
  reg_write(gcl_reg(LINK, GCL_SWAP_SEC), 0);
  reg_write(gcl_reg(LINK, GCL_CTRL), 32'h3);
  do reg_read(gcl_reg(LINK, GCL_CTRL), data); while (data[1]);

  // Start two cycles on, so the list runs and the walker has seen it
  first_cycle = CYCLE_NS * ($floor(ptp_at($realtime) / CYCLE_NS) + 2);
  g_link[LINK].u_bfm.frame_log.delete();
  g_link[LINK].u_bfm.frame_log_on = 1;
  fork
    begin
      #(first_cycle - 2_000.0 - ptp_at($realtime));
      while (ptp_at($realtime) < first_cycle + CYCLES * CYCLE_NS) begin
        tb_frame frame;
        frame = make_frame(HOST_PORT, station_mac(LINK, 0), 600, 3'd0);
        frame.directed = 1;
        frame.dest_mask = 1 << LINK;
        frame.class_valid = 1;
        frame.tclass = 0;
        void'(send(frame));
        #(1_500);
      end
    end
    begin
      for (int k = 0; k < CYCLES; k++) begin
        tb_frame frame;
        #(first_cycle + k * CYCLE_NS + WINDOW_AT_NS - 2_000.0 - ptp_at($realtime));
        frame = make_frame(HOST_PORT, station_mac(LINK, 1), 200, 3'd7);
        frame.directed = 1;
        frame.dest_mask = 1 << LINK;
        frame.class_valid = 1;
        frame.tclass = 7;
        void'(send(frame));
      end
    end
  join
  drain();
  g_link[LINK].u_bfm.frame_log_on = 0;

  // Wire times in PTP time at the launching edge. The far end samples half a
  // clock after it.
  checked_stops  = 0;
  checked_starts = 0;
  worst_stop     = -1e9;
  worst_start    = -1e9;
  for (int k = 0; k < CYCLES; k++) begin
    real hold_at;
    real window_at;
    real release_at;
    real last_stop;
    real express_start;
    hold_at       = first_cycle + k * CYCLE_NS + HOLD_AT_NS;
    window_at     = first_cycle + k * CYCLE_NS + WINDOW_AT_NS;
    release_at    = first_cycle + k * CYCLE_NS + RELEASE_AT_NS;
    last_stop     = -1e9;
    express_start = -1e9;
    foreach (g_link[LINK].u_bfm.frame_log[i]) begin
      real start;
      real stop;
      start = ptp_at(g_link[LINK].u_bfm.frame_log[i].t_start - CLOCK_NS / 2);
      stop  = ptp_at(g_link[LINK].u_bfm.frame_log[i].t_end - CLOCK_NS / 2);
      if (start < hold_at - CYCLE_NS / 2 || start > release_at + 2_000) continue;
      if (g_link[LINK].u_bfm.frame_log[i].hdr.express) begin
        if (start >= window_at - CLOCK_NS && express_start < 0) express_start = start;
        continue;
      end

      // An abort frame would mean a put-back, which these frames never need
      if (g_link[LINK].u_bfm.frame_log[i].term == K_ABORT) begin
        tb_error($sformatf("hold timing: preemptable packet aborted %0.1f ns after the hold",
                           stop - hold_at));
        continue;
      end

      // No preemptable start from the hold to the release, and the stream runs
      // up to the hold
      if (start > hold_at + CLOCK_NS && start < release_at - CLOCK_NS)
        tb_error($sformatf("hold timing: preemptable link frame starts %0.1f ns after the hold",
                           start - hold_at));
      if (start < release_at - CLOCK_NS && stop > last_stop) last_stop = stop;
      if (g_link[LINK].u_bfm.frame_log[i].term == K_END_MORE &&
          g_link[LINK].u_bfm.frame_log[i].bytes < LINK_MAX_PAYLOAD && stop < hold_at - CLOCK_NS)
        tb_error($sformatf("hold timing: preemptable link frame cut %0.1f ns before the hold",
                           hold_at - stop));
    end

    if (last_stop > hold_at - CUT_NS)
      $display("hold timing: cycle %0d, preemptable stops %0.1f ns after the hold, express starts %0.1f ns after its window",
               k, last_stop - hold_at, express_start - window_at);
    if (last_stop > hold_at) begin
      checked_stops++;
      if (last_stop - hold_at > worst_stop) worst_stop = last_stop - hold_at;
      if (last_stop > hold_at + CUT_NS + CLOCK_NS)
        tb_error($sformatf("hold timing: preemptable stream stops %0.1f ns after the hold",
                           last_stop - hold_at));
    end
    if (express_start < 0) begin
      tb_error($sformatf("hold timing: no express frame in the window of cycle %0d", k));
    end else begin
      checked_starts++;
      if (express_start - window_at > worst_start) worst_start = express_start - window_at;
      if (express_start < window_at || express_start > window_at + 2 * CLOCK_NS ||
          express_start < last_stop)
        tb_error($sformatf("hold timing: express frame starts %0.1f ns after its window",
                           express_start - window_at));
    end
  end
  $display("hold timing: %0d stops up to %0.1f ns after the hold, %0d express starts up to %0.1f ns after the window",
           checked_stops, worst_stop, checked_starts, worst_start);
  if (checked_stops == 0) tb_error("hold timing: no preemptable frame was running at a hold");
endtask

// Receive latency of 64-byte express packets from link 1 on an idle hub,
// from the clock edge that takes the terminator at the pins to the packet's
// last word leaving the link layer, entering the ingress context and its
// commit, in core cycles. Each packet goes alone, so events pair up in order.
localparam int RX_LATENCY_LINK = 1;

realtime rx_terminator_at[$];
realtime rx_link_out_at  [$];
realtime rx_ingress_at   [$];
realtime rx_commit_at    [$];
bit      rx_latency_watch = 0;

always @(posedge link_clk[RX_LATENCY_LINK]) begin
  if (rx_latency_watch) begin
    if ((link_rx_k[RX_LATENCY_LINK][0] && link_rx_data[RX_LATENCY_LINK][7:0] == K_END_LAST) ||
        (link_rx_k[RX_LATENCY_LINK][1] && link_rx_data[RX_LATENCY_LINK][15:8] == K_END_LAST))
      rx_terminator_at.push_back($realtime);
    if (u_hub.g_link[RX_LATENCY_LINK].port_xing_in_valid &&
        u_hub.g_link[RX_LATENCY_LINK].xing_port_in_ready &&
        u_hub.g_link[RX_LATENCY_LINK].port_xing_in_word.eof)
      rx_link_out_at.push_back($realtime);
  end
end

always @(posedge core_clk) begin
  if (rx_latency_watch) begin
    if (u_hub.xing_ingress_valid[RX_LATENCY_LINK] && u_hub.ingress_xing_ready[RX_LATENCY_LINK] &&
        u_hub.xing_ingress_word[RX_LATENCY_LINK].eof)
      rx_ingress_at.push_back($realtime);
    if (u_hub.ingress_psfp_commit_valid && u_hub.psfp_ingress_commit_ready &&
        u_hub.ingress_psfp_commit.in_port == RX_LATENCY_LINK)
      rx_commit_at.push_back($realtime);
  end
end

task automatic test_rx_latency();
  real worst[3];
  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'h80, 8'h00);
  learn_stations();
  rx_terminator_at.delete();
  rx_link_out_at.delete();
  rx_ingress_at.delete();
  rx_commit_at.delete();
  rx_latency_watch = 1;
  for (int n = 0; n < 16; n++) begin
    tb_frame frame;
    frame = make_frame(RX_LATENCY_LINK, station_mac(UPLINK_PORT_BASE, 0), 64, 3'd7);
    void'(send(frame));
    #(2_000);
  end
  drain();
  rx_latency_watch = 0;
  worst = '{0.0, 0.0, 0.0};
  if (rx_terminator_at.size() != 16 || rx_link_out_at.size() != 16 || rx_ingress_at.size() != 16 ||
      rx_commit_at.size() != 16) begin
    tb_error($sformatf("rx latency: %0d terminators, %0d link ends, %0d ingress ends, %0d commits",
                       rx_terminator_at.size(), rx_link_out_at.size(), rx_ingress_at.size(),
                       rx_commit_at.size()));
    return;
  end
  foreach (rx_terminator_at[i]) begin
    real step[3];
    step[0] = (rx_link_out_at[i] - rx_terminator_at[i]) / CORE_PERIOD_NS;
    step[1] = (rx_ingress_at[i] - rx_terminator_at[i]) / CORE_PERIOD_NS;
    step[2] = (rx_commit_at[i] - rx_terminator_at[i]) / CORE_PERIOD_NS;
    $display("rx latency: packet %0d leaves the link after %0.1f, enters the ingress after %0.1f, commits after %0.1f core cycles",
             i, step[0], step[1], step[2]);
    foreach (step[k]) if (step[k] > worst[k]) worst[k] = step[k];
  end
  $display("rx latency: worst %0.1f core cycles to leave the link, %0.1f to the ingress context, %0.1f to commit",
           worst[0], worst[1], worst[2]);
  // The architecture gives 12 link clocks from the terminator out of the link
  if (worst[0] * CORE_PERIOD_NS > 12 * 6.4 + 0.1)
    tb_error($sformatf("rx latency: %0.1f core cycles to leave the link, over 12 link clocks",
                       worst[0]));
endtask

// Replay RAM and side table of one link, reached by hierarchical reference
function automatic int unsigned replay_side_start(input int link, input logic [5:0] slot);
  case (link)
    0: return u_hub.g_link[0].u_link.u_replay.side[slot].start;
    1: return u_hub.g_link[1].u_link.u_replay.side[slot].start;
    2: return u_hub.g_link[2].u_link.u_replay.side[slot].start;
    3: return u_hub.g_link[3].u_link.u_replay.side[slot].start;
    4: return u_hub.g_link[4].u_link.u_replay.side[slot].start;
    5: return u_hub.g_link[5].u_link.u_replay.side[slot].start;
    6: return u_hub.g_link[6].u_link.u_replay.side[slot].start;
    default: return u_hub.g_link[7].u_link.u_replay.side[slot].start;
  endcase
endfunction

function automatic int unsigned replay_side_bytes(input int link, input logic [5:0] slot);
  case (link)
    0: return u_hub.g_link[0].u_link.u_replay.side[slot].bytes;
    1: return u_hub.g_link[1].u_link.u_replay.side[slot].bytes;
    2: return u_hub.g_link[2].u_link.u_replay.side[slot].bytes;
    3: return u_hub.g_link[3].u_link.u_replay.side[slot].bytes;
    4: return u_hub.g_link[4].u_link.u_replay.side[slot].bytes;
    5: return u_hub.g_link[5].u_link.u_replay.side[slot].bytes;
    6: return u_hub.g_link[6].u_link.u_replay.side[slot].bytes;
    default: return u_hub.g_link[7].u_link.u_replay.side[slot].bytes;
  endcase
endfunction

task automatic replay_flip(input int link, input int unsigned address, input int unsigned bit_index);
  case (link)
    0: u_hub.g_link[0].u_link.u_replay.u_ram.g_flops.mem[address][bit_index] ^= 1'b1;
    1: u_hub.g_link[1].u_link.u_replay.u_ram.g_flops.mem[address][bit_index] ^= 1'b1;
    2: u_hub.g_link[2].u_link.u_replay.u_ram.g_flops.mem[address][bit_index] ^= 1'b1;
    3: u_hub.g_link[3].u_link.u_replay.u_ram.g_flops.mem[address][bit_index] ^= 1'b1;
    4: u_hub.g_link[4].u_link.u_replay.u_ram.g_flops.mem[address][bit_index] ^= 1'b1;
    5: u_hub.g_link[5].u_link.u_replay.u_ram.g_flops.mem[address][bit_index] ^= 1'b1;
    6: u_hub.g_link[6].u_link.u_replay.u_ram.g_flops.mem[address][bit_index] ^= 1'b1;
    default: u_hub.g_link[7].u_link.u_replay.u_ram.g_flops.mem[address][bit_index] ^= 1'b1;
  endcase
endtask

// Copy counts of one link around a link loss, an endpoint reset and a
// replay. Counters are read before and after each step.
localparam int COUNT_LINK = 4;
localparam int STAT_CORRECTED_WORDS = 15;
localparam int STAT_PORT_DOWN_DROPS = STAT_DROP_BASE + DROP_PORT_DOWN;

task automatic read_copy_counts(input int link, output longint unsigned sent,
                                output longint unsigned port_down);
  stat_read(stat_index(link, STAT_TX_FRAMES), sent);
  stat_read(stat_index(link, STAT_PORT_DOWN_DROPS), port_down);
endtask

task automatic check_copy_counts(input int link, input longint unsigned sent_before,
                                 input longint unsigned down_before, input int sent,
                                 input int down, input string what);
  longint unsigned sent_after;
  longint unsigned down_after;
  read_copy_counts(link, sent_after, down_after);
  $display("copy counts: %s, %0d sent and %0d port-down drops counted, %0d and %0d expected",
           what, sent_after - sent_before, down_after - down_before, sent, down);
  if (sent_after - sent_before != longint'(sent) || down_after - down_before != longint'(down))
    tb_error($sformatf("copy counts: %s, %0d sent and %0d port-down drops, expected %0d and %0d",
                       what, sent_after - sent_before, down_after - down_before, sent, down));
endtask

task automatic wait_first_head(input int link, input string what);
  int unsigned heads;
  realtime     began;
  heads = link_rx_heads[link];
  began = $realtime;
  while (link_rx_heads[link] == heads && $realtime - began < 20_000) #1;
  if (link_rx_heads[link] == heads) tb_error($sformatf("copy counts: %s never started", what));
endtask

task automatic wait_delivered(input int link, input tb_frame frame, input string what);
  realtime began;
  began = $realtime;
  while (!egress_start.exists({32'(link), frame.id}) && $realtime - began < 20_000) #10;
  if (!egress_start.exists({32'(link), frame.id}))
    tb_error($sformatf("copy counts: %s never reached the endpoint", what));
endtask

// Every copy of a link is counted once, as sent or as a port-down drop: an
// express copy cut by a PCS loss, a preemptable and an express copy whose
// last link frames are unacknowledged at an endpoint reset, and an express
// copy only partly sent when the endpoint resets.
task automatic test_link_copy_counts();
  localparam int LINK = COUNT_LINK;
  tb_frame         frame;
  tb_frame         second;
  longint unsigned sent;
  longint unsigned down;

  drop_counts_exact = 0;
  check_tx_stats = 0;
  link_expect_resync = 1;
  allowed_errors |= 32'(1) << ERR_PORT_DOWN;
  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'h80, 8'h00);
  learn_stations();
  drain();

  // A delivered and acknowledged copy counts as sent
  read_copy_counts(LINK, sent, down);
  frame = make_frame(UPLINK_PORT_BASE, station_mac(LINK, 0), 700, 3'd7);
  void'(send(frame));
  drain();
  #5000;
  check_copy_counts(LINK, sent, down, 1, 0, "express copy sent");
  port_disturbed[LINK] = 1;
  board.make_port_optional(LINK);

  // Express copy in its first link frame when the PCS drops
  read_copy_counts(LINK, sent, down);
  frame = make_frame(UPLINK_PORT_BASE, station_mac(LINK, 0), 1500, 3'd7);
  void'(send(frame));
  wait_first_head(LINK, "express copy cut by the PCS loss");
  link_pcs_up[LINK] = 0;
  #2000;
  link_pcs_up[LINK] = 1;
  wait_ports_up();
  #10_000;
  check_copy_counts(LINK, sent, down, 0, 1, "express copy cut by a PCS loss");

  // Two copies received whole but never acknowledged, then an endpoint reset
  read_copy_counts(LINK, sent, down);
  link_drop_ack_pct[LINK] = 100;
  frame = make_frame(UPLINK_PORT_BASE, station_mac(LINK, 0), 300, 3'd1);
  second = make_frame(UPLINK_PORT_BASE, station_mac(LINK, 1), 300, 3'd7);
  void'(send(frame));
  void'(send(second));
  wait_delivered(LINK, frame, "preemptable copy with its ack lost");
  wait_delivered(LINK, second, "express copy with its ack lost");
  link_endpoint_reset[LINK] = 1;
  link_drop_ack_pct[LINK] = 0;
  #2000;
  wait_ports_up();
  #10_000;
  check_copy_counts(LINK, sent, down, 0, 2, "copies unacknowledged at a re-sync without state");

  // Express copy partly sent, with its acks lost, when the endpoint resets
  read_copy_counts(LINK, sent, down);
  link_drop_ack_pct[LINK] = 100;
  frame = make_frame(UPLINK_PORT_BASE, station_mac(LINK, 0), 1500, 3'd7);
  void'(send(frame));
  wait_first_head(LINK, "express copy partly sent at the endpoint reset");
  link_endpoint_reset[LINK] = 1;
  link_drop_ack_pct[LINK] = 0;
  #2000;
  wait_ports_up();
  #10_000;
  check_copy_counts(LINK, sent, down, 0, 1, "express copy partly sent at a re-sync without state");
  port_disturbed[LINK] = 0;
endtask

// Single-bit errors in every payload word of the link frames outstanding on
// all eight links, whose acks are held back until a timer replay has read
// each word once. The replays overlap, so every link's counts come close
// together and wait for the crossing. Each correction, replay and resent
// link frame must still be counted.
task automatic test_link_stat_burst();
  tb_frame         frames       [NUM_LINKS];
  longint unsigned counts       [NUM_LINKS] [3] [2];
  int unsigned     flipped      [NUM_LINKS];
  int unsigned     outstanding  [NUM_LINKS];
  int unsigned     resent_start [NUM_LINKS];
  bit              waiting      [NUM_LINKS];
  int              counters     [3];
  realtime         began;

  counters = '{STAT_CORRECTED_WORDS, STAT_TIMER_REPLAYS, STAT_FRAMES_RESENT};
  learn_stations();
  drain();
  for (int l = 0; l < NUM_LINKS; l++)
    for (int k = 0; k < 3; k++) stat_read(stat_index(l, counters[k]), counts[l][k][0]);

  // A 600-byte packet to each link from its neighbour goes as three link
  // frames, whose acks are all lost
  for (int l = 0; l < NUM_LINKS; l++) link_drop_ack_pct[l] = 100;
  for (int l = 0; l < NUM_LINKS; l++) begin
    frames[l] = make_frame((l + 1) % NUM_LINKS, station_mac(l, 0), 600, 3'd1);
    void'(send(frames[l]));
  end
  for (int l = 0; l < NUM_LINKS; l++) wait_delivered(l, frames[l], "packet for the replay");

  // One flipped bit in each payload word of every outstanding link frame
  for (int l = 0; l < NUM_LINKS; l++) begin
    logic [11:0] first;
    logic [11:0] next;
    flipped[l] = 0;
    outstanding[l] = 0;
    resent_start[l] = link_resent_seen[l];
    waiting[l] = 1;
    case (l)
      0: begin first = u_hub.g_link[0].u_link.u_replay.as_seq; next = u_hub.g_link[0].u_link.u_replay.ns; end
      1: begin first = u_hub.g_link[1].u_link.u_replay.as_seq; next = u_hub.g_link[1].u_link.u_replay.ns; end
      2: begin first = u_hub.g_link[2].u_link.u_replay.as_seq; next = u_hub.g_link[2].u_link.u_replay.ns; end
      3: begin first = u_hub.g_link[3].u_link.u_replay.as_seq; next = u_hub.g_link[3].u_link.u_replay.ns; end
      4: begin first = u_hub.g_link[4].u_link.u_replay.as_seq; next = u_hub.g_link[4].u_link.u_replay.ns; end
      5: begin first = u_hub.g_link[5].u_link.u_replay.as_seq; next = u_hub.g_link[5].u_link.u_replay.ns; end
      6: begin first = u_hub.g_link[6].u_link.u_replay.as_seq; next = u_hub.g_link[6].u_link.u_replay.ns; end
      default: begin first = u_hub.g_link[7].u_link.u_replay.as_seq; next = u_hub.g_link[7].u_link.u_replay.ns; end
    endcase
    for (logic [11:0] seq = first; seq != next; seq++) begin
      outstanding[l]++;
      for (int unsigned w = 1; w <= (replay_side_bytes(l, seq[5:0]) + 7) / 8; w++) begin
        replay_flip(l, (replay_side_start(l, seq[5:0]) + w) % 512, w % 64);
        flipped[l]++;
      end
    end
  end

  // Acks come back once a link is resending its last outstanding frame, so
  // that the duplicate gets an ack and no second replay starts
  began = $realtime;
  while ($realtime - began < 40_000) begin
    bit any;
    any = 0;
    for (int l = 0; l < NUM_LINKS; l++) begin
      if (waiting[l] && link_resent_seen[l] - resent_start[l] + 1 >= outstanding[l]) begin
        link_drop_ack_pct[l] = 0;
        waiting[l] = 0;
      end
      any |= waiting[l];
    end
    if (!any) break;
    #10;
  end
  for (int l = 0; l < NUM_LINKS; l++) link_drop_ack_pct[l] = 0;
  drain();
  #10_000;

  for (int l = 0; l < NUM_LINKS; l++) begin
    longint unsigned delta[3];
    for (int k = 0; k < 3; k++) begin
      stat_read(stat_index(l, counters[k]), counts[l][k][1]);
      delta[k] = counts[l][k][1] - counts[l][k][0];
    end
    $display("stat burst: link %0d, %0d words flipped in %0d link frames, %0d corrections, %0d timer replays and %0d link frames resent counted",
             l, flipped[l], outstanding[l], delta[0], delta[1], delta[2]);
    if (outstanding[l] != 3 || link_resent_seen[l] - resent_start[l] != outstanding[l])
      tb_error($sformatf("stat burst: link %0d had %0d link frames outstanding and resent %0d, expected 3 once",
                         l, outstanding[l], link_resent_seen[l] - resent_start[l]));
    else if (delta[0] != flipped[l] || delta[1] != 1 || delta[2] != outstanding[l])
      tb_error($sformatf("stat burst: link %0d counted %0d corrections, %0d timer replays and %0d frames resent, expected %0d, 1 and %0d",
                         l, delta[0], delta[1], delta[2], flipped[l], outstanding[l]));
  end
endtask

// Naks far outside the hub's window. Each is a nak received and a protocol
// error in the same link clock, and both counters must count it.
task automatic test_link_stat_pair();
  localparam int LINK = COUNT_LINK;
  localparam int STRAY_NAKS = 3;
  longint unsigned naks     [2];
  longint unsigned protocol [2];

  learn_stations();
  drain();
  stat_read(stat_index(LINK, STAT_NAKS_RECEIVED), naks[0]);
  stat_read(stat_index(LINK, 14), protocol[0]);
  link_stray_naks[LINK] = STRAY_NAKS;
  #10_000;
  stat_read(stat_index(LINK, STAT_NAKS_RECEIVED), naks[1]);
  stat_read(stat_index(LINK, 14), protocol[1]);
  $display("stat pair: %0d stray naks sent, %0d naks received and %0d protocol errors counted",
           STRAY_NAKS - link_stray_naks[LINK], naks[1] - naks[0], protocol[1] - protocol[0]);
  if (link_stray_naks[LINK] != 0) tb_error("stat pair: the endpoint did not send its naks");
  if (naks[1] - naks[0] != STRAY_NAKS || protocol[1] - protocol[0] != STRAY_NAKS)
    tb_error($sformatf("stat pair: %0d naks received and %0d protocol errors counted, expected %0d each",
                       naks[1] - naks[0], protocol[1] - protocol[0], STRAY_NAKS));
  unicast_sweep(300);
endtask

task automatic run_link_test(input string name, output bit found);
  found = 1;
  case (name)
    "hold_timing": test_hold_timing();
    "rx_latency": test_rx_latency();
    "link_copy_counts": test_link_copy_counts();
    "link_stat_burst": test_link_stat_burst();
    "link_stat_pair": test_link_stat_pair();
    default: found = 0;
  endcase
endtask
