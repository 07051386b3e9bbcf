// Hub top-level tests of uplink and host domain resets, included into tb_hub

// Uplink list: best-effort classes 0 to 5, then exclusive windows of class 7
// and class 6, each after a gap with every gate closed so that the wire is
// free when the window opens
localparam int unsigned DOMAIN_CYCLE_NS = 12_000;
localparam int unsigned DOMAIN_GAP_NS = 300;
localparam int unsigned DOMAIN_OPEN7_NS = 8_500;
localparam int unsigned DOMAIN_WINDOW7_NS = 1_500;
localparam int unsigned DOMAIN_OPEN6_NS = DOMAIN_OPEN7_NS + DOMAIN_WINDOW7_NS + DOMAIN_GAP_NS;
localparam int unsigned DOMAIN_WINDOW6_NS = 1_400;
localparam int unsigned DOMAIN_OFFER_AT_NS = 2_500;
localparam int DOMAIN_AFTER_CYCLES = 14;
localparam int DOMAIN_MEASURED_MIN = 10;
localparam real DOMAIN_HALF_CLOCK_NS = 3.2;
localparam real DOMAIN_ACCURACY_NS = 12.8;

// A domain reset loses the copy on the wire and those dispatched but not
// started, which the fetch lead holds to 400 ns of projected time behind the
// last dispatch. We allow the longest frame for each end of that span.
localparam real DOMAIN_LOST_LIMIT_NS = 3_000.0;

// A copy that left shortly before the reset may have its sent count lost
// in the event crossing, and then counts as a port-down drop
localparam real DOMAIN_COUNT_LAG_NS = 4_000.0;

// Frames under way at the pins
bit domain_uplink_busy[NUM_UPLINKS];
bit domain_host_out_busy = 0;
bit domain_host_in_busy = 0;

