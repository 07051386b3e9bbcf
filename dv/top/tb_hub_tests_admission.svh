// Admission under load

// Thresholds out of the way on every (port, class)
task automatic admission_open_thresholds();
  for (int p = 0; p < NUM_PORTS; p++)
    for (int c = 0; c < NUM_CLASSES; c++)
      thresh_write(p, c, thresh_value(128, 15), thresh_value(64, 15));
endtask

// Copies of lossy uplink frames are not waited for by the drain, so we wait
// for every descriptor to come back
task automatic admission_wait_free();
  logic    [31:0] free;
  realtime        start;
  start = $realtime;
  do begin
    #5000;
    reg_read(REG_FREE_DESC, free);
  end while (free[13:0] != NUM_DESC && $realtime - start < 1_000_000);
endtask

// Both uplinks send broadcasts back to back, and the host one frame to a
// link for every host_every frames of each uplink
task automatic admission_flood(input int unsigned frames_per_uplink, input int unsigned length,
                               input int unsigned host_every, ref tb_frame host_frames[$]);
  int unsigned queued;
  queued = 0;
  fork
    for (int n = 0; n < frames_per_uplink; n++) begin
      for (int u = 0; u < NUM_UPLINKS; u++)
        void'(send(make_frame(UPLINK_PORT_BASE + u, 48'hFFFF_FFFF_FFFF, length, 3'd0), 1));
      queued++;
      while (tx_queue[UPLINK_PORT_BASE].size() > 4 || tx_queue[UPLINK_PORT_BASE+1].size() > 4) #20;
    end
    if (host_every != 0)
      for (int n = 0; n < (frames_per_uplink + host_every - 1) / host_every; n++) begin
        tb_frame frame;
        wait (queued >= host_every * n + 1);
        frame = make_frame(HOST_PORT, station_mac(n % NUM_LINKS, n % 4), 60, 3'd0);
        void'(send(frame));
        host_frames.push_back(frame);
      end
  join
  wait (tx_queue[UPLINK_PORT_BASE].size() == 0 && tx_queue[UPLINK_PORT_BASE+1].size() == 0);
endtask

// Every link stalled without credit and the host sink held, while both
// uplinks flood broadcasts and the host sends frames to the links. Every
// host frame that the host port took must leave once the links drain.
task automatic test_host_desc_hold();
  tb_frame         host_frames[$];
  longint unsigned no_desc_before;
  longint unsigned no_desc_after;
  logic     [31:0] free;
  int unsigned     missing;

  uplink_lossy = 1;
  learn_stations();
  admission_open_thresholds();
  drop_total(DROP_NO_DESC, no_desc_before);
  for (int s = 0; s < NUM_LINKS; s++) link_credit_hold[s] = 1;
  host_sink_hold = 1;
  #5000;

  admission_flood(500, 60, 3, host_frames);
  #20_000;
  reg_read(REG_FREE_DESC, free);
  drop_total(DROP_NO_DESC, no_desc_after);
  $display("admission: %0d host frames queued, %0d still waiting, FREE_DESC %0d, %0d copies without a descriptor",
           host_frames.size(), tx_queue[HOST_PORT].size(), free[13:0], no_desc_after - no_desc_before);
  if (no_desc_after == no_desc_before)
    tb_error("admission: the flood dropped no copy for want of a descriptor");

  for (int s = 0; s < NUM_LINKS; s++) link_credit_hold[s] = 0;
  host_sink_hold = 0;
  drain();
  admission_wait_free();
  missing = 0;
  foreach (host_frames[i]) begin
    int target;
    target = i % NUM_LINKS;
    if (!egress_start.exists({32'(target), host_frames[i].id})) begin
      missing++;
      $display("admission: host frame %0d to link %0d never left", host_frames[i].id, target);
    end
  end
  if (missing != 0)
    tb_error($sformatf("admission: %0d of %0d host frames lost", missing, host_frames.size()));
endtask

// Both uplinks send broadcasts back to back at line rate while every port
// drains. Neither uplink FIFO may overflow, whatever the copies' fate.
task automatic test_uplink_broadcast_rate();
  tb_frame         none           [$];
  int unsigned     length;
  longint unsigned overflow       [NUM_UPLINKS];
  longint unsigned overflow_before[NUM_UPLINKS];

  if (!$value$plusargs("length=%d", length)) length = 60;
  uplink_lossy = 1;
  learn_stations();
  for (int u = 0; u < NUM_UPLINKS; u++)
    drop_count(UPLINK_PORT_BASE + u, DROP_FIFO_OVERFLOW, overflow_before[u]);
  admission_flood(300, length, 0, none);
  drain();
  admission_wait_free();
  for (int u = 0; u < NUM_UPLINKS; u++) begin
    drop_count(UPLINK_PORT_BASE + u, DROP_FIFO_OVERFLOW, overflow[u]);
    $display("admission: uplink %0d, %0d-byte broadcasts, %0d dropped at its FIFO", u, length,
             overflow[u] - overflow_before[u]);
    if (overflow[u] != overflow_before[u])
      tb_error($sformatf("admission: uplink %0d dropped %0d of 300 frames at its FIFO", u,
                         overflow[u] - overflow_before[u]));
  end
endtask

// Both uplinks send 60-byte broadcasts at line rate while endpoint link 0
// sends 60-byte broadcasts too and every port drains. Together they need more
// destinations a second than the copy stage hands out.
task automatic test_uplink_rate_beside_link();
  tb_frame         none           [$];
  longint unsigned overflow       [NUM_UPLINKS];
  longint unsigned overflow_before[NUM_UPLINKS];

  uplink_lossy = 1;
  learn_stations();
  for (int u = 0; u < NUM_UPLINKS; u++)
    drop_count(UPLINK_PORT_BASE + u, DROP_FIFO_OVERFLOW, overflow_before[u]);
  fork
    admission_flood(300, 60, 0, none);
    for (int n = 0; n < 80; n++) void'(send(make_frame(0, 48'hFFFF_FFFF_FFFF, 60, 3'd0), 1));
  join
  drain();
  admission_wait_free();
  for (int u = 0; u < NUM_UPLINKS; u++) begin
    drop_count(UPLINK_PORT_BASE + u, DROP_FIFO_OVERFLOW, overflow[u]);
    $display("admission: uplink %0d beside link broadcasts, %0d dropped at its FIFO", u,
             overflow[u] - overflow_before[u]);
    if (overflow[u] != overflow_before[u])
      tb_error($sformatf("admission: uplink %0d dropped %0d of 300 frames at its FIFO", u,
                         overflow[u] - overflow_before[u]));
  end
endtask

// Uplinks at line rate beside endpoint links and the host

// Broadcast of the given stored length from one port
function automatic tb_frame beside_frame(input int port, input int unsigned length,
                                         input bit vlan, input logic [2:0] pcp);
  tb_frame frame;
  frame = new();
  frame.id = next_id++;
  frame.in_port = port;
  frame.data = build_frame(48'hFFFF_FFFF_FFFF, station_mac(port, rand_range(0, 3)), vlan, pcp,
                           12'd1, length, frame.id);
  frame.tclass = model.class_of(port, frame.data);
  frame.express = model.express_classes[port][frame.tclass];
  return frame;
endfunction

task automatic beside_read_drops(output longint unsigned counts[NUM_PORTS][NUM_DROP_REASONS]);
  for (int p = 0; p < NUM_PORTS; p++) begin
    counts[p][0] = 0;
    for (int r = 1; r < NUM_DROP_REASONS; r++) drop_count(p, drop_reason_e'(r), counts[p][r]);
  end
endtask

// Both uplinks send 60-byte untagged broadcasts back to back while the
// offered frames go to their ports at once, where credit or s_axis_tready
// paces them. No uplink frame may meet a full FIFO, and every copy must
// leave or be counted as a drop at its egress port.
task automatic beside_run(input string what, input int unsigned uplink_frames,
                          ref tb_frame offered[$]);
  tb_frame         flood        [$];
  longint unsigned at_start     [NUM_PORTS][NUM_DROP_REASONS];
  longint unsigned at_end       [NUM_PORTS][NUM_DROP_REASONS];
  longint unsigned delta        [NUM_PORTS][NUM_DROP_REASONS];
  longint unsigned lost_ingress [NUM_PORTS];
  longint unsigned room         [NUM_PORTS];
  longint unsigned uplink_space;
  int unsigned     missing      [NUM_PORTS];
  int unsigned     offered_lost [NUM_PORTS];
  int unsigned     offered_seen;
  int unsigned     offered_none;
  bit              senders      [NUM_PORTS];
  logic     [31:0] status;
  realtime         start;
  realtime         flood_done;
  realtime         offered_first;
  realtime         offered_last;

  uplink_lossy = 1;
  foreach (senders[p]) senders[p] = 0;
  foreach (offered[i]) senders[offered[i].in_port] = 1;
  beside_read_drops(at_start);

  // Flood and offered frames start together
  start = $realtime;
  for (int n = 0; n < uplink_frames; n++)
    for (int u = 0; u < NUM_UPLINKS; u++) begin
      tb_frame frame;
      frame = beside_frame(UPLINK_PORT_BASE + u, 60, 0, 3'd0);
      void'(send(frame, 1));
      flood.push_back(frame);
    end
  foreach (offered[i]) void'(send(offered[i], 1));
  wait (tx_queue[UPLINK_PORT_BASE].size() == 0 && tx_queue[UPLINK_PORT_BASE+1].size() == 0);
  flood_done = $realtime;
  drain();
  admission_wait_free();

  // Every copy out, and its last bytes at the far end
  reg_read(REG_FREE_DESC, status);
  if (status[13:0] != NUM_DESC)
    tb_error($sformatf("%s: %0d descriptors still in use %0.1f us after the start", what,
                       NUM_DESC - status[13:0], ($realtime - start) / 1000.0));
  #10_000;

  // Uplinks kept line rate
  for (int u = 0; u < NUM_UPLINKS; u++) begin
    realtime spacing;
    spacing = (flood[2*(uplink_frames-1)+u].t_first - flood[u].t_first) / (uplink_frames - 1);
    $display("%s: uplink %0d sent %0d frames, one every %0.2f ns", what, u, uplink_frames, spacing);
    if (spacing > 67.25)
      tb_error($sformatf("%s: uplink %0d sent below line rate, one frame every %0.2f ns", what, u,
                         spacing));
  end

  // Every offered frame taken
  for (int p = 0; p < NUM_PORTS; p++)
    if (senders[p] && !tx_idle(p))
      tb_error($sformatf("%s: port %0d still holds %0d frames, %0d outstanding", what, p,
                         tx_queue[p].size(), p < NUM_LINKS ? link_outstanding[p] : 0));
  offered_first = 0;
  offered_last = 0;
  foreach (offered[i]) begin
    if (offered_first == 0 || offered[i].t_first < offered_first)
      offered_first = offered[i].t_first;
    if (offered[i].t_first > offered_last) offered_last = offered[i].t_first;
  end
  $display("%s: %0d offered frames started from %0.1f to %0.1f us, flood over at %0.1f us", what,
           offered.size(), (offered_first - start) / 1000.0, (offered_last - start) / 1000.0,
           (flood_done - start) / 1000.0);

  // No FIFO overflow
  beside_read_drops(at_end);
  foreach (delta[p, r]) delta[p][r] = at_end[p][r] - at_start[p][r];
  for (int u = 0; u < NUM_UPLINKS; u++) begin
    $display("%s: uplink %0d, %0d of %0d frames dropped at its FIFO", what, u,
             delta[UPLINK_PORT_BASE+u][DROP_FIFO_OVERFLOW], uplink_frames);
    if (delta[UPLINK_PORT_BASE+u][DROP_FIFO_OVERFLOW] != 0)
      tb_error($sformatf("%s: uplink %0d dropped %0d of %0d frames at its FIFO", what, u,
                         delta[UPLINK_PORT_BASE+u][DROP_FIFO_OVERFLOW], uplink_frames));
  end
  reg_read(REG_ERR_STATUS, status);
  $display("%s: ERR_STATUS %08x", what, status);
  if (status[ERR_FIFO_OVERFLOW]) tb_error($sformatf("%s: ERR_FIFO_OVERFLOW is set", what));

  // Drops by reason and port
  for (int p = 0; p < NUM_PORTS; p++)
    for (int r = 1; r < NUM_DROP_REASONS; r++) begin
      drop_reason_e reason;
      reason = drop_reason_e'(r);
      if (delta[p][r] != 0)
        $display("%s: port %0d counted %0d as %s", what, p, delta[p][r], reason.name());
    end

  // A missing copy was either never admitted because its frame was dropped
  // at ingress, or dropped for room at its egress port. DROP_NO_SPACE at an
  // uplink counts frames it received as well as copies to it, which leaves
  // an uncertainty of that many.
  uplink_space = 0;
  for (int u = 0; u < NUM_UPLINKS; u++) uplink_space += delta[UPLINK_PORT_BASE+u][DROP_NO_SPACE];
  for (int p = 0; p < NUM_PORTS; p++) begin
    lost_ingress[p] = 0;
    for (int r = 1; r < NUM_DROP_REASONS; r++)
      if (!(drop_reason_e'(r) inside {DROP_NO_SPACE, DROP_NO_DESC, DROP_FANOUT, DROP_LATE,
                                      DROP_PORT_DOWN, DROP_POISON}))
        lost_ingress[p] += delta[p][r];
    room[p] = delta[p][DROP_NO_DESC] + delta[p][DROP_FANOUT];
    if (p < UPLINK_PORT_BASE || p >= HOST_PORT) room[p] += delta[p][DROP_NO_SPACE];
    if (delta[p][DROP_LATE] + delta[p][DROP_PORT_DOWN] + delta[p][DROP_POISON] != 0)
      tb_error($sformatf("%s: port %0d counted %0d late, %0d port-down and %0d poisoned copies",
                         what, p, delta[p][DROP_LATE], delta[p][DROP_PORT_DOWN],
                         delta[p][DROP_POISON]));
    if (senders[p] && lost_ingress[p] != 0)
      tb_error($sformatf("%s: port %0d dropped %0d of its own frames at ingress", what, p,
                         lost_ingress[p]));
  end
  offered_seen = 0;
  offered_none = 0;
  foreach (missing[p]) begin
    missing[p] = 0;
    offered_lost[p] = 0;
  end
  foreach (flood[i])
    for (int p = 0; p < NUM_PORTS; p++)
      if (p != flood[i].in_port && !egress_start.exists({32'(p), flood[i].id})) missing[p]++;
  foreach (offered[i]) begin
    int unsigned seen;
    seen = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p == offered[i].in_port) continue;
      if (egress_start.exists({32'(p), offered[i].id})) begin
        seen++;
      end else begin
        missing[p]++;
        offered_lost[p]++;
      end
    end
    offered_seen += seen;
    if (seen == 0) offered_none++;
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    longint unsigned accounted;
    accounted = room[p];
    for (int q = 0; q < NUM_PORTS; q++) if (q != p) accounted += lost_ingress[q];
    $display("%s: port %0d, %0d copies missing (%0d of offered frames), %0d accounted for", what,
             p, missing[p], offered_lost[p], accounted);
    if (missing[p] < accounted || missing[p] > accounted + uplink_space)
      tb_error($sformatf(
               "%s: port %0d is missing %0d copies, drops account for %0d to %0d", what, p,
               missing[p], accounted, accounted + uplink_space));
  end
  $display("%s: offered frames %0d, copies delivered %0d of %0d, %0d frames with no copy out",
           what, offered.size(), offered_seen, offered.size() * (NUM_PORTS - 1), offered_none);
endtask

// Endpoint link beside_link sends beside_packets 60-byte broadcasts of class
// 0, preemptable, each in one link frame
task automatic test_uplink_rate_link_packets();
  tb_frame     offered[$];
  int unsigned link;
  int unsigned packets;
  if (!$value$plusargs("beside_link=%d", link)) link = 2;
  if (!$value$plusargs("beside_packets=%d", packets)) packets = 300;
  if (link >= NUM_LINKS) $fatal(1, "beside_link=%0d is no endpoint link", link);
  for (int n = 0; n < packets; n++) offered.push_back(beside_frame(link, 60, 0, 3'd0));
  if (offered[0].tclass != 0 || offered[0].express)
    $fatal(1, "link %0d packets go in class %0d, express %0b", link, offered[0].tclass,
           offered[0].express);
  beside_run($sformatf("beside link %0d", link), 300, offered);
endtask

// Every endpoint link sends 60-byte broadcasts in express classes 6 and 7
task automatic test_uplink_rate_express_links();
  tb_frame     offered[$];
  int unsigned packets;
  if (!$value$plusargs("beside_packets=%d", packets)) packets = 300;
  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'hC0, 8'h00);
  for (int n = 0; n < packets; n++)
    for (int i = 0; i < NUM_LINKS; i++)
      offered.push_back(beside_frame(i, 60, 1, 3'(rand_range(6, 7))));
  foreach (offered[i])
    if (!offered[i].express) $fatal(1, "link packet %0d is not express", offered[i].id);
  beside_run("beside express links", 300, offered);
endtask

// The host sends 60-byte broadcasts as fast as s_axis_tready allows
task automatic test_uplink_rate_host();
  tb_frame     offered[$];
  int unsigned packets;
  if (!$value$plusargs("beside_packets=%d", packets)) packets = 300;
  for (int n = 0; n < packets; n++) offered.push_back(beside_frame(HOST_PORT, 60, 0, 3'd0));
  beside_run("beside host", 300, offered);
endtask

// Both uplinks flood 60-byte broadcasts while endpoint link 1 broadcasts
// express frames at its own line rate, link 2 sends preemptable broadcasts
// of hold class 3 and the host sends class 3 broadcasts. The uplinks and
// the express frames alone ask for more commits than admission hands out,
// so link 2 and the host move only on the turns a waiting level is given.
// Link 2 must keep its link up, and every class 3 frame must reach the hub.
task automatic test_uplink_rate_starve();
  localparam int HOLD_LINK = 2;
  localparam int EXPRESS_LINK = 1;
  localparam logic [2:0] HOLD_CLASS = 3'd3;
  tb_frame         offered        [$];
  tb_frame         hold_frames    [$];
  tb_frame         host_frames    [$];
  int unsigned     flood;
  int unsigned     express_packets;
  int unsigned     hold_packets;
  int unsigned     host_packets;
  longint unsigned received_before[NUM_PORTS];
  longint unsigned received_after [NUM_PORTS];
  longint unsigned naks_before;
  longint unsigned naks_after;
  longint unsigned ups_before;
  longint unsigned ups_after;
  int unsigned     replays_before;
  int unsigned     resyncs_before;
  int unsigned     worst_count;
  bit              sampling;
  realtime         hold_out       [$];
  realtime         longest_wait;
  int unsigned     hold_copies;
  int unsigned     hold_none;
  int unsigned     host_short;
  logic     [31:0] status;

  if (!$value$plusargs("flood=%d", flood)) flood = 1500;
  if (!$value$plusargs("express_packets=%d", express_packets)) express_packets = flood * 3 / 10;
  if (!$value$plusargs("hold_packets=%d", hold_packets)) hold_packets = 300;
  if (!$value$plusargs("host_packets=%d", host_packets)) host_packets = 100;
  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'hC0, 8'(1 << HOLD_CLASS));

  // Link 2 still holds credit granted while class 3 was a drop class, so
  // we let it spend that before the flood.
  for (int n = 0; n < 64; n++) void'(send(beside_frame(HOLD_LINK, 60, 1, HOLD_CLASS)));
  drain();
  admission_wait_free();

  // Offered frames
  for (int n = 0; n < int'(express_packets); n++)
    offered.push_back(beside_frame(EXPRESS_LINK, 60, 1, 3'(rand_range(6, 7))));
  for (int n = 0; n < int'(hold_packets); n++) begin
    hold_frames.push_back(beside_frame(HOLD_LINK, 60, 1, HOLD_CLASS));
    offered.push_back(hold_frames[n]);
  end
  for (int n = 0; n < int'(host_packets); n++) begin
    host_frames.push_back(beside_frame(HOST_PORT, 60, 1, HOLD_CLASS));
    offered.push_back(host_frames[n]);
  end
  foreach (offered[i])
    if (offered[i].express != (offered[i].in_port == EXPRESS_LINK) ||
        (offered[i].in_port != EXPRESS_LINK && offered[i].tclass != HOLD_CLASS))
      $fatal(1, "starve: frame %0d from port %0d goes in class %0d, express %0b", offered[i].id,
             offered[i].in_port, offered[i].tclass, offered[i].express);

  // Baselines
  for (int p = 0; p < NUM_PORTS; p++)
    stat_read(stat_index(p, STAT_RX_FRAMES), received_before[p]);
  stat_read(stat_index(HOLD_LINK, 8), naks_before);
  stat_read(stat_index(HOLD_LINK, 12), ups_before);
  replays_before = link_replays[HOLD_LINK];
  resyncs_before = link_resyncs[HOLD_LINK];

  // Highest replay count the endpoint of link 2 reaches
  worst_count = 0;
  sampling = 1;
  fork
    while (sampling) begin
      @(posedge link_clk[HOLD_LINK]);
      if (g_link[HOLD_LINK].u_bfm.replay_count > worst_count)
        worst_count = g_link[HOLD_LINK].u_bfm.replay_count;
    end
  join_none
  beside_run("starve", flood, offered);
  sampling = 0;

  // Figures
  for (int p = 0; p < NUM_PORTS; p++)
    stat_read(stat_index(p, STAT_RX_FRAMES), received_after[p]);
  stat_read(stat_index(HOLD_LINK, 8), naks_after);
  stat_read(stat_index(HOLD_LINK, 12), ups_after);
  hold_copies = 0;
  hold_none = 0;
  foreach (hold_frames[i]) begin
    realtime first_out;
    first_out = 0;
    for (int p = 0; p < NUM_PORTS; p++)
      if (p != HOLD_LINK && egress_start.exists({32'(p), hold_frames[i].id})) begin
        hold_copies++;
        if (first_out == 0 || egress_start[{32'(p), hold_frames[i].id}] < first_out)
          first_out = egress_start[{32'(p), hold_frames[i].id}];
      end
    if (first_out == 0) hold_none++;
    else hold_out.push_back(first_out);
  end
  hold_out.sort();
  longest_wait = 0;
  for (int k = 1; k < hold_out.size(); k++)
    if (hold_out[k] - hold_out[k-1] > longest_wait) longest_wait = hold_out[k] - hold_out[k-1];
  host_short = 0;
  foreach (host_frames[i])
    for (int p = 0; p < HOST_PORT; p++)
      if (!egress_start.exists({32'(p), host_frames[i].id})) begin
        host_short++;
        break;
      end
  reg_read(REG_ERR_STATUS, status);
  $display("starve: link %0d replays %0d, highest replay count %0d of %0d, %0d naks from the hub, %0d re-syncs, %0d link up events",
           HOLD_LINK, link_replays[HOLD_LINK] - replays_before, worst_count,
           link_replay_limit[HOLD_LINK], naks_after - naks_before,
           link_resyncs[HOLD_LINK] - resyncs_before, ups_after - ups_before);
  $display("starve: link %0d, hub received %0d of %0d class %0d frames, %0d copies out, %0d frames with none, longest wait between frames %0.1f us",
           HOLD_LINK, received_after[HOLD_LINK] - received_before[HOLD_LINK], hold_packets,
           HOLD_CLASS, hold_copies, hold_none, longest_wait / 1000.0);
  $display("starve: host, hub received %0d of %0d frames, %0d short of a copy; link %0d received %0d of %0d express frames",
           received_after[HOST_PORT] - received_before[HOST_PORT], host_packets, host_short,
           EXPRESS_LINK, received_after[EXPRESS_LINK] - received_before[EXPRESS_LINK],
           express_packets);

  // Link 2 kept up and lost nothing
  if (link_resyncs[HOLD_LINK] != resyncs_before || ups_after != ups_before)
    tb_error($sformatf("starve: link %0d re-synced %0d times", HOLD_LINK,
                       link_resyncs[HOLD_LINK] - resyncs_before));
  if (status[ERR_REPLAY_LIMIT] || status[ERR_PORT_DOWN])
    tb_error($sformatf("starve: ERR_STATUS %08x shows a replay limit or a port down", status));
  if (received_after[HOLD_LINK] - received_before[HOLD_LINK] != hold_packets)
    tb_error($sformatf("starve: hub received %0d of %0d class %0d frames from link %0d",
                       received_after[HOLD_LINK] - received_before[HOLD_LINK], hold_packets,
                       HOLD_CLASS, HOLD_LINK));

  // Host copies find a descriptor and are never dropped for space in a
  // hold class, so every one must leave
  if (received_after[HOST_PORT] - received_before[HOST_PORT] != host_packets)
    tb_error($sformatf("starve: hub received %0d of %0d host frames",
                       received_after[HOST_PORT] - received_before[HOST_PORT], host_packets));
  if (host_short != 0)
    tb_error($sformatf("starve: %0d of %0d host frames miss a copy", host_short, host_packets));
endtask

task automatic run_admission_test(input string name, output bit found);
  found = 1;
  case (name)
    "host_desc_hold": test_host_desc_hold();
    "uplink_broadcast_rate": test_uplink_broadcast_rate();
    "uplink_rate_beside_link": test_uplink_rate_beside_link();
    "uplink_rate_link_packets": test_uplink_rate_link_packets();
    "uplink_rate_express_links": test_uplink_rate_express_links();
    "uplink_rate_host": test_uplink_rate_host();
    "uplink_rate_starve": test_uplink_rate_starve();
    default: found = 0;
  endcase
endtask
