// Hub top-level tests of drains, holds under replay and window starts, included into tb_hub

// Gate list of one link for the hold tests, entries as gates, operation and
// end time within the cycle, put in operation 20 us ahead
task automatic timing_gate_list(input int link, input logic [7:0] gates[$], input int ops[$],
                                input int unsigned ends_ns[$], input int unsigned cycle_ns);
  logic [31:0] data;
  logic [31:0] now_ns;
  int          bank;
  int unsigned begin_ns;
  reg_read(gcl_reg(link, GCL_CTRL), data);
  bank = data[4] ? 0 : 1;
  begin_ns = 0;
  foreach (gates[k]) begin
    gcl_entry(link, bank, k, gates[k], ops[k], ends_ns[k] - begin_ns);
    begin_ns = ends_ns[k];
  end
  reg_write(gcl_reg(link, GCL_ADMIN_LEN), gates.size());
  reg_write(gcl_reg(link, GCL_ADMIN_BASE_NS), 0);
  reg_write(gcl_reg(link, GCL_ADMIN_BASE_SEC), 0);
  reg_write(gcl_reg(link, GCL_ADMIN_CYCLE), cycle_ns);
  reg_write(gcl_reg(link, GCL_GUARD), 0);
  reg_read(REG_TIME_NS, now_ns);
  reg_write(gcl_reg(link, GCL_SWAP_NS), now_ns + 20_000);
  reg_write(gcl_reg(link, GCL_SWAP_SEC), 0);
  reg_write(gcl_reg(link, GCL_CTRL), 32'h3);
  do reg_read(gcl_reg(link, GCL_CTRL), data); while (data[1]);
endtask

// Class 0 frames from the host to one link, one every spacing_ns, until the
// given PTP time
task automatic timing_class0_stream(input int link, input real until_ns, input int min_length,
                                    input int max_length, input real spacing_ns);
  while (ptp_at($realtime) < until_ns) begin
    tb_frame frame;
    frame = make_frame(HOST_PORT, station_mac(link, 0), rand_range(min_length, max_length), 3'd0);
    frame.directed = 1;
    frame.dest_mask = 1 << link;
    frame.class_valid = 1;
    frame.tclass = 0;
    void'(send(frame));
    #(spacing_ns);
  end
endtask

// A hold 500 ns ahead of a class 7 window on link 2 and released as the
// window closes. Preemptable class 0 frames keep the link busy, and their
// gate is closed for the window, so a frame caught by the hold is put back.
// In every cycle the endpoint drops one good link frame and naks it at a
// random time up to 1.2 us before the hold's tag, so a replay meets the hold.
//
// From the tag to the release no preemptable start word may leave, apart
// from an empty abort link frame, and the preemptable link frame in progress
// must end within 224 ns and one link clock of the tag. A replayed
// preemptable link frame may start ahead of the tag only if it ends before
// it. No link frame may be on the wire while its gate is closed, and the
// express frame must start within two port clocks of its window's opening or
// be counted as DROP_LATE.
task automatic test_hold_replay();
  localparam int LINK = 2;
  localparam int unsigned CYCLE_NS = 20_000;
  localparam int unsigned HOLD_AT_NS = 8_000;
  localparam int unsigned WINDOW_AT_NS = 8_500;
  localparam int unsigned RELEASE_AT_NS = 9_500;
  // Tail of a cut link frame: 64 payload bytes, CRC and terminator, 35 words
  localparam real CUT_NS = 224.0;
  localparam real CLOCK_NS = 6.4;
  // Longest replayed link frame, 134 words
  localparam real REPLAY_NS = 857.6;
  logic            [ 7:0] gates            [$];
  int                     ops              [$];
  int unsigned            ends_ns          [$];
  int unsigned            cycles;
  real                    first_cycle;
  real                    nak_at           [$];
  tb_frame                express          [$];
  longint unsigned        late_before;
  longint unsigned        late_after;
  int unsigned            express_seen;
  int unsigned            express_timed;
  int unsigned            replays_met;
  real                    worst_stop;
  real                    worst_start;

  cycles = test_frames < 12 ? 12 : test_frames;
  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'h80, 8'h01);
  learn_stations();
  ptp_calibrate();

  // Hold, class 7 window with class 0 closed, release
  gates   = '{8'h7F, 8'h7F, 8'h80, 8'h7F};
  ops     = '{0, 1, 0, 2};
  ends_ns = '{HOLD_AT_NS, WINDOW_AT_NS, RELEASE_AT_NS, CYCLE_NS};
  timing_gate_list(LINK, gates, ops, ends_ns, CYCLE_NS);
  stat_read(stat_index(LINK, STAT_DROP_BASE + DROP_LATE), late_before);

  first_cycle = CYCLE_NS * ($floor(ptp_at($realtime) / CYCLE_NS) + 2);
  g_link[LINK].u_bfm.wire_log.delete();
  g_link[LINK].u_bfm.wire_resent.delete();
  g_link[LINK].u_bfm.wire_log_on = 1;
  fork
    timing_class0_stream(LINK, first_cycle + cycles * CYCLE_NS, 300, 1500, 2_500.0);
    for (int k = 0; k < cycles; k++) begin
      tb_frame frame;
      #(first_cycle + k * CYCLE_NS + WINDOW_AT_NS - 2_000.0 - ptp_at($realtime));
      frame = make_frame(HOST_PORT, station_mac(LINK, 1), 200, 3'd7);
      frame.directed = 1;
      frame.dest_mask = 1 << LINK;
      frame.class_valid = 1;
      frame.tclass = 7;
      express.push_back(frame);
      void'(send(frame, 1));
    end
    for (int k = 0; k < cycles; k++) begin
      real at;
      at = first_cycle + k * CYCLE_NS + HOLD_AT_NS - real'(rand_range(0, 1200));
      #(at - ptp_at($realtime));
      nak_at.push_back(at);
      link_fake_naks[LINK] = 1;
      #(first_cycle + k * CYCLE_NS + RELEASE_AT_NS - ptp_at($realtime));
      link_fake_naks[LINK] = 0;
    end
  join
  drain();
  g_link[LINK].u_bfm.wire_log_on = 0;

  // Wire times in PTP time at the launching edge. The far end samples half a
  // clock after it.
  replays_met   = 0;
  express_seen  = 0;
  express_timed = 0;
  worst_stop    = -1e9;
  worst_start   = -1e9;
  for (int k = 0; k < cycles; k++) begin
    real hold_at;
    real window_at;
    real release_at;
    real last_stop;
    real express_start;
    bit  met;
    hold_at       = first_cycle + k * CYCLE_NS + HOLD_AT_NS;
    window_at     = first_cycle + k * CYCLE_NS + WINDOW_AT_NS;
    release_at    = first_cycle + k * CYCLE_NS + RELEASE_AT_NS;
    last_stop     = -1e9;
    express_start = -1e9;
    met           = 0;
    foreach (g_link[LINK].u_bfm.wire_log[i]) begin
      real         start;
      real         stop;
      bit          resent;
      bit          empty_abort;
      string       kind;
      int unsigned bytes;
      start  = ptp_at(g_link[LINK].u_bfm.wire_log[i].t_start - CLOCK_NS / 2);
      stop   = ptp_at(g_link[LINK].u_bfm.wire_log[i].t_end - CLOCK_NS / 2);
      resent = g_link[LINK].u_bfm.wire_resent[i];
      bytes  = g_link[LINK].u_bfm.wire_log[i].bytes;
      kind   = resent ? "replayed" : "new";
      if (stop < hold_at - CYCLE_NS / 2 || start > release_at + 2_000) continue;

      // Express: inside its window, first transmissions only
      if (g_link[LINK].u_bfm.wire_log[i].hdr.express) begin
        if (resent) continue;
        if (start < window_at - CLOCK_NS || stop > release_at + CLOCK_NS)
          tb_error($sformatf(
                   "hold replay: cycle %0d, express link frame on the wire from %0.1f to %0.1f ns after its window opened, outside the window",
                   k, start - window_at, stop - window_at));
        if (express_start < 0) express_start = start;
        continue;
      end

      empty_abort = g_link[LINK].u_bfm.wire_log[i].term == K_ABORT && bytes == 0;
      if (resent && bytes != 0 && start > hold_at - REPLAY_NS && start < release_at + 1_000)
        met = 1;
      if (empty_abort) continue;

      // No preemptable start from the tag to the release
      if (start > hold_at + CLOCK_NS && start < release_at - CLOCK_NS)
        tb_error($sformatf(
                 "hold replay: cycle %0d, %s preemptable link frame of %0d bytes starts %0.1f ns after the hold",
                 k, kind, bytes, start - hold_at));

      // The link frame in progress at the tag
      if (start <= hold_at + CLOCK_NS && stop > hold_at) begin
        if (stop > last_stop) last_stop = stop;
        if (stop > hold_at + CUT_NS + CLOCK_NS)
          tb_error($sformatf(
                   "hold replay: cycle %0d, %s preemptable link frame of %0d bytes ends %0.1f ns after the hold",
                   k, kind, bytes, stop - hold_at));
        else if (resent && stop > hold_at + CLOCK_NS)
          tb_error($sformatf(
                   "hold replay: cycle %0d, replayed preemptable link frame of %0d bytes starts %0.1f ns before the hold and ends %0.1f ns after it",
                   k, bytes, hold_at - start, stop - hold_at));
      end

      // Class 0 gate closed for the window, replays are not gated
      if (!resent && start < release_at - CLOCK_NS && stop > window_at + CLOCK_NS)
        tb_error($sformatf(
                 "hold replay: cycle %0d, preemptable link frame on the wire from %0.1f to %0.1f ns after the class 0 gate closed",
                 k, start - window_at, stop - window_at));
    end
    if (met) replays_met++;
    if (last_stop > worst_stop) worst_stop = last_stop;
    if (express_start >= 0) begin
      express_timed++;
      if (express_start - window_at > worst_start) worst_start = express_start - window_at;
      if (express_start < window_at || express_start > window_at + 2 * CLOCK_NS)
        tb_error($sformatf("hold replay: cycle %0d, express frame starts %0.1f ns after its window",
                           k, express_start - window_at));
    end
    $display(
        "hold replay: cycle %0d, nak armed %0.0f ns before the hold, replay %s the hold, preemptable stops %0.1f ns after the hold, express %s",
        k, hold_at - nak_at[k], met ? "meets" : "misses", last_stop > 0 ? last_stop - hold_at : 0.0,
        express_start >= 0 ? $sformatf("starts %0.1f ns after its window", express_start - window_at) :
        "not sent");
  end

  // Every express frame sent in its window or counted as late
  foreach (express[i]) if (egress_start.exists({32'(LINK), express[i].id})) express_seen++;
  stat_read(stat_index(LINK, STAT_DROP_BASE + DROP_LATE), late_after);
  $display(
      "hold replay: %0d cycles, %0d with a replay at the hold, %0d express frames sent and %0d counted late, naks %0d, replays seen %0d",
      cycles, replays_met, express_seen, late_after - late_before, link_naks_sent[LINK],
      link_resent_seen[LINK]);
  if (express_seen != express_timed)
    tb_error($sformatf("hold replay: %0d express frames arrived, %0d of them in a window",
                       express_seen, express_timed));
  if (longint'(express_seen) + longint'(late_after - late_before) != longint'(express.size()))
    tb_error($sformatf("hold replay: %0d express frames, %0d sent and %0d counted as DROP_LATE",
                       express.size(), express_seen, late_after - late_before));
  if (replays_met == 0) tb_error("hold replay: no replay met a hold");
endtask

// Gate accuracy of windows whose first frame is a put-back copy. Class 0 of
// link 3 is open for the first 12 us of every 20 us cycle, and two 1,500-byte
// frames wait for each of its windows. An express class 7 frame from the
// host, ungated, reaches the link about 8 us into the cycle and cuts the
// second, which can then no longer end before its gate closes, so the link
// aborts it and puts it back, and it heads the next window. Its start must
// be 0 to 2 port clocks (12.8 ns) after the opening, taken at the launching
// edge against PTP time as in the gate accuracy test.
task automatic test_gate_accuracy_putback();
  localparam int LINK = 3;
  localparam int unsigned CYCLE_NS = 20_000;
  localparam int unsigned OPEN_NS = 12_000;
  localparam int unsigned EXPRESS_AT_NS = 6_500;
  localparam int unsigned QUEUE_AT_NS = 14_000;
  localparam real HALF_CLOCK_NS = 3.2;
  logic        [7:0] gates        [$];
  int                ops          [$];
  int unsigned       ends_ns      [$];
  int unsigned       cycles;
  real               first_cycle;
  bit                put_back     [int unsigned];
  bit                class0       [int unsigned];
  int unsigned       measured;
  int unsigned       others;
  int unsigned       off_target;
  real               best;
  real               worst;

  cycles = test_frames < 24 ? 24 : test_frames;
  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'h80, 8'h01);
  learn_stations();
  ptp_calibrate();

  // Class 0 open, then class 7 only
  gates   = '{8'hFF, 8'h80};
  ops     = '{0, 0};
  ends_ns = '{OPEN_NS, CYCLE_NS};
  timing_gate_list(LINK, gates, ops, ends_ns, CYCLE_NS);

  // One more class 0 frame queued while the gate is closed, one express
  // frame in every window
  first_cycle = CYCLE_NS * ($floor(ptp_at($realtime) / CYCLE_NS) + 2);
  link_aborted_ids[LINK].delete();
  for (int k = -1; k < int'(cycles); k++) begin
    tb_frame frame;
    #(first_cycle + real'(k) * CYCLE_NS + QUEUE_AT_NS - ptp_at($realtime));
    for (int n = 0; n < (k < 0 ? 2 : 1); n++) begin
      frame = make_frame(HOST_PORT, station_mac(LINK, 0), 1500, 3'd0);
      frame.directed = 1;
      frame.dest_mask = 1 << LINK;
      frame.class_valid = 1;
      frame.tclass = 0;
      class0[frame.id] = 1;
      void'(send(frame));
    end
    if (k + 1 >= int'(cycles)) break;
    #(first_cycle + real'(k + 1) * CYCLE_NS + EXPRESS_AT_NS - ptp_at($realtime));
    frame = make_frame(HOST_PORT, station_mac(LINK, 1), 1000, 3'd7);
    frame.directed = 1;
    frame.dest_mask = 1 << LINK;
    frame.class_valid = 1;
    frame.tclass = 7;
    void'(send(frame));
  end
  drain();
  for (int i = 0; i < link_aborted_ids[LINK].size(); i++) put_back[link_aborted_ids[LINK][i]] = 1;

  // First class 0 start at or after each opening
  measured   = 0;
  others     = 0;
  off_target = 0;
  best       = 1e9;
  worst      = -1e9;
  for (int k = 1; k < cycles; k++) begin
    real         opening;
    real         first_start;
    int unsigned first_id;
    real         offset;
    opening = first_cycle + k * CYCLE_NS;
    first_start = 1e18;
    first_id = 0;
    foreach (egress_start[key]) begin
      real start;
      if (key[63:32] != LINK || !class0.exists(key[31:0])) continue;
      start = ptp_edge_ns + (egress_start[key] - HALF_CLOCK_NS - ptp_edge_at);
      if (start >= opening - 100.0 && start < first_start) begin
        first_start = start;
        first_id = key[31:0];
      end
    end
    if (first_start > opening + CYCLE_NS / 2) begin
      tb_error($sformatf("gate accuracy putback: no class 0 frame in the window at %0.0f ns",
                         opening));
      continue;
    end
    offset = first_start - opening;
    offset = real'($rtoi(1000.0 * offset + (offset < 0 ? -0.5 : 0.5))) / 1000.0;
    if (!put_back.exists(first_id)) begin
      others++;
      $display("gate accuracy putback: window at %0.0f ns starts with frame %0d, not put back, %0.1f ns after the opening",
               opening, first_id, offset);
    end else begin
      measured++;
      if (offset < best) best = offset;
      if (offset > worst) worst = offset;
    end
    if (offset < 0.0 || offset > 12.8) begin
      off_target++;
      $display("gate accuracy putback: window at %0.0f ns, first frame %0d starts %0.1f ns off",
               opening, first_id, offset);
    end
  end
  $display(
      "gate accuracy putback: link %0d, put-back copies first in %0d windows, starting %0.1f to %0.1f ns after the opening, %0d windows led by another frame, %0d copies put back",
      LINK, measured, best, worst, others, put_back.num());
  if (off_target != 0)
    tb_error($sformatf("gate accuracy putback: %0d first starts outside 0 to 12.8 ns", off_target
             ));
  if (measured < (cycles - 1) / 2)
    tb_error($sformatf(
             "gate accuracy putback: a put-back copy led only %0d of %0d windows", measured,
             cycles - 1));
endtask

// Express latency from an idle link (source) to an idle link (target) while
// both uplinks and, with host_load, the host flood VLAN 2, which holds every
// port but the target. Each express packet is timed from the link clock that
// presents the terminator of its last link frame at the source to where the
// far end of the target samples the start word, as in latency_express.
task automatic test_latency_express_overload(input bit host_load);
  localparam int LOAD_FRAMES = 1500;
  localparam vid_t LOAD_VID = 12'd2;
  localparam mac_t BROADCAST = 48'hFFFF_FFFF_FFFF;
  int                 source;
  int                 target;
  int                 tclass;
  tb_frame            express      [$];
  tb_frame            uplink_first;
  tb_frame            uplink_last;
  realtime            load_start;
  realtime            load_end;
  int unsigned        host_taken;
  int unsigned        timed;
  int unsigned        over;
  real                worst;
  real                total;
  logic        [31:0] cells;
  logic        [31:0] descs;

  source = rand_range(0, NUM_LINKS - 1);
  do target = rand_range(0, NUM_LINKS - 1); while (target == source);
  tclass = rand_range(4, 7);
  $display("latency overload: link %0d to link %0d, class %0d, host %s", source, target, tclass,
           host_load ? "loaded" : "silent");

  // Stations, the load VLAN and the classes
  for (int p = 0; p < NUM_PORTS; p++) fdb_insert(station_mac(p, 0), 12'd1, port_mask_t'(1) << p, 0);
  vlan_write(LOAD_VID, active_ports & ~(port_mask_t'(1) << target));
  for (int i = 0; i < NUM_LINKS; i++)
    set_class_mode(i, 8'(1 << tclass), i == source ? 8'(1 << tclass) : 8'h00);
  #5000;

  // Background broadcasts, every copy may be lost. Uplink starts stay in
  // lane 0, so that back-to-back 60-byte frames come every 70.4 ns.
  for (int j = 0; j < NUM_UPLINKS; j++) xgmii_start_lane4[j] = 0;
  for (int n = 0; n < LOAD_FRAMES; n++) begin
    for (int p = UPLINK_PORT_BASE; p <= HOST_PORT; p++) begin
      tb_frame frame;
      if (p == HOST_PORT && !host_load) continue;
      frame = make_frame(p, BROADCAST, 60, 3'd0);
      frame.data =
          build_frame(BROADCAST, station_mac(p, rand_range(0, 3)), 1, 3'd0, LOAD_VID, 60, frame.id);
      void'(send(frame, 1));
      if (p == UPLINK_PORT_BASE && n == 0) uplink_first = frame;
      if (p == UPLINK_PORT_BASE) uplink_last = frame;
    end
  end
  load_start = $realtime;
  host_taken = u_axis_source.frames_sent;

  // Express packets while the load lasts
  #(rand_range(1500, 3000));
  while (tx_queue[UPLINK_PORT_BASE].size() != 0 || tx_queue[UPLINK_PORT_BASE+1].size() != 0 ||
         tx_queue[HOST_PORT].size() != 0) begin
    tb_frame frame;
    frame = make_frame(source, station_mac(target, 0), rand_range(60, 259), 3'(tclass));
    express.push_back(frame);
    void'(send(frame));
    #(rand_range(1500, 3000));
  end
  host_taken = u_axis_source.frames_sent - host_taken;
  load_end   = $realtime;
  drain();
  $display(
      "latency overload: uplink 8 sent a frame every %0.1f ns, host took %0d frames in %0.1f us, %0d express packets",
      (uplink_last.t_first - uplink_first.t_first) / (LOAD_FRAMES - 1), host_taken,
      (load_end - load_start) / 1000.0, express.size());

  // Latency of every express packet in core cycles
  timed = 0;
  over  = 0;
  worst = 0.0;
  total = 0.0;
  foreach (express[i]) begin
    longint unsigned key;
    real             cycles;
    key = {32'(target), express[i].id};
    if (!egress_start.exists(key)) begin
      tb_error($sformatf(
               "latency overload: express packet %0d never reached link %0d", express[i].id, target
               ));
      continue;
    end
    cycles = (egress_start[key] - express[i].t_last) / CORE_PERIOD_NS;
    timed++;
    total += cycles;
    if (cycles > worst) worst = cycles;
    if (cycles > LATENCY_TARGET_CYCLES) begin
      over++;
      $display(
          "latency overload: packet %0d of %0d bytes, %0.1f us into the load, %0.1f core cycles",
          express[i].id, express[i].data.size(), (express[i].t_last - load_start) / 1000.0, cycles);
    end
  end
  if (timed != 0)
    $display(
        "latency overload: %0d express packets, worst %0.1f, mean %0.1f core cycles (limit %0d), %0d over",
        timed,
        worst,
        total / timed,
        LATENCY_TARGET_CYCLES,
        over
    );
  if (timed == 0) tb_error("latency overload: no express packet was timed");
  if (over != 0)
    tb_error($sformatf(
             "latency overload: %0d of %0d express packets over %0d core cycles, worst %0.1f",
             over,
             timed,
             LATENCY_TARGET_CYCLES,
             worst
             ));

  // Copies that may be lost do not hold up drain, so the links can still
  // have a long queue of broadcasts. Wait for the buffer to empty, so that
  // the end checks compare settled counters.
  do begin
    #2000;
    reg_read(REG_FREE_CELLS, cells);
    reg_read(REG_FREE_DESC, descs);
  end while ((cells[13:0] != NUM_CELLS || descs[13:0] != NUM_DESC) &&
             $realtime - load_start < 2_000_000);
endtask

// Load of the host latency test
bit latency_host_stop;
tb_frame latency_host_sent[NUM_PORTS][$];

// Broadcasts of class 0 from one port in VLAN vid, kept a few frames deep in
// its queue until latency_host_stop is set, every one of them optional
task automatic latency_host_feed(input int port, input vid_t vid, input int depth);
  localparam mac_t BROADCAST = 48'hFFFF_FFFF_FFFF;
  while (!latency_host_stop) begin
    while (tx_queue[port].size() < depth) begin
      tb_frame frame;
      frame = make_frame(port, BROADCAST, 60, 3'd0);
      frame.data =
          build_frame(BROADCAST, station_mac(port, rand_range(0, 3)), 1, 3'd0, vid, 60, frame.id);
      void'(send(frame, 1));
      latency_host_sent[port].push_back(frame);
    end
    #100;
  end
endtask

// Mean spacing of the frames a port has started, in ns
function automatic real latency_host_spacing(input tb_frame sent[$], output int unsigned count);
  realtime first;
  realtime last;
  count = 0;
  first = 0;
  last  = 0;
  foreach (sent[i]) begin
    if (sent[i].t_first == 0) continue;
    if (count == 0 || sent[i].t_first < first) first = sent[i].t_first;
    if (sent[i].t_first > last) last = sent[i].t_first;
    count++;
  end
  return count > 1 ? (last - first) / (count - 1) : 0.0;
endfunction

// Express latency of host frames to link 7, which is otherwise idle, while
// links 0 to 6 flood VLAN 2 with class 0 broadcasts as fast as their credit
// allows and, with uplink_load, both uplinks do so at line rate. Link 7 is
// left out of VLAN 2. Each frame is timed from the host clock edge that
// takes its tlast beat to the link clock edge that launches its start word.
task automatic test_latency_express_host(input bit uplink_load);
  localparam int TARGET = 7;
  localparam vid_t LOAD_VID = 12'd2;
  tb_frame                express        [          $];
  realtime                load_start;
  realtime                load_end;
  real                    host_half;
  real                    link_half;
  int unsigned            timed;
  int unsigned            over;
  real                    worst;
  real                    total;
  longint unsigned        overflow_before[NUM_UPLINKS];
  longint unsigned        overflow_after [NUM_UPLINKS];
  logic            [31:0] status;
  logic            [31:0] cells;
  logic            [31:0] descs;

  $display("latency host: host to link %0d, links 0 to 6 loaded, uplinks %s", TARGET,
           uplink_load ? "loaded" : "silent");

  // Classes, stations and the load VLAN
  for (int i = 0; i < NUM_LINKS; i++) set_class_mode(i, 8'hC0, 8'h00);
  set_class_mode(HOST_PORT, 8'hC0, 8'h00);
  for (int p = 0; p < NUM_PORTS; p++) fdb_insert(station_mac(p, 0), 12'd1, port_mask_t'(1) << p, 0);
  vlan_write(LOAD_VID, active_ports & ~(port_mask_t'(1) << TARGET));
  for (int j = 0; j < NUM_UPLINKS; j++)
    stat_read(stat_index(UPLINK_PORT_BASE + j, STAT_DROP_BASE + DROP_FIFO_OVERFLOW),
              overflow_before[j]);
  #5000;

  // Background load
  latency_host_stop = 0;
  for (int p = 0; p < HOST_PORT; p++) begin
    automatic int port = p;
    if (port == TARGET || (port >= UPLINK_PORT_BASE && !uplink_load)) continue;
    fork
      latency_host_feed(port, LOAD_VID, port < NUM_LINKS ? 8 : 24);
    join_none
  end
  load_start = $realtime;

  // Express frames, sideband class 7 or PCP 7 at random
  for (int n = 0; n < test_frames; n++) begin
    tb_frame frame;
    #(rand_range(1500, 3000));
    if (rand_pct(50)) begin
      frame = make_frame(HOST_PORT, station_mac(TARGET, 0), rand_range(60, 259), 3'd0);
      frame.class_valid = 1;
      frame.tclass = 7;
    end else begin
      frame = make_frame(HOST_PORT, station_mac(TARGET, 0), rand_range(60, 259), 3'd7);
    end
    express.push_back(frame);
    void'(send(frame));
  end
  wait (tx_queue[HOST_PORT].size() == 0);
  #2000;
  load_end = $realtime;
  latency_host_stop = 1;
  wait fork;
  drain();

  // Load actually offered
  for (int p = 0; p < HOST_PORT; p++) begin
    int unsigned count;
    real         spacing;
    if (latency_host_sent[p].size() == 0) continue;
    spacing = latency_host_spacing(latency_host_sent[p], count);
    $display("latency host: port %0d started %0d broadcasts, one every %0.1f ns", p, count,
             spacing);
  end

  // Latency of every express frame in core cycles. The host source samples
  // tready on the falling edge, so the beat is taken half a host clock after
  // t_last. The link far end samples on the falling edge, so the start word
  // was launched half a link clock before egress_start.
  host_half = 3.2 * (1.0 + real'(port_ppm[HOST_PORT]) * 1e-6);
  link_half = 3.2 * (1.0 + real'(port_ppm[TARGET]) * 1e-6);
  timed = 0;
  over = 0;
  worst = 0.0;
  total = 0.0;
  foreach (express[i]) begin
    longint unsigned key;
    real             cycles;
    key = {32'(TARGET), express[i].id};
    if (!egress_start.exists(key)) begin
      tb_error($sformatf(
               "latency host: express frame %0d never reached link %0d", express[i].id, TARGET));
      continue;
    end
    cycles = ((egress_start[key] - link_half) - (express[i].t_last + host_half)) / CORE_PERIOD_NS;
    timed++;
    total += cycles;
    if (cycles > worst) worst = cycles;
    if (cycles > LATENCY_TARGET_CYCLES) begin
      over++;
      $display(
          "latency host: frame %0d of %0d bytes, %s class 7, %0.1f us into the load, %0.1f core cycles",
          express[i].id, express[i].data.size(), express[i].class_valid ? "sideband" : "PCP",
          (express[i].t_last - load_start) / 1000.0, cycles);
    end
  end
  if (timed != 0)
    $display(
        "latency host: %0d express frames in %0.1f us, worst %0.1f, mean %0.1f core cycles (limit %0d), %0d over",
        timed,
        (load_end - load_start) / 1000.0,
        worst,
        total / timed,
        LATENCY_TARGET_CYCLES,
        over
    );
  if (timed == 0) tb_error("latency host: no express frame was timed");
  if (over != 0)
    tb_error($sformatf(
             "latency host: %0d of %0d express frames over %0d core cycles, worst %0.1f",
             over,
             timed,
             LATENCY_TARGET_CYCLES,
             worst
             ));

  // Copies that may be lost do not hold up drain. Wait for the buffer to
  // empty, so that the counters have settled.
  do begin
    #2000;
    reg_read(REG_FREE_CELLS, cells);
    reg_read(REG_FREE_DESC, descs);
  end while ((cells[13:0] != NUM_CELLS || descs[13:0] != NUM_DESC) &&
             $realtime - load_end < 2_000_000);

  // No uplink frame lost at its FIFO
  for (int j = 0; j < NUM_UPLINKS; j++) begin
    stat_read(stat_index(UPLINK_PORT_BASE + j, STAT_DROP_BASE + DROP_FIFO_OVERFLOW),
              overflow_after[j]);
    $display("latency host: uplink %0d DROP_FIFO_OVERFLOW %0d", UPLINK_PORT_BASE + j,
             overflow_after[j] - overflow_before[j]);
    if (overflow_after[j] != overflow_before[j])
      tb_error($sformatf(
               "latency host: uplink %0d lost %0d frames as DROP_FIFO_OVERFLOW",
               UPLINK_PORT_BASE + j,
               overflow_after[j] - overflow_before[j]
               ));
  end
  reg_read(REG_ERR_STATUS, status);
  if (status[ERR_FIFO_OVERFLOW]) tb_error("latency host: ERR_FIFO_OVERFLOW is set");
endtask

task automatic run_timing_test(input string name, output bit found);
  found = 1;
  case (name)
    "hold_replay": test_hold_replay();
    "gate_accuracy_putback": test_gate_accuracy_putback();
    "latency_express_overload": test_latency_express_overload(1);
    "latency_express_uplinks": test_latency_express_overload(0);
    "latency_express_host": test_latency_express_host(1);
    "latency_express_host_links": test_latency_express_host(0);
    default: found = 0;
  endcase
endtask