for (genvar j = 0; j < NUM_UPLINKS; j++) begin : g_domain_uplink_wire
  always @(negedge xgmii_clk[j]) begin
    if (xgmii_rst_n[j] !== 1'b1) domain_uplink_busy[j] = 0;
    else
      for (int lane = 0; lane < 8; lane++) begin
        if (xgmii_txc[j][lane] === 1'b1 && xgmii_txd[j][8*lane+:8] == 8'hFB)
          domain_uplink_busy[j] = 1;
        if (xgmii_txc[j][lane] === 1'b1 && xgmii_txd[j][8*lane+:8] == 8'hFD)
          domain_uplink_busy[j] = 0;
      end
  end
end

always @(negedge host_clk) begin
  if (host_rst_n !== 1'b1) begin
    domain_host_out_busy = 0;
    domain_host_in_busy  = 0;
  end else begin
    if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) domain_host_out_busy = !m_axis_tlast;
    if (s_axis_tvalid === 1'b1 && s_axis_tready === 1'b1) domain_host_in_busy = !s_axis_tlast;
  end
end

// Counters at the start (0) and the end (1)
longint unsigned domain_sent    [2][NUM_PORTS];
longint unsigned domain_replaced[2][NUM_PORTS];
longint unsigned domain_drops   [2][NUM_PORTS][NUM_DROP_REASONS];
int unsigned     domain_copies  [2][NUM_PORTS];
longint          domain_board   [2][NUM_PORTS];
int unsigned     domain_bad     [2];

task automatic domain_snapshot(input int at);
  for (int p = 0; p < NUM_PORTS; p++) begin
    stat_read(stat_index(p, STAT_TX_FRAMES), domain_sent[at][p]);
    stat_read(stat_index(p, STATS_REPLACED_COPIES), domain_replaced[at][p]);
    domain_drops[at][p][0] = 0;
    for (int r = 1; r < NUM_DROP_REASONS; r++)
      stat_read(stat_index(p, STAT_DROP_BASE + r), domain_drops[at][p][r]);
  end
  domain_copies[at] = model.copies_to;
  domain_board[at]  = board.sent_frames;
  domain_bad[at]    = board.aborted_seen;
endtask

function automatic longint domain_drop_delta(input int port, input drop_reason_e reason);
  return longint'(domain_drops[1][port][reason] - domain_drops[0][port][reason]);
endfunction

function automatic bit domain_egress_reason(input drop_reason_e reason);
  return reason inside {DROP_LATE, DROP_NO_SPACE, DROP_NO_DESC, DROP_FANOUT, DROP_PORT_DOWN,
                        DROP_POISON};
endfunction

// Copies that a reset may have lost, by frame, with the first reset that
// found them pending and their stored length. A lost copy stays pending
// until a later copy of its queue arrives, so a later reset finds it again.
int          domain_risk_reset[int unsigned];
int unsigned domain_risk_bytes[int unsigned];
realtime     domain_reset_at  [$];
realtime     domain_up_at     [$];
bit          domain_reset_busy[$];

// With m_axis held the scheduler gets no start reports, so nothing bounds
// what it hands to the host port, and a reset then may lose any number
bit          domain_reset_held[$];

// Copies a reset cut at the pins, and when
int unsigned domain_cut_ids[$];
realtime     domain_cut_at [$];

// Every pending copy to the port may be lost in its reset, and so may the
// copies from it that are already past the head of its far end's queue
task automatic domain_mark_at_risk(input int port);
  bit waiting[int unsigned];
  for (int i = 1; i < tx_queue[port].size(); i++) waiting[tx_queue[port][i].id] = 1;
  foreach (board.by_key[key]) begin
    copy_c copy;
    copy = board.by_key[key];
    if (copy.out_port == port) begin
      if (!domain_risk_reset.exists(copy.id)) domain_risk_reset[copy.id] = domain_reset_at.size();
      domain_risk_bytes[copy.id] = copy.stored_bytes;
      copy.optional = 1;
    end else if (copy.in_port == port && !waiting.exists(copy.id)) begin
      copy.optional = 1;
    end
  end
endtask

// A copy cut on the wire or on m_axis by a reset is lost with the domain
// and must not come out again afterwards
task automatic domain_note_cut(input int port, input bytes_t partial);
  int unsigned id;

  // Before its tag the copy is the first pending one that begins with the
  // same bytes, since the addresses and the VLAN tag give the ingress port and
  // the class, whose copies leave in order
  if (!get_tag(partial, id)) begin
    id = 0;
    if (partial.size() >= 16)
      foreach (board.by_key[key]) begin
        copy_c copy;
        bit    same;
        copy = board.by_key[key];
        if (copy.out_port != port || copy.data.size() < partial.size()) continue;
        same = 1;
        foreach (partial[b]) if (copy.data[b] != partial[b]) same = 0;
        if (same && (id == 0 || copy.id < id)) id = copy.id;
      end
    if (id == 0) begin
      $display("domain reset: port %0d cut a copy %0d bytes in, too early to tell which", port,
               partial.size());
      return;
    end
  end
  $display("domain reset: port %0d cut frame %0d %0d bytes in", port, id, partial.size());
  domain_cut_ids.push_back(id);
  domain_cut_at.push_back($realtime);
endtask

task automatic domain_check_cuts(input int port);
  foreach (domain_cut_ids[i]) begin
    if (!egress_start.exists({32'(port), domain_cut_ids[i]})) continue;
    if (egress_start[{32'(port), domain_cut_ids[i]}] < domain_cut_at[i]) continue;
    tb_error($sformatf(
             "domain reset: port %0d sent frame %0d again from %0.1f ns after its reset cut it at %0.1f ns",
             port, domain_cut_ids[i], egress_start[{32'(port), domain_cut_ids[i]}],
             domain_cut_at[i]));
  end
endtask

// Copies to the port that each reset lost, and the copies that left in the
// span before it in which their sent count may not yet have reached the core
task automatic domain_losses(input int port, output int unsigned lost, output int unsigned recent);
  real         lost_ns   [];
  int unsigned lost_count[];
  lost_ns = new[domain_reset_at.size()];
  lost_count = new[domain_reset_at.size()];
  foreach (lost_ns[r]) begin
    lost_ns[r] = 0.0;
    lost_count[r] = 0;
  end
  lost = 0;
  foreach (domain_risk_reset[id]) begin
    if (egress_start.exists({32'(port), id})) continue;
    lost++;
    lost_ns[domain_risk_reset[id]] += projected_ns(port, domain_risk_bytes[id]);
    lost_count[domain_risk_reset[id]]++;
  end
  recent = 0;
  foreach (domain_reset_at[r]) begin
    for (int i = 0; i < egress_starts[port].size(); i++)
      if (egress_starts[port][i] < domain_reset_at[r] &&
          egress_starts[port][i] >= domain_reset_at[r] - DOMAIN_COUNT_LAG_NS)
        recent++;
    $display("domain reset: port %0d reset %0d at %0.0f ns (%s) lost %0d copies, %0.0f ns of projected time",
             port, r, domain_reset_at[r], domain_reset_busy[r] ? "mid-frame" : "wire idle",
             lost_count[r], lost_ns[r]);
    if (lost_ns[r] > DOMAIN_LOST_LIMIT_NS && !domain_reset_held[r])
      tb_error($sformatf(
               "domain reset: port %0d lost %0.0f ns of projected copies in reset %0d, more than its fetch lead and two frames (%0.0f ns), so copies still queued were lost",
               port, lost_ns[r], r, DOMAIN_LOST_LIMIT_NS));
  end
endtask

// Every copy handed to a port counted once, as sent, as a drop or as a
// replaced copy, with only the reasons the test allows. A port that was not
// reset must have counted as sent exactly what its far end received.
task automatic domain_check_counts(input int reset_port, input int unsigned host_lost[NUM_PORTS],
                                   input longint unsigned truncated_low,
                                   input longint unsigned truncated_high);
  int unsigned lost;
  int unsigned recent;
  longint      port_down;

  for (int p = 0; p < NUM_PORTS; p++) begin
    longint counted;
    longint expected;
    longint sent;
    sent = longint'(domain_sent[1][p] - domain_sent[0][p]);
    counted = sent + longint'(domain_replaced[1][p] - domain_replaced[0][p]);
    for (int r = 1; r < NUM_DROP_REASONS; r++) begin
      drop_reason_e reason;
      longint       delta;
      reason = drop_reason_e'(r);
      delta  = domain_drop_delta(p, reason);
      if (domain_egress_reason(reason)) counted += delta;
      if (delta == 0) continue;
      $display("domain reset: port %0d counts %0d %s", p, delta, reason.name());
      if (p == reset_port && reason == DROP_PORT_DOWN) continue;
      if (p == HOST_PORT && reason == DROP_TRUNCATED && truncated_high != 0) continue;
      tb_error($sformatf("domain reset: port %0d counts %0d %s, expected none", p, delta,
                         reason.name()));
    end
    expected = longint'(domain_copies[1][p] - domain_copies[0][p]) - longint'(host_lost[p]);
    $display("domain reset: port %0d counted %0d copies (%0d sent), the model handed it %0d", p,
             counted, sent, expected);
    if (counted != expected)
      tb_error($sformatf(
               "domain reset: port %0d counted %0d copies as sent, dropped or replaced, the model handed it %0d",
               p, counted, expected));
    if (p != reset_port && sent != domain_board[1][p] - domain_board[0][p])
      tb_error($sformatf("domain reset: port %0d counted %0d copies sent, its far end received %0d",
                         p, sent, domain_board[1][p] - domain_board[0][p]));
  end

  // Lost copies at the reset port
  domain_losses(reset_port, lost, recent);
  port_down = domain_drop_delta(reset_port, DROP_PORT_DOWN);
  $display("domain reset: port %0d lost %0d copies, counts %0d port-down drops, %0d copies left within %0.0f ns before a reset",
           reset_port, lost, port_down, recent, DOMAIN_COUNT_LAG_NS);
  if (port_down < longint'(lost) || port_down > longint'(lost + recent))
    tb_error($sformatf(
             "domain reset: port %0d counts %0d port-down drops for %0d lost copies and %0d that had just left",
             reset_port, port_down, lost, recent));
  if (port_down == 0) tb_error($sformatf("domain reset: port %0d counts no port-down drop", reset_port));

  // Host frames cut or lost at ingress
  if (truncated_high != 0) begin
    longint truncated;
    truncated = domain_drop_delta(HOST_PORT, DROP_TRUNCATED);
    $display("domain reset: host counts %0d truncated frames, %0d to %0d expected", truncated,
             truncated_low, truncated_high);
    if (truncated < longint'(truncated_low) || truncated > longint'(truncated_high))
      tb_error($sformatf("domain reset: host counts %0d truncated frames, expected %0d to %0d",
                         truncated, truncated_low, truncated_high));
  end

  if (domain_bad[1] != domain_bad[0])
    tb_error($sformatf("domain reset: %0d frames arrived with a bad FCS or the bad-frame flag",
                       domain_bad[1] - domain_bad[0]));
endtask

// PTP time of a simulation time, and a wait for a PTP time
function automatic real domain_ptp(input realtime at);
  return ptp_edge_ns + (at - ptp_edge_at);
endfunction

task automatic domain_wait_ptp(input real ptp_ns);
  real now;
  now = domain_ptp($realtime);
  if (ptp_ns > now) #(ptp_ns - now);
endtask

function automatic longint domain_cycle_of(input real ptp_ns);
  return longint'($floor(ptp_ns / DOMAIN_CYCLE_NS));
endfunction

function automatic real domain_open_ns(input int tclass);
  return tclass == 7 ? DOMAIN_OPEN7_NS : DOMAIN_OPEN6_NS;
endfunction

function automatic real domain_window_ns(input int tclass);
  return tclass == 7 ? DOMAIN_WINDOW7_NS : DOMAIN_WINDOW6_NS;
endfunction

function automatic bit domain_gate_open(input int tclass, input real ptp_ns);
  real phase;
  phase = ptp_ns - DOMAIN_CYCLE_NS * $floor(ptp_ns / DOMAIN_CYCLE_NS);
  if (phase < DOMAIN_OPEN7_NS - DOMAIN_GAP_NS) return tclass <= 5;
  if (phase >= DOMAIN_OPEN7_NS && phase < DOMAIN_OPEN7_NS + DOMAIN_WINDOW7_NS) return tclass == 7;
  if (phase >= DOMAIN_OPEN6_NS && phase < DOMAIN_OPEN6_NS + DOMAIN_WINDOW6_NS) return tclass == 6;
  return 0;
endfunction

// PTP time of the port clock edge that launched a copy's start
function automatic real domain_start_ptp(input int port, input int unsigned id);
  return ptp_edge_ns + (egress_start[{32'(port), id}] - DOMAIN_HALF_CLOCK_NS - ptp_edge_at);
endfunction

// Time from the start character to the last FCS byte
function automatic real domain_wire_ns(input int unsigned length);
  return 0.8 * real'((length < 60 ? 60 : length) + 12);
endfunction

task automatic domain_gate_list(input int port);
  logic [31:0] data;
  logic [31:0] now_ns;
  int          bank;
  reg_read(gcl_reg(port, GCL_CTRL), data);
  bank = data[4] ? 0 : 1;
  gcl_entry(port, bank, 0, 8'h3F, 0, DOMAIN_OPEN7_NS - DOMAIN_GAP_NS);
  gcl_entry(port, bank, 1, 8'h00, 0, DOMAIN_GAP_NS);
  gcl_entry(port, bank, 2, 8'h80, 0, DOMAIN_WINDOW7_NS);
  gcl_entry(port, bank, 3, 8'h00, 0, DOMAIN_GAP_NS);
  gcl_entry(port, bank, 4, 8'h40, 0, DOMAIN_WINDOW6_NS);
  gcl_entry(port, bank, 5, 8'h00, 0, DOMAIN_GAP_NS);
  reg_write(gcl_reg(port, GCL_ADMIN_LEN), 6);
  reg_write(gcl_reg(port, GCL_ADMIN_BASE_NS), 0);
  reg_write(gcl_reg(port, GCL_ADMIN_BASE_SEC), 0);
  reg_write(gcl_reg(port, GCL_ADMIN_CYCLE), DOMAIN_CYCLE_NS);
  reg_write(gcl_reg(port, GCL_GUARD), 0);
  reg_read(REG_TIME_NS, now_ns);
  reg_write(gcl_reg(port, GCL_SWAP_NS), now_ns + 40_000);
  reg_write(gcl_reg(port, GCL_SWAP_SEC), 0);
  reg_write(gcl_reg(port, GCL_CTRL), 32'h3);
  wait_swap(port);
endtask

// Traffic of the uplink test
int          domain_out;
int          domain_gated_sources[$];
int          domain_group_link   [2];
bit          domain_stop = 0;
longint      domain_last_cycle;
tb_frame     domain_to_out       [$];
tb_frame     domain_offer        [$];
longint      domain_offer_cycle  [$];

function automatic mac_t domain_gated_target(input int source);
  int group;
  group = rand_range(0, 1);
  if (rand_pct(25) && domain_group_link[group] != source) return group_mac(group);
  return station_mac(domain_out, rand_range(0, 3));
endfunction

// One or two short frames of class 7 and of class 6 for each cycle's
// windows, offered 6 us ahead from ports that carry nothing else, so they
// wait at the head of their queues when their gate opens. Frames held over
// a reset and the next window's frames fit together in one window.
task automatic domain_offer_cycles(input longint first_cycle);
  for (longint c = first_cycle; c <= domain_last_cycle && !domain_stop; c++) begin
    domain_wait_ptp(real'(c) * DOMAIN_CYCLE_NS + DOMAIN_OFFER_AT_NS);
    for (int tclass = 7; tclass >= 6; tclass--) begin
      int count;
      count = rand_range(1, 2);
      for (int n = 0; n < count; n++) begin
        tb_frame frame;
        int      source;
        source = domain_gated_sources[rand_range(0, domain_gated_sources.size() - 1)];
        frame = make_frame(source, domain_gated_target(source), rand_range(60, 250), 3'(tclass));
        void'(send(frame));
        domain_offer.push_back(frame);
        domain_offer_cycle.push_back(c);
        domain_to_out.push_back(frame);
      end
    end
  end
endtask

// Best-effort frames of classes 0 to 5 from one link at about 800 Mb/s,
// most of them to the uplink
task automatic domain_best_effort(input int port);
  while (!domain_stop) begin
    int unsigned length;
    tb_frame     frame;
    length = rand_range(200, 1500);
    if (rand_pct(70)) begin
      frame = make_frame(port, station_mac(domain_out, rand_range(0, 3)), length,
                         3'(rand_range(0, 5)));
      domain_to_out.push_back(frame);
    end else begin
      int target;
      do target = rand_range(0, NUM_LINKS - 1); while (target == port);
      frame = make_frame(port, station_mac(target, rand_range(0, 3)), length, 3'(rand_range(0, 5)));
    end
    void'(send(frame));
    while (tx_queue[port].size() > 2 && !domain_stop) #100;
    #(10 * length);
  end
endtask

// Reset of one uplink's domain for 1 to 3 us
task automatic domain_reset_uplink(input int uplink);
  int port;
  port = UPLINK_PORT_BASE + uplink;
  domain_mark_at_risk(port);
  domain_reset_at.push_back($realtime);
  domain_reset_busy.push_back(domain_uplink_busy[uplink]);
  domain_reset_held.push_back(0);
  $display("domain reset: uplink %0d reset at %0.0f ns, PTP phase %0.0f ns, %s", port, $realtime,
           domain_ptp($realtime) - DOMAIN_CYCLE_NS * $floor(domain_ptp($realtime) / DOMAIN_CYCLE_NS),
           domain_uplink_busy[uplink] ? "mid-frame" : "wire idle");
  if (uplink == 0 && g_xgmii[0].u_bfm.rx_state == g_xgmii[0].u_bfm.RX_DATA)
    domain_note_cut(port, g_xgmii[0].u_bfm.rx_frame);
  if (uplink == 1 && g_xgmii[1].u_bfm.rx_state == g_xgmii[1].u_bfm.RX_DATA)
    domain_note_cut(port, g_xgmii[1].u_bfm.rx_frame);
  xgmii_rst_n[uplink] = 0;
  #(rand_range(1000, 3000));
  xgmii_rst_n[uplink] = 1;
  wait_ports_up();
  domain_up_at.push_back($realtime);
  $display("domain reset: uplink %0d up again at %0.0f ns", port, $realtime);
endtask

// A window is usable when the port is up from the fetch lead before it
// opens until it closes. The port comes up a little before the test sees
// PORT_UP, so a span of 1 us after that is taken as a reset too.
function automatic bit domain_window_usable(input real open_ptp, input real close_ptp);
  foreach (domain_reset_at[r]) begin
    real span_start;
    real span_end;
    span_start = domain_ptp(domain_reset_at[r]);
    span_end = r < domain_up_at.size() ? domain_ptp(domain_up_at[r]) + 1000.0 : 1e18;
    if (close_ptp > span_start && open_ptp - 400.0 < span_end) return 0;
  end
  return 1;
endfunction

function automatic real domain_window_open(input longint cycle, input int tclass);
  return real'(cycle) * DOMAIN_CYCLE_NS + domain_open_ns(tclass);
endfunction

// Every gated frame that was not lost in a reset must go out in the first
// usable window of its class that opens 2 us or more after it came in, or
// earlier. The first frame of a usable window must start within the gate
// accuracy of its opening and each later one within it of the end of the
// frame before, and no frame may run while its gate is closed.
task automatic domain_check_windows(input longint first_cycle);
  real         clock_ns;
  real         last_reset_ptp;
  int unsigned late_frames;
  int unsigned lost_frames;
  int unsigned measured;
  int unsigned measured_after;
  int unsigned off_starts;
  int unsigned closed_runs;
  real         worst_first;
  real         best_first;
  real         first_before[$];
  real         first_after [$];
  real         starts  [longint][$];
  int unsigned lengths [longint][$];
  int unsigned ids     [longint][$];
  longint      offered [longint][$];
  bit          early   [longint];

  clock_ns = port_clock_ns(domain_out);
  last_reset_ptp = domain_ptp(domain_reset_at[$]);
  late_frames = 0;
  lost_frames = 0;
  measured = 0;
  measured_after = 0;
  off_starts = 0;
  closed_runs = 0;
  worst_first = -1e9;
  best_first = 1e9;

  // Window of each frame, keyed by cycle and class
  foreach (domain_offer[i]) begin
    tb_frame frame;
    int      tclass;
    real     ready;
    real     start;
    longint  expected;
    longint  sent_in;
    longint  key;
    frame  = domain_offer[i];
    tclass = frame.tclass;
    ready  = domain_ptp(frame.t_last) + 2000.0;
    expected = domain_offer_cycle[i];
    while (domain_window_open(expected, tclass) < ready ||
           !domain_window_usable(domain_window_open(expected, tclass),
                                 domain_window_open(expected, tclass) + domain_window_ns(tclass)))
      expected++;
    if (!egress_start.exists({32'(domain_out), frame.id})) begin
      if (domain_risk_reset.exists(frame.id)) begin
        lost_frames++;
        continue;
      end
      tb_error($sformatf("domain reset: class %0d frame %0d for the window at %0.0f ns PTP never left port %0d",
                         tclass, frame.id, domain_window_open(expected, tclass), domain_out));
      late_frames++;
      continue;
    end
    start = domain_start_ptp(domain_out, frame.id);
    // A start in the closed gap before an opening belongs to that window
    sent_in = domain_cycle_of(start + DOMAIN_GAP_NS);
    if (start < domain_window_open(sent_in, tclass) - DOMAIN_GAP_NS) sent_in--;
    if (sent_in > expected) begin
      late_frames++;
      tb_error($sformatf(
               "domain reset: port %0d sent class %0d frame %0d at %0.1f ns PTP, after the window at %0.0f ns that it fitted",
               domain_out, tclass, frame.id, start, domain_window_open(expected, tclass)));
      continue;
    end
    key = 2 * sent_in + (tclass == 7);
    starts[key].push_back(start);
    lengths[key].push_back(frame.data.size());
    ids[key].push_back(frame.id);
    offered[key].push_back(domain_offer_cycle[i]);
    if (sent_in < expected) early[key] = 1;
  end

  // Accuracy of the starts in each usable window
  foreach (starts[key]) begin
    longint      cycle;
    int          tclass;
    real         open;
    int          order  [$];
    real         previous_start;
    real         previous_span;
    cycle  = key / 2;
    tclass = key % 2 ? 7 : 6;
    open   = domain_window_open(cycle, tclass);
    if (cycle < first_cycle || early.exists(key) ||
        !domain_window_usable(open, open + domain_window_ns(tclass)))
      continue;
    measured++;
    if (open > last_reset_ptp) measured_after++;
    for (int k = 0; k < starts[key].size(); k++) order.push_back(k);
    order.sort() with (starts[key][item]);
    previous_start = -1e9;
    previous_span  = 0.0;
    foreach (order[n]) begin
      real start;
      real offset;
      start = starts[key][order[n]];
      if (n == 0) begin
        offset = start - open;
        if (offset > worst_first) worst_first = offset;
        if (offset < best_first) best_first = offset;
        if (open < domain_ptp(domain_reset_at[0])) first_before.push_back(offset);
        if (open > last_reset_ptp) first_after.push_back(offset);
      end else begin
        offset = 6.4 * $floor((start - previous_start) / clock_ns + 0.5) - previous_span;
      end
      offset = real'($rtoi(1000.0 * offset + (offset < 0 ? -0.5 : 0.5))) / 1000.0;
      if (offset < 0.0 || offset > DOMAIN_ACCURACY_NS) begin
        off_starts++;
        tb_error($sformatf(
                 "domain reset: port %0d class %0d window at %0.0f ns PTP, frame %0d of it (%0d, %0d bytes, offered in cycle %0d of %0d) starts at %0.3f ns PTP, %0.1f ns after its schedule",
                 domain_out, tclass, open, n + 1, ids[key][order[n]], lengths[key][order[n]],
                 offered[key][order[n]], cycle, start, offset));
      end
      previous_start = start;
      previous_span  = projected_ns(domain_out, lengths[key][order[n]]);
    end
  end

  // Gates of every copy that left
  foreach (domain_to_out[i]) begin
    real start;
    real finish;
    if (!egress_start.exists({32'(domain_out), domain_to_out[i].id})) continue;
    start = domain_start_ptp(domain_out, domain_to_out[i].id);
    if (domain_cycle_of(start) < first_cycle) continue;
    finish = start + domain_wire_ns(domain_to_out[i].data.size());
    if (!domain_gate_open(domain_to_out[i].tclass, start + 0.5) ||
        !domain_gate_open(domain_to_out[i].tclass, finish - 0.5)) begin
      closed_runs++;
      tb_error($sformatf(
               "domain reset: port %0d sent class %0d frame %0d from %0.1f to %0.1f ns PTP, outside its gate",
               domain_out, domain_to_out[i].tclass, domain_to_out[i].id, start, finish));
    end
  end

  $display("domain reset: port %0d sent %0d gated frames, %0d lost in the resets, %0d late; %0d windows measured, %0d after the last reset, first starts %0.1f to %0.1f ns after the opening, %0d starts off schedule, %0d frames outside their gates",
           domain_out, domain_offer.size(), lost_frames, late_frames, measured, measured_after,
           best_first, worst_first, off_starts, closed_runs);
  first_before.sort();
  first_after.sort();
  if (first_before.size() != 0 && first_after.size() != 0)
    $display("domain reset: port %0d first starts %0.1f to %0.1f ns after the opening in %0d windows before the first reset, %0.1f to %0.1f ns in %0d after the last",
             domain_out, first_before[0], first_before[$], first_before.size(), first_after[0],
             first_after[$], first_after.size());
  if (measured_after < 2 * DOMAIN_MEASURED_MIN)
    tb_error($sformatf("domain reset: port %0d measured only %0d windows after the last reset",
                       domain_out, measured_after));
endtask

// Gated traffic into one uplink from the host, the other uplink and two
// links, some of it to a link as well, and best-effort traffic from three
// more links. The uplink sends nothing itself. Its domain is reset once just
// before a window opens, when that window's copies may be dispatched but not
// started, and once in the middle of a gated frame. The uplink selected by
// +uplink (8 by default) must count every copy handed to it once, the lost
// ones as port-down drops, and every window after the reset must carry its
// frames on time.
task automatic test_reset_uplink_counts();
  int     uplink;
  int     other;
  int     links[$];
  longint first_cycle;

  if (!$value$plusargs("uplink=%d", domain_out)) domain_out = UPLINK_PORT_BASE;
  if (domain_out != UPLINK_PORT_BASE && domain_out != UPLINK_PORT_BASE + 1)
    $fatal(1, "reset uplink counts: +uplink=%0d is not an uplink", domain_out);
  uplink = domain_out - UPLINK_PORT_BASE;
  other  = UPLINK_PORT_BASE + 1 - uplink;
  check_tx_stats = 0;
  allowed_errors = 32'(1 << ERR_PORT_DOWN);
  required_errors = 32'(1 << ERR_PORT_DOWN);
  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'hC0, 8'h00);
  learn_stations();

  // Roles of the links
  for (int i = 0; i < NUM_LINKS; i++) links.push_back(i);
  links.shuffle();
  domain_gated_sources = '{HOST_PORT, other, links[0], links[1]};
  domain_group_link[0] = links[2];
  domain_group_link[1] = links[5];
  for (int g = 0; g < 2; g++)
    fdb_insert(group_mac(g), 12'd1,
               port_mask_t'((1 << domain_group_link[g]) | (1 << domain_out)), 1);
  $display("reset uplink counts: uplink %0d, gated frames from ports %0d %0d %0d %0d, best effort from links %0d %0d %0d",
           domain_out, HOST_PORT, other, links[0], links[1], links[2], links[3], links[4]);

  ptp_calibrate();
  domain_gate_list(domain_out);
  domain_snapshot(0);
  first_cycle = domain_cycle_of(domain_ptp($realtime)) + 1;
  domain_last_cycle = first_cycle + 1000;

  domain_stop = 0;
  reset_traffic_stop = 0;
  fork
    domain_offer_cycles(first_cycle);
    for (int k = 2; k < NUM_LINKS; k++) begin
      automatic int port = links[k];
      fork
        if (k < 5) domain_best_effort(port);
        else reset_count_traffic(port);
      join_none
    end

    // Resets: just before a window, then in a gated frame
    begin
      longint cycle;
      int     tclass;
      cycle  = first_cycle + 2 + rand_range(0, 1);
      tclass = rand_pct(50) ? 7 : 6;
      domain_wait_ptp(real'(cycle) * DOMAIN_CYCLE_NS + domain_open_ns(tclass) - rand_range(30, 380));
      domain_reset_uplink(uplink);

      cycle  = domain_cycle_of(domain_ptp($realtime)) + 4 + rand_range(0, 1);
      tclass = rand_pct(50) ? 7 : 6;
      domain_wait_ptp(real'(cycle) * DOMAIN_CYCLE_NS + domain_open_ns(tclass));
      // Polled, since Verilator evaluates the condition of a wait on a local
      // of a forked block in every time step from time zero, before the block
      // exists. Steps of 100 ps keep the reset 3 to 40 ns into the frame.
      fork
        while (!domain_uplink_busy[uplink]) #0.1;
        #(domain_window_ns(tclass));
      join_any
      disable fork;
      if (!domain_uplink_busy[uplink])
        tb_error($sformatf("reset uplink counts: no frame on uplink %0d in the class %0d window",
                           domain_out, tclass));
      #(rand_range(3, 40));
      domain_reset_uplink(uplink);

      domain_last_cycle = domain_cycle_of(domain_ptp($realtime)) + DOMAIN_AFTER_CYCLES;
      domain_wait_ptp(real'(domain_last_cycle + 1) * DOMAIN_CYCLE_NS);
      domain_stop = 1;
      reset_traffic_stop = 1;
    end
  join
  wait fork;
  drain();
  thresh_wait_empty();
  #20_000;

  domain_snapshot(1);
  begin
    int unsigned none[NUM_PORTS];
    foreach (none[p]) none[p] = 0;
    domain_check_counts(domain_out, none, 0, 0);
  end
  domain_check_cuts(domain_out);
  domain_check_windows(first_cycle);
  reg_write(gcl_reg(domain_out, GCL_CTRL), 0);
endtask

// Traffic of the host test
tb_frame domain_host_frames[$];

// Frames to the host, one in four to a group of a link and the host
task automatic domain_to_host(input int port, input int unsigned pause_per_byte);
  while (!domain_stop) begin
    int unsigned length;
    mac_t        da;
    length = rand_range(60, 1500);
    da = rand_pct(25) ? group_mac(rand_range(0, 1)) : station_mac(HOST_PORT, rand_range(0, 3));
    void'(send(make_frame(port, da, length, 3'(rand_range(0, 7)))));
    while (tx_queue[port].size() > 2 && !domain_stop) #100;
    #(pause_per_byte * length);
  end
endtask

// Directed frames from the host to one or two network ports, some with the
// class given in the sideband
task automatic domain_host_directed(input int targets[$]);
  while (!domain_stop) begin
    tb_frame     frame;
    int unsigned mask;
    int          first;
    first = targets[rand_range(0, targets.size() - 1)];
    mask  = 1 << first;
    if (rand_pct(25)) mask |= 1 << targets[rand_range(0, targets.size() - 1)];
    frame = make_frame(HOST_PORT, station_mac(first, rand_range(0, 3)), rand_range(60, 1500),
                       3'(rand_range(0, 7)));
    frame.directed = 1;
    frame.dest_mask = mask;
    if (rand_pct(50)) begin
      frame.class_valid = 1;
      frame.tclass = rand_range(0, 7);
    end
    void'(send(frame));
    domain_host_frames.push_back(frame);
    while (tx_queue[HOST_PORT].size() > 2 && !domain_stop) #100;
    #(4 * frame.data.size());
  end
endtask

// Host frames cut on s_axis by the resets
int unsigned domain_host_cut = 0;

task automatic domain_reset_host();
  domain_mark_at_risk(HOST_PORT);
  domain_reset_at.push_back($realtime);
  domain_reset_busy.push_back(domain_host_out_busy);
  domain_reset_held.push_back(host_sink_hold);
  if (u_axis_source.current != null && u_axis_source.beat != 0) begin
    domain_host_cut++;
    $display("domain reset: host frame %0d of %0d bytes cut on s_axis after %0d beats, the first taken at %0.1f ns",
             u_axis_source.current.id, u_axis_source.current.data.size(), u_axis_source.beat,
             u_axis_source.current.t_first);
  end
  $display("domain reset: host reset at %0.0f ns, %s to the host, %s from it", $realtime,
           domain_host_out_busy ? "mid-frame" : "no frame", domain_host_in_busy ? "mid-frame" : "no frame");
  if (u_axis_sink.in_frame) domain_note_cut(HOST_PORT, u_axis_sink.collected);
  host_rst_n = 0;
  #(rand_range(1000, 3000));
  host_rst_n = 1;
  wait_ports_up();
  domain_up_at.push_back($realtime);
  $display("domain reset: host port up again at %0.0f ns", $realtime);
endtask

// Back-to-back 60-byte frames from uplink 8 to the host, which must leave
// at the uplink's line rate. Copies held over a reset are optional to the
// drain, so we wait for every cell to be free first.
task automatic domain_host_rate(input int unsigned frames, input string what);
  drain();
  thresh_wait_empty();
  egress_count[HOST_PORT] = 0;
  for (int n = 0; n < frames; n++)
    void'(send(make_frame(UPLINK_PORT_BASE, station_mac(HOST_PORT, n % 4), 60, 3'd0)));
  drain();
  rate_check(HOST_PORT, frames, 84 * 0.8, what);
endtask

// Back-to-back 60-byte frames from both uplinks to the host, more than the
// host port can carry, so that its own rate sets the pace
task automatic domain_host_full(input int unsigned frames, input string what, output real frame_ns);
  drain();
  thresh_wait_empty();
  egress_count[HOST_PORT] = 0;
  for (int n = 0; n < frames; n++)
    for (int j = 0; j < NUM_UPLINKS; j++)
      void'(send(make_frame(UPLINK_PORT_BASE + j, station_mac(HOST_PORT, n % 4), 60, 3'd0)));
  drain();
  frame_ns = (egress_last[HOST_PORT] - egress_first[HOST_PORT]) / real'(egress_count[HOST_PORT] - 1);
  $display("rate %s: %0.2f ns a frame over %0d frames", what, frame_ns, egress_count[HOST_PORT]);
endtask

// Waits for a frame under way at one side of the host port, then resets
// the host domain a few ns into it
task automatic domain_reset_host_in(input bit to_host);
  fork
    if (to_host) wait (domain_host_out_busy);
    else wait (domain_host_in_busy);
    #50_000;
  join_any
  disable fork;
  if (to_host ? !domain_host_out_busy : !domain_host_in_busy)
    tb_error($sformatf("reset host counts: no frame %s the host in 50 us", to_host ? "to" : "from"));
  #(rand_range(3, 40));
  domain_reset_host();
endtask

// Frames to the host from uplink 8 and three links, and directed frames
// from the host to three links and uplink 9, with random stalls on both
// streams. The host domain is reset in the middle of a copy to the host,
// in the middle of a frame from it, during a line-rate burst to it, and
// while m_axis is held with copies waiting.
// Every copy handed to a port must be counted once, the host's lost ones as
// port-down drops, frames cut on s_axis as truncated, and the host must take
// a burst at line rate after the resets, and a burst beyond it as fast as
// before them.
task automatic test_reset_host_counts();
  int          links[$];
  int          targets[$];
  int unsigned host_lost[NUM_PORTS];
  int unsigned lost_frames;
  real         full_before;
  real         full_after;

  check_tx_stats = 0;
  allowed_errors = 32'(1 << ERR_PORT_DOWN);
  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'hC0, 8'h00);
  learn_stations();
  for (int i = 0; i < NUM_LINKS; i++) links.push_back(i);
  links.shuffle();
  for (int g = 0; g < 2; g++)
    fdb_insert(group_mac(g), 12'd1, port_mask_t'((1 << links[g]) | (1 << HOST_PORT)), 1);
  targets = '{links[3], links[4], links[5], UPLINK_PORT_BASE + 1};
  $display("reset host counts: frames to the host from uplink 8 and links %0d %0d %0d, directed frames to ports %0d %0d %0d %0d",
           links[0], links[1], links[2], targets[0], targets[1], targets[2], targets[3]);
  domain_host_rate(100, "host egress before the resets");
  domain_host_full(100, "host egress from both uplinks before the resets", full_before);

  domain_snapshot(0);
  axis_stall_pct = 20;
  axis_idle_pct  = 10;
  domain_stop = 0;
  reset_traffic_stop = 0;
  fork
    domain_to_host(UPLINK_PORT_BASE, 3);
    domain_to_host(links[0], 10);
    domain_to_host(links[1], 10);
    domain_to_host(links[2], 10);
    domain_host_directed(targets);
    reset_count_traffic(links[6]);
    reset_count_traffic(links[7]);
    begin
      #(rand_range(10_000, 20_000));
      domain_reset_host_in(1);
      #(rand_range(10_000, 20_000));
      domain_reset_host_in(0);
      #30_000;
      domain_stop = 1;
      reset_traffic_stop = 1;
    end
  join
  drain();
  axis_stall_pct = 0;
  axis_idle_pct  = 0;

  // A reset in a burst, and a burst at once after it
  egress_count[HOST_PORT] = 0;
  for (int n = 0; n < 200; n++)
    void'(send(make_frame(UPLINK_PORT_BASE, station_mac(HOST_PORT, n % 4), 60, 3'd0)));
  wait (egress_count[HOST_PORT] >= 20);
  domain_reset_host_in(1);
  drain();

  // A reset while m_axis is held, with copies handed to the host port that
  // have not started
  thresh_wait_empty();
  host_sink_hold = 1;
  for (int n = 0; n < 40; n++)
    void'(send(make_frame(UPLINK_PORT_BASE, station_mac(HOST_PORT, n % 4), rand_range(60, 300),
                          3'(rand_range(0, 7)))));
  #5000;
  domain_reset_host();
  host_sink_hold = 0;
  drain();
  domain_host_rate(100, "host egress after the resets");
  domain_host_full(100, "host egress from both uplinks after the resets", full_after);
  if (full_after > full_before / 0.99)
    tb_error($sformatf("reset host counts: the host port takes %0.2f ns a frame after the resets, %0.2f ns before",
                       full_after, full_before));
  thresh_wait_empty();
  #20_000;
  domain_snapshot(1);

  // Host frames are lost whole or not at all, and only in the span before a
  // reset in which they could still be in the ingress crossing
  foreach (host_lost[p]) host_lost[p] = 0;
  lost_frames = 0;
  foreach (domain_host_frames[i]) begin
    tb_frame     frame;
    int unsigned arrived;
    int unsigned copies;
    bit          near_reset;
    frame = domain_host_frames[i];
    arrived = 0;
    copies = 0;
    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      if (!frame.dest_mask[p]) continue;
      copies++;
      if (egress_start.exists({32'(p), frame.id})) arrived++;
    end
    if (arrived == copies) continue;
    near_reset = 0;
    foreach (domain_reset_at[r])
      if (frame.t_last <= domain_reset_at[r] && frame.t_last >= domain_reset_at[r] - 2000.0)
        near_reset = 1;
    $display("reset host counts: host frame %0d to ports %03x, last beat at %0.0f ns, %0d of %0d copies arrived",
             frame.id, frame.dest_mask, frame.t_last, arrived, copies);
    if (arrived != 0)
      tb_error($sformatf("reset host counts: host frame %0d reached %0d of its %0d ports", frame.id,
                         arrived, copies));
    else if (!near_reset)
      tb_error($sformatf("reset host counts: host frame %0d, taken at %0.0f ns, was lost away from any reset",
                         frame.id, frame.t_last));
    else begin
      lost_frames++;
      for (int p = 0; p < NUM_NET_PORTS; p++) if (frame.dest_mask[p]) host_lost[p]++;
    end
  end
  $display("reset host counts: %0d host frames cut on s_axis, %0d lost whole", domain_host_cut,
           lost_frames);
  domain_check_counts(HOST_PORT, host_lost, domain_host_cut, domain_host_cut + lost_frames);
  domain_check_cuts(HOST_PORT);
endtask

// Host frames cut by a reset of the host domain after each number of beats
// from 1 to 6, with the first beat offered and not yet taken, between frames,
// and just after the last beat. The source offers a cut frame again from its
// start. A frame whose first beat was taken must arrive or count once as
// truncated at the host port, and one cut in mid-frame must do both.
localparam int HOST_CUT_OFFERED = -1;
localparam int HOST_CUT_BETWEEN = 0;
localparam int HOST_CUT_LAST = 7;

task automatic test_reset_host_beats();
  int targets[$];

  check_tx_stats = 0;
  allowed_errors = 32'(1 << ERR_PORT_DOWN);
  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'hC0, 8'h00);
  learn_stations();
  targets = '{rand_range(0, NUM_LINKS - 1), UPLINK_PORT_BASE + rand_range(0, NUM_UPLINKS - 1)};
  $display("reset host beats: directed frames to ports %0d and %0d", targets[0], targets[1]);

  for (int round = 0; round < 3; round++) begin
    for (int cut = HOST_CUT_OFFERED; cut <= HOST_CUT_LAST; cut++) begin
      tb_frame         frame;
      int              target;
      int unsigned     length;
      longint unsigned truncated_start;
      longint unsigned truncated_end;
      longint          truncated;
      bit              arrived_before;
      bit              arrived;

      target = targets[rand_range(0, 1)];
      length = (cut == HOST_CUT_LAST) ? rand_range(60, 120) : rand_range(100, 1500);
      stat_read(stat_index(HOST_PORT, STAT_DROP_BASE + DROP_TRUNCATED), truncated_start);
      frame = make_frame(HOST_PORT, station_mac(target, rand_range(0, 3)), length,
                         3'(rand_range(0, 7)));
      frame.directed  = 1;
      frame.dest_mask = 1 << target;
      void'(send(frame));

      // The source counts a beat at the falling edge before the rising edge
      // that takes it, so we reset just after that rising edge
      case (cut)
        HOST_CUT_OFFERED: wait (u_axis_source.current == frame && s_axis_tvalid === 1'b1);
        HOST_CUT_BETWEEN: begin
          for (int wait_us = 0; wait_us < 50 && !egress_start.exists({32'(target), frame.id}); wait_us++)
            #1000;
          #(rand_range(10, 500));
        end
        HOST_CUT_LAST: begin
          wait (tx_queue[HOST_PORT].size() == 0);
          @(posedge host_clk);
          #(rand_range(1, 30));
        end
        default: begin
          wait (u_axis_source.current == frame && u_axis_source.beat == cut);
          @(posedge host_clk);
          #1;
        end
      endcase
      arrived_before = egress_start.exists({32'(target), frame.id});
      domain_reset_host();
      drain();

      // A frame at risk in a reset is optional to the drain
      if (cut != HOST_CUT_LAST) begin
        for (int wait_us = 0; wait_us < 50 && !egress_start.exists({32'(target), frame.id}); wait_us++)
          #1000;
      end
      #2000;
      stat_read(stat_index(HOST_PORT, STAT_DROP_BASE + DROP_TRUNCATED), truncated_end);
      truncated = longint'(truncated_end - truncated_start);
      arrived = egress_start.exists({32'(target), frame.id});
      $display("reset host beats: cut %0d, frame %0d of %0d bytes to port %0d %s, %0d truncated",
               cut, frame.id, length, target, arrived ? "arrived" : "lost", truncated);
      if (!arrived && cut != HOST_CUT_LAST)
        tb_error($sformatf("reset host beats: frame %0d cut at %0d never arrived", frame.id, cut));
      if (cut == HOST_CUT_LAST) begin
        if (truncated != (arrived ? 0 : 1))
          tb_error($sformatf("reset host beats: frame %0d reset after its last beat %s and counts %0d truncated",
                             frame.id, arrived ? "arrived" : "was lost", truncated));
      end else if (truncated != ((cut > 0) ? 1 : 0)) begin
        tb_error($sformatf("reset host beats: frame %0d cut after %0d beats counts %0d truncated, expected %0d",
                           frame.id, cut, truncated, (cut > 0) ? 1 : 0));
      end
      if (cut == HOST_CUT_BETWEEN && !arrived_before)
        tb_error($sformatf("reset host beats: frame %0d had not arrived before the reset between frames",
                           frame.id));
    end
  end
endtask

task automatic run_domain_reset_test(input string name, output bit found);
  found = 1;
  case (name)
    "reset_uplink_counts": test_reset_uplink_counts();
    "reset_host_counts": test_reset_host_counts();
    "reset_host_beats": test_reset_host_beats();
    default: found = 0;
  endcase
endtask
