// Hub top-level tests of uplink transmit timing and host input cuts, included into tb_hub

// Frames on the uplink pins in the order they left. Positions count byte
// slots from the start of the watch, so the gap before a frame is its start
// position less the terminate position of the frame before, which counts the
// terminate and the idles.
typedef struct {
  int unsigned id;
  bit          readable;
  int          lane;
  longint      start_pos;
  longint      term_pos;
  realtime     start_edge;
  realtime     start_slot;
  realtime     term_slot;
  realtime     last_end;
  int unsigned length;
} wire_frame_t;

localparam real WIRE_BYTE_NS = 0.8;
localparam real WIRE_ACCURACY_NS = 12.8;
localparam int WIRE_GAP_MIN = 9;
localparam int WIRE_GAP_MAX = 15;
localparam int WIRE_GAP_AVERAGE = 12;
localparam int WIRE_DEFICIT_MAX = 3;

// A port compares windows with its copy of local time, which is within 0.75
// port clock of the core's, so starts and ends are checked against the hub's
// time with that much allowed either way
localparam real WIRE_COPY_ERROR_NS = 4.8;

bit          wire_watch = 0;
wire_frame_t wire_seen   [NUM_UPLINKS][$];
int          wire_index  [NUM_UPLINKS][int unsigned];
tb_frame     wire_offered[int unsigned];

for (genvar j = 0; j < NUM_UPLINKS; j++) begin : g_wire_monitor
  realtime     launch;
  longint      position;
  bit          in_frame;
  int          skip;
  bytes_t      bytes;
  wire_frame_t note;

  always @(posedge xgmii_clk[j]) launch = $realtime;

  always @(negedge xgmii_clk[j]) begin
    if (!wire_watch) begin
      in_frame = 0;
      position = 0;
    end else begin
      for (int lane = 0; lane < 8; lane++) begin
        byte unsigned value;
        bit           ctl;
        value = xgmii_txd[j][8*lane+:8];
        ctl   = xgmii_txc[j][lane];
        if (!in_frame) begin
          if (ctl && value == 8'hFB) begin
            in_frame        = 1;
            skip            = 7;
            note.lane       = lane;
            note.start_pos  = position + lane;
            note.start_edge = launch;
            note.start_slot = launch + WIRE_BYTE_NS * lane;
            bytes.delete();
          end
        end else if (ctl) begin
          int unsigned id;
          in_frame       = 0;
          note.term_pos  = position + lane;
          note.term_slot = launch + WIRE_BYTE_NS * lane;
          note.length    = bytes.size() >= 4 ? bytes.size() - 4 : 0;
          note.readable  = value == 8'hFD && bytes.size() >= 64 && fcs_good(bytes);
          id = 0;
          if (note.readable) note.readable = get_tag(bytes[0:bytes.size()-5], id);
          note.id = id;
          if (note.readable) wire_index[j][id] = wire_seen[j].size();
          wire_seen[j].push_back(note);
        end else if (skip != 0) begin
          skip--;
        end else begin
          bytes.push_back(value);
          note.last_end = launch + WIRE_BYTE_NS * real'(lane + 1);
        end
      end
      position += 8;
    end
  end
end

function automatic real wire_ptp(input realtime at);
  return ptp_edge_ns + (at - ptp_edge_at);
endfunction

// Shortest gap after a terminate that puts the next start in lane 0 or 4
function automatic int wire_min_gap(input longint term_pos);
  int gap;
  gap = WIRE_GAP_MIN;
  while ((term_pos + gap) % 4 != 0) gap++;
  return gap;
endfunction

function automatic string wire_histogram(input int unsigned counts[32], input int low,
                                         input int high);
  string text;
  text = "";
  for (int g = low; g <= high; g++) text = {text, $sformatf(" %0d:%0d", g, counts[g])};
  return text;
endfunction

// Ungated transmit
int unsigned wire_sent_to[NUM_UPLINKS];
int unsigned wire_target_frames;

// A gap counts as one behind a waiting frame when some frame still to leave
// had its last byte in the hub this long before the frame ahead started
localparam real WIRE_READY_NS = 3_000.0;

function automatic int wire_outstanding(input int uplink);
  return int'(wire_sent_to[uplink]) - wire_seen[uplink].size();
endfunction

// Frames of random length and class toward one uplink from one source, kept
// to a few ahead of the wire, so the uplink always has a backlog and the
// buffer stays far from its thresholds
task automatic wire_feed(input int uplink, input int source, input int ahead);
  int port;
  port = UPLINK_PORT_BASE + uplink;
  while (wire_sent_to[uplink] < wire_target_frames) begin
    tb_frame     frame;
    int unsigned length;
    if (wire_outstanding(uplink) >= ahead || tx_queue[source].size() >= 2) begin
      #20;
      continue;
    end
    length = rand_range(60, 1518);
    frame  = make_frame(source, station_mac(port, rand_range(0, 3)), length, 3'(rand_range(0, 7)));
    if (source == HOST_PORT) begin
      frame.directed  = 1;
      frame.dest_mask = 1 << port;
    end
    wire_sent_to[uplink]++;
    wire_offered[frame.id] = frame;
    void'(send(frame));
  end
endtask

task automatic wire_rate_check(input int uplink);
  wire_frame_t seen       [$];
  realtime     ready      [$];
  int unsigned histogram  [32];
  int          port;
  int unsigned measured;
  int unsigned lane4;
  int unsigned bad_lane;
  int unsigned bad_gap;
  int unsigned bad_band;
  int unsigned runs;
  int unsigned longest;
  real         longest_average;
  int          run_length;
  longint      run_sum;
  longint      run_low;
  longint      run_high;
  longint      run_ideal;
  longint      run_actual;
  bit          run_flagged;
  longint      sum_low;
  longint      sum_high;
  longint      ideal_total;
  longint      actual_total;
  real         clock_ns;

  port = UPLINK_PORT_BASE + uplink;
  seen = wire_seen[uplink];
  clock_ns = port_clock_ns(port);
  foreach (histogram[g]) histogram[g] = 0;
  measured = 0;
  lane4 = 0;
  bad_lane = 0;
  bad_gap = 0;
  bad_band = 0;
  runs = 0;
  longest = 0;
  longest_average = 0.0;
  run_length = 0;
  sum_low = 0;
  sum_high = 0;
  ideal_total = 0;
  actual_total = 0;

  // Earliest arrival of the frames still to leave, from each position on
  ready = {};
  for (int i = seen.size() - 1; i >= 0; i--) begin
    realtime arrived;
    arrived = 1e18;
    if (seen[i].readable && wire_offered.exists(seen[i].id) &&
        wire_offered[seen[i].id].t_last != 0)
      arrived = wire_offered[seen[i].id].t_last;
    if (ready.size() != 0 && ready[0] < arrived) arrived = ready[0];
    ready.push_front(arrived);
  end

  foreach (seen[i]) begin
    if (!seen[i].readable)
      tb_error($sformatf("uplink wire: port %0d frame at %0.1f ns is unreadable", port,
                         seen[i].start_edge));
    if (seen[i].lane == 4) lane4++;
    if (seen[i].lane != 0 && seen[i].lane != 4 && bad_lane++ < 10)
      tb_error($sformatf("uplink wire: port %0d frame %0d starts in lane %0d", port, seen[i].id,
                         seen[i].lane));
  end

  for (int i = 1; i <= seen.size(); i++) begin
    int  gap;
    bit  waiting;
    waiting = i < seen.size() && ready[i] <= seen[i-1].start_edge - WIRE_READY_NS;

    // A run ends at the first gap with nothing waiting
    if (!waiting) begin
      if (run_length != 0) begin
        runs++;
        ideal_total += run_ideal;
        actual_total += run_actual;
        if (run_length > longest) begin
          longest = run_length;
          longest_average = real'(WIRE_GAP_AVERAGE) + real'(run_sum) / real'(run_length);
        end
      end
      run_length = 0;
      continue;
    end

    gap = int'(seen[i].start_pos - seen[i-1].term_pos);
    measured++;
    histogram[gap > 31 ? 31 : gap]++;
    if ((gap < WIRE_GAP_MIN || gap > WIRE_GAP_MAX) && bad_gap++ < 10)
      tb_error($sformatf(
               "uplink wire: port %0d gap of %0d bytes between frame %0d (%0d bytes) and frame %0d (%0d bytes) at %0.1f ns, with a frame waiting",
               port, gap, seen[i-1].id, seen[i-1].length, seen[i].id, seen[i].length,
               seen[i].start_edge));

    if (run_length == 0) begin
      run_sum = 0;
      run_low = 0;
      run_high = 0;
      run_ideal = 0;
      run_actual = 0;
      run_flagged = 0;
    end
    run_sum += gap - WIRE_GAP_AVERAGE;
    if (run_sum < run_low) run_low = run_sum;
    if (run_sum > run_high) run_high = run_sum;
    if (run_low < sum_low) sum_low = run_low;
    if (run_high > sum_high) sum_high = run_high;
    run_ideal += seen[i-1].term_pos - seen[i-1].start_pos + WIRE_GAP_AVERAGE;
    run_actual += seen[i].start_pos - seen[i-1].start_pos;
    run_length++;
    if (run_high - run_low > WIRE_DEFICIT_MAX && !run_flagged) begin
      run_flagged = 1;
      bad_band++;
      tb_error($sformatf(
               "uplink wire: port %0d gaps before frame %0d add up to %0d bytes over %0d frames against 12 bytes each, outside what a deficit idle count of %0d allows (running sums %0d to %0d)",
               port, seen[i].id, run_sum, run_length, WIRE_DEFICIT_MAX, run_low, run_high));
    end
  end

  $display(
      "uplink wire: port %0d sent %0d frames, %0d in lane 4, %0d gaps of %0d measured behind a waiting frame in %0d runs, the longest %0d frames",
      port, seen.size(), lane4, measured, seen.size() > 0 ? seen.size() - 1 : 0, runs, longest);
  $display("uplink wire: port %0d gaps, bytes:count%s, above 23: %0d", port,
           wire_histogram(histogram, 5, 23), histogram[24] + histogram[25] + histogram[26] +
           histogram[27] + histogram[28] + histogram[29] + histogram[30] + histogram[31]);
  if (longest != 0)
    $display(
        "uplink wire: port %0d running sum of the gaps less 12 bytes each between %0d and %0d bytes, average gap %0.4f bytes over the longest run (12 +/- %0.4f allowed)",
        port, sum_low, sum_high, longest_average, real'(WIRE_DEFICIT_MAX) / real'(longest));
  if (actual_total != 0)
    $display(
        "uplink wire: port %0d throughput over the runs %0.4f%% of line rate (%0d byte slots used for %0d at a 12-byte average gap), %0.4f Gb/s at its clock of %0.5f ns",
        port, 100.0 * real'(ideal_total) / real'(actual_total), actual_total, ideal_total,
        64.0 / clock_ns * real'(ideal_total) / real'(actual_total), clock_ns);
  if (actual_total - ideal_total > longint'(WIRE_DEFICIT_MAX) * longint'(runs))
    tb_error($sformatf(
             "uplink wire: port %0d used %0d byte slots for frames that need %0d at line rate",
             port, actual_total, ideal_total));
  if (seen.size() < wire_target_frames)
    tb_error($sformatf("uplink wire: port %0d sent %0d of %0d frames", port, seen.size(),
                       wire_target_frames));

  // The stimulus must have kept the uplink busy, or the checks above say little
  if (real'(measured) < 0.8 * real'(seen.size()))
    tb_error($sformatf(
             "uplink wire: port %0d had a frame waiting at only %0d of %0d gaps, so the run was not back to back",
             port, measured, seen.size()));
endtask

// Both uplinks ungated, each fed by the far end of the other one and by the
// host with frames of 60 to 1,518 bytes (64 to 1,522 on the wire), so every
// gap between frames has one waiting behind it
task automatic test_uplink_wire_rate();
  int frames;
  if (!$value$plusargs("wire_frames=%d", frames)) frames = 600;
  wire_target_frames = frames;
  learn_stations();
  foreach (wire_sent_to[j]) wire_sent_to[j] = 0;
  wire_watch = 1;
  fork
    wire_feed(0, UPLINK_PORT_BASE + 1, 10);
    wire_feed(0, HOST_PORT, 10);
    wire_feed(1, UPLINK_PORT_BASE, 10);
    wire_feed(1, HOST_PORT, 10);
  join
  drain();
  #500;
  wire_watch = 0;
  for (int j = 0; j < NUM_UPLINKS; j++) wire_rate_check(j);
endtask

// Gated transmit. Every cycle opens class 5 and then class 3 of both
// uplinks back to back, and keeps every gate closed for the rest of it.
localparam real WIRE_CYCLE_NS = 15_000.0;
localparam int WIRE_SLOTS = 4;
localparam real WIRE_OFFER_LEAD_NS = 1_000.0;

// Room of the fit check on an uplink, for a frame that waits for its gate
// and for one behind another
localparam real WIRE_ROOM_FIRST_NS = 25.0;
localparam real WIRE_ROOM_LATER_NS = 34.0;

int          wire_port         [WIRE_SLOTS];
int          wire_class        [WIRE_SLOTS];
real         wire_open_at      [WIRE_SLOTS];
real         wire_open_ns      [WIRE_SLOTS];
real         wire_guard_ns;
int unsigned wire_windows      [WIRE_SLOTS];
int unsigned wire_skipped      [WIRE_SLOTS];
int unsigned wire_short        [WIRE_SLOTS];
int unsigned wire_sent         [WIRE_SLOTS];
int unsigned wire_waited       [WIRE_SLOTS];
int unsigned wire_waited_fit   [WIRE_SLOTS];
int unsigned wire_lost         [WIRE_SLOTS];
int unsigned wire_first_late   [WIRE_SLOTS];
int unsigned wire_later_late   [WIRE_SLOTS];
int unsigned wire_gap_bad      [WIRE_SLOTS];
int unsigned wire_band_bad     [WIRE_SLOTS];
int unsigned wire_early        [WIRE_SLOTS];
int unsigned wire_overrun      [WIRE_SLOTS];
int unsigned wire_lane_bad     [WIRE_SLOTS];
int unsigned wire_lane4        [WIRE_SLOTS];
int unsigned wire_first_wire   [WIRE_SLOTS];
real         wire_first_min    [WIRE_SLOTS];
real         wire_first_max    [WIRE_SLOTS];
real         wire_later_max    [WIRE_SLOTS];
real         wire_open_margin  [WIRE_SLOTS];
real         wire_close_margin [WIRE_SLOTS];
real         wire_fit_slack_max[WIRE_SLOTS];
int unsigned wire_gaps         [WIRE_SLOTS] [32];
int unsigned wire_messages     [WIRE_SLOTS];

// Where each frame left for a later window was first left over
string       wire_left_note    [int unsigned];

function automatic bit wire_say(input int slot);
  return wire_messages[slot]++ < 12;
endfunction

function automatic tb_frame wire_gated_frame(input int slot, input int unsigned length);
  tb_frame frame;
  int      port;
  port = wire_port[slot];
  if (wire_class[slot] == 5) begin
    frame = make_frame(port == UPLINK_PORT_BASE ? UPLINK_PORT_BASE + 1 : UPLINK_PORT_BASE,
                       station_mac(port, rand_range(0, 3)), length, 3'(wire_class[slot]));
  end else begin
    frame = make_frame(HOST_PORT, station_mac(port, 0), length, 3'(wire_class[slot]));
    frame.directed = 1;
    frame.dest_mask = 1 << port;
    frame.class_valid = 1;
    frame.tclass = wire_class[slot];
  end
  return frame;
endfunction

// Length whose projected time comes closest to the given time
function automatic int unsigned wire_length_for(input real span_ns);
  int unsigned length;
  length = int'((span_ns / WIRE_BYTE_NS) + 0.5) - 24;
  if (length < 60) length = 60;
  if (length > 1518) length = 1518;
  return length;
endfunction

// One window after its close. The frames waited in this order at its
// opening, so those sent in it must be the first of them.
task automatic wire_settle(input int slot, input tb_frame list[$], input real opening,
                           input bit batch_late, inout tb_frame pending[$]);
  int  uplink;
  int  port;
  real close;
  int  count;
  int  last_sent;
  int  at       [$];
  real chain;
  longint run_sum;
  longint run_low;
  longint run_high;
  bit  run_flagged;
  int  previous;

  port   = wire_port[slot];
  uplink = port - UPLINK_PORT_BASE;
  close  = opening + wire_open_ns[slot];

  // Where each frame of the list left, if it left in this window
  last_sent = -1;
  foreach (list[n]) begin
    int index;
    index = -1;
    if (wire_index[uplink].exists(list[n].id)) begin
      index = wire_index[uplink][list[n].id];
      if (wire_ptp(wire_seen[uplink][index].start_edge) >= close + WIRE_COPY_ERROR_NS) index = -1;
    end
    at.push_back(index);
    if (index >= 0) last_sent = n;
  end

  count = 0;
  chain = 0.0;
  previous = -1;
  run_sum = 0;
  run_low = 0;
  run_high = 0;
  run_flagged = 0;
  pending.delete();
  foreach (list[n]) begin
    wire_frame_t note;
    real         span;
    real         start;
    real         last_end;

    span = projected_ns(port, list[n].data.size());

    if (at[n] < 0) begin
      real slack;
      real room;
      if (n < last_sent) begin
        wire_lost[slot]++;
        $display(
            "uplink gated: port %0d class %0d window at %0.1f ns, frame %0d (%0d bytes) was not sent while frames behind it were%s",
            port, wire_class[slot], opening, list[n].id, list[n].data.size(),
            wire_left_note.exists(list[n].id) ? wire_left_note[list[n].id] : "");
        continue;
      end
      pending.push_back(list[n]);
      if (n != last_sent + 1) continue;

      // The first frame left over must not have fitted
      wire_waited[slot]++;
      if (count == 0) begin
        room  = WIRE_ROOM_FIRST_NS;
        slack = close - wire_guard_ns - (opening + span);
      end else begin
        room  = WIRE_ROOM_LATER_NS;
        slack = close - wire_guard_ns - (chain + span);
      end
      if (!wire_left_note.exists(list[n].id))
        wire_left_note[list[n].id] = $sformatf(
            ". It was first left over as frame %0d of the window at %0.1f ns with %0.3f ns to spare after its projected end and guard band, behind %0d frames sent, the last ending at %0.3f ns",
            count + 1, opening, slack, count, previous >= 0 ? wire_ptp(
            wire_seen[uplink][previous].last_end) : 0.0);
      if (!batch_late && slack > wire_fit_slack_max[slot]) wire_fit_slack_max[slot] = slack;
      if (!batch_late && slack >= room) begin
        wire_waited_fit[slot]++;
        $display(
                 "uplink gated: port %0d class %0d window at %0.1f ns, frame %0d (%0d bytes, %0.1f ns projected) waits for the next window with %0.3f ns to spare after its projected end and guard band, where %0.0f ns fit",
                 port, wire_class[slot], opening, list[n].id, list[n].data.size(), span, slack,
                 room);
      end
      continue;
    end

    note = wire_seen[uplink][at[n]];
    wire_sent[slot]++;
    start = wire_ptp(note.start_edge);
    last_end = wire_ptp(note.last_end);
    if (note.lane == 4) wire_lane4[slot]++;
    if (note.lane != 0 && note.lane != 4) begin
      wire_lane_bad[slot]++;
      if (wire_say(slot))
        $display("uplink gated: port %0d frame %0d starts in lane %0d", port, list[n].id,
                 note.lane);
    end

    // Inside the gate, with the error of the port's copy of local time
    if (start - opening < wire_open_margin[slot]) wire_open_margin[slot] = start - opening;
    if (close - last_end < wire_close_margin[slot]) wire_close_margin[slot] = close - last_end;
    if (start < opening - WIRE_COPY_ERROR_NS) begin
      wire_early[slot]++;
      if (wire_say(slot))
        $display(
               "uplink gated: port %0d class %0d frame %0d starts at %0.3f ns, %0.3f ns before its gate opens",
               port, wire_class[slot], list[n].id, start, opening - start);
    end
    if (last_end > close + WIRE_COPY_ERROR_NS) begin
      wire_overrun[slot]++;
      if (wire_say(slot))
        $display(
               "uplink gated: port %0d class %0d frame %0d (%0d bytes) ends at %0.3f ns, %0.3f ns after its gate closes",
               port, wire_class[slot], list[n].id, list[n].data.size(), last_end, last_end - close);
    end

    if (count == 0) begin
      // First of the window: from the opening, or from the frame before
      // plus the shortest gap if the wire is still busy then
      real schedule;
      real offset;
      real limit;
      schedule = opening;
      offset   = start - opening;
      limit    = WIRE_ACCURACY_NS + WIRE_COPY_ERROR_NS;
      if (at[n] > 0) begin
        wire_frame_t prior;
        real         free_at;
        prior   = wire_seen[uplink][at[n]-1];
        free_at = wire_ptp(prior.term_slot) + WIRE_BYTE_NS * wire_min_gap(prior.term_pos);
        if (free_at > opening) begin
          schedule = free_at;
          offset   = wire_ptp(note.start_slot) - free_at;
          limit    = WIRE_ACCURACY_NS;
          wire_first_wire[slot]++;
        end
      end
      if (!batch_late) begin
        if (offset < wire_first_min[slot]) wire_first_min[slot] = offset;
        if (offset > wire_first_max[slot]) wire_first_max[slot] = offset;
        if (offset > limit) begin
          wire_first_late[slot]++;
          if (wire_say(slot))
            $display(
                     "uplink gated: port %0d class %0d window at %0.1f ns, first frame %0d starts %0.3f ns after its schedule at %0.3f ns",
                     port, wire_class[slot], opening, list[n].id, offset, schedule);
        end
      end
      // The first start may come a port clock after its schedule, and its
      // start report then moves the projection of the frames behind it
      chain = schedule + 6.4 + span;
    end else begin
      // Behind the frame before it: the shortest gap the deficit idle count
      // allows, a gap of 9 to 15 bytes, and a running sum that the count
      // can keep within three bytes of 12 a gap
      wire_frame_t prior;
      int          gap;
      int          shortest;
      real         offset;
      prior    = wire_seen[uplink][previous];
      gap      = int'(note.start_pos - prior.term_pos);
      shortest = wire_min_gap(prior.term_pos);
      offset   = WIRE_BYTE_NS * real'(gap - shortest);
      if (at[n] != previous + 1 && wire_say(slot))
        $display(
                 "uplink gated: port %0d frame %0d does not follow frame %0d on the wire",
                 port, list[n].id, list[n-1].id);
      if (!batch_late) begin
        wire_gaps[slot][gap > 31 ? 31 : gap]++;
        if (offset > wire_later_max[slot]) wire_later_max[slot] = offset;
        if (offset > WIRE_ACCURACY_NS) begin
          wire_later_late[slot]++;
          if (wire_say(slot))
            $display(
                     "uplink gated: port %0d class %0d window at %0.1f ns, frame %0d (%0d bytes, %0d of the window) starts %0.3f ns after the end of frame %0d (%0d bytes) plus the shortest gap of %0d bytes",
                     port, wire_class[slot], opening, list[n].id, list[n].data.size(), count + 1,
                     offset, list[n-1].id, list[n-1].data.size(), shortest);
        end
        if (gap < WIRE_GAP_MIN || gap > WIRE_GAP_MAX) begin
          wire_gap_bad[slot]++;
          if (wire_say(slot))
            $display(
                     "uplink gated: port %0d class %0d window at %0.1f ns, gap of %0d bytes before frame %0d (%0d of the window)",
                     port, wire_class[slot], opening, gap, list[n].id, count + 1);
        end
        run_sum += gap - WIRE_GAP_AVERAGE;
        if (run_sum < run_low) run_low = run_sum;
        if (run_sum > run_high) run_high = run_sum;
        if (run_high - run_low > WIRE_DEFICIT_MAX && !run_flagged) begin
          run_flagged = 1;
          wire_band_bad[slot]++;
          if (wire_say(slot))
            $display(
                     "uplink gated: port %0d class %0d window at %0.1f ns, gaps up to frame %0d add up to %0d bytes against 12 bytes each over %0d gaps",
                     port, wire_class[slot], opening, list[n].id, run_sum, count);
        end
      end
      chain += span;
    end

    previous = at[n];
    count++;
  end
  if (batch_late) wire_skipped[slot]++;
  else if (count != 0) wire_windows[slot]++;
endtask

// Windows of one class of one uplink. After the class 3 windows of a cycle
// close we settle the windows just gone and offer the frames of the next
// cycle, which with those left over fill each window up to a random slack
// near the room of the check.
task automatic wire_gated_run(input int slot, input int cycles, input real first_cycle);
  tb_frame pending[$];
  tb_frame list   [$];
  real     last_opening;
  bit      batch_late;
  real     open_ns;
  int      port;

  port = wire_port[slot];
  open_ns = wire_open_ns[slot];
  batch_late = 0;
  for (int w = 0; w <= cycles; w++) begin
    real     opening;
    real     room;
    real     target;
    int      longest;
    real     offer_at;
    tb_frame batch  [$];

    opening  = first_cycle + w * WIRE_CYCLE_NS + wire_open_at[slot];
    offer_at = first_cycle + (w - 1) * WIRE_CYCLE_NS + wire_open_at[2] + wire_open_ns[2] + 150.0;
    #(offer_at - wire_ptp($realtime));
    if (w != 0) wire_settle(slot, list, last_opening, batch_late, pending);
    if (w == cycles) break;

    // One window in three takes short frames only
    room = open_ns - wire_guard_ns;
    foreach (pending[i]) room -= projected_ns(port, pending[i].data.size());
    target = -15.0 + 75.0 * real'(rand_range(0, 1000)) / 1000.0;
    longest = rand_pct(33) ? 160 : 1518;
    if (longest < 1518) wire_short[slot]++;
    forever begin
      real         need;
      int unsigned length;
      need = room - target;
      if (need < projected_ns(port, 60)) break;
      if (need <= projected_ns(port, longest)) length = wire_length_for(need);
      else length = rand_range(60, longest);
      batch.push_back(wire_gated_frame(slot, length));
      room -= projected_ns(port, length);
      if (need <= projected_ns(port, longest)) break;
    end
    foreach (batch[i]) begin
      pending.push_back(batch[i]);
      void'(send(batch[i]));
    end
    list = pending;
    last_opening = opening;

    // Every frame must be in the hub well before the opening
    #(opening - WIRE_OFFER_LEAD_NS - wire_ptp($realtime));
    batch_late = batch.size() != 0 &&
        (batch[$].t_last == 0 || wire_ptp(batch[$].t_last) > opening - WIRE_OFFER_LEAD_NS);
  end
endtask

// Class 5 of both uplinks open for 3 us and then class 3 for 2.5 us in every
// 15 us cycle. Each window is filled with frames queued back to back up to
// a little more or less than its room. Class 5 frames come from the far end
// of the other uplink and class 3 frames from the host.
task automatic test_uplink_wire_gated();
  logic            [31:0] data;
  logic            [31:0] now_ns;
  int                     cycles;
  int                     guard;
  real                    first_cycle;
  longint unsigned        late_before[NUM_UPLINKS];

  if (!$value$plusargs("wire_cycles=%d", cycles)) cycles = 40;
  guard = rand_pct(50) ? 0 : rand_range(1, 100);
  wire_guard_ns = guard;
  for (int k = 0; k < WIRE_SLOTS; k++) begin
    wire_port[k]          = UPLINK_PORT_BASE + k % 2;
    wire_class[k]         = k < 2 ? 5 : 3;
    wire_open_at[k]       = k < 2 ? 0.0 : 3_000.0;
    wire_open_ns[k]       = k < 2 ? 3_000.0 : 2_500.0;
    wire_windows[k]       = 0;
    wire_skipped[k]       = 0;
    wire_short[k]         = 0;
    wire_sent[k]          = 0;
    wire_waited[k]        = 0;
    wire_waited_fit[k]    = 0;
    wire_lost[k]          = 0;
    wire_first_late[k]    = 0;
    wire_later_late[k]    = 0;
    wire_gap_bad[k]       = 0;
    wire_band_bad[k]      = 0;
    wire_early[k]         = 0;
    wire_overrun[k]       = 0;
    wire_lane_bad[k]      = 0;
    wire_lane4[k]         = 0;
    wire_first_wire[k]    = 0;
    wire_messages[k]      = 0;
    wire_first_min[k]     = 1e9;
    wire_first_max[k]     = -1e9;
    wire_later_max[k]     = -1e9;
    wire_open_margin[k]   = 1e9;
    wire_close_margin[k]  = 1e9;
    wire_fit_slack_max[k] = -1e9;
    for (int g = 0; g < 32; g++) wire_gaps[k][g] = 0;
  end

  learn_stations();
  ptp_calibrate();

  // Class 5, then class 3, then every gate closed
  for (int j = 0; j < NUM_UPLINKS; j++) begin
    int port;
    int bank;
    port = UPLINK_PORT_BASE + j;
    reg_read(gcl_reg(port, GCL_CTRL), data);
    bank = data[4] ? 0 : 1;
    gcl_entry(port, bank, 0, 8'h20, 0, 3_000);
    gcl_entry(port, bank, 1, 8'h08, 0, 2_500);
    gcl_entry(port, bank, 2, 8'h00, 0, int'(WIRE_CYCLE_NS) - 5_500);
    reg_write(gcl_reg(port, GCL_ADMIN_LEN), 3);
    reg_write(gcl_reg(port, GCL_ADMIN_BASE_NS), 0);
    reg_write(gcl_reg(port, GCL_ADMIN_BASE_SEC), 0);
    reg_write(gcl_reg(port, GCL_ADMIN_CYCLE), int'(WIRE_CYCLE_NS));
    reg_write(gcl_reg(port, GCL_GUARD), guard);
    reg_read(REG_TIME_NS, now_ns);
    reg_write(gcl_reg(port, GCL_SWAP_NS), now_ns + 20_000);
    reg_write(gcl_reg(port, GCL_SWAP_SEC), 0);
    reg_write(gcl_reg(port, GCL_CTRL), 32'h3);
  end
  for (int j = 0; j < NUM_UPLINKS; j++) wait_swap(UPLINK_PORT_BASE + j);
  for (int j = 0; j < NUM_UPLINKS; j++)
    stat_read(stat_index(UPLINK_PORT_BASE + j, STAT_DROP_BASE + DROP_LATE), late_before[j]);

  first_cycle = WIRE_CYCLE_NS * ($floor(wire_ptp($realtime) / WIRE_CYCLE_NS) + 3);
  $display("uplink gated: guard band %0d ns, %0d cycles from %0.0f ns", guard, cycles, first_cycle);
  wire_watch = 1;
  fork
    wire_gated_run(0, cycles, first_cycle);
    wire_gated_run(1, cycles, first_cycle);
    wire_gated_run(2, cycles, first_cycle);
    wire_gated_run(3, cycles, first_cycle);
  join
  drain();
  wire_watch = 0;

  for (int k = 0; k < WIRE_SLOTS; k++) begin
    $display(
        "uplink gated: port %0d class %0d, %0d windows measured (%0d of short frames), %0d skipped for a late batch, %0d frames sent, %0d waited for the next window (%0d of them fitting), %0d lost",
        wire_port[k], wire_class[k], wire_windows[k], wire_short[k], wire_skipped[k],
        wire_sent[k], wire_waited[k], wire_waited_fit[k], wire_lost[k]);
    $display(
        "uplink gated: port %0d class %0d first frames %0.3f to %0.3f ns after their schedule (%0d behind the frame before), %0d over the limit. Later frames at most %0.3f ns after the end of the frame before plus the shortest gap, %0d over 12.8 ns",
        wire_port[k], wire_class[k], wire_first_min[k], wire_first_max[k], wire_first_wire[k],
        wire_first_late[k], wire_later_max[k], wire_later_late[k]);
    $display(
        "uplink gated: port %0d class %0d gaps behind another frame, bytes:count%s, %0d outside 9 to 15, %0d windows whose gaps stray more than 3 bytes from 12 a gap, %0d starts in lane 4, %0d in other lanes",
        wire_port[k], wire_class[k], wire_histogram(wire_gaps[k], 9, 23), wire_gap_bad[k],
        wire_band_bad[k], wire_lane4[k], wire_lane_bad[k]);
    $display(
        "uplink gated: port %0d class %0d earliest start %0.3f ns after the opening, smallest margin from the last byte to the close %0.3f ns (%0.1f ns allowed either way for the port's time), largest fit slack of a frame left for the next window %0.3f ns",
        wire_port[k], wire_class[k], wire_open_margin[k], wire_close_margin[k],
        WIRE_COPY_ERROR_NS, wire_fit_slack_max[k]);
    if (wire_lost[k] != 0)
      tb_error($sformatf("uplink gated: port %0d class %0d left %0d frames unsent while frames behind them were sent",
                         wire_port[k], wire_class[k], wire_lost[k]));
    if (wire_waited_fit[k] != 0)
      tb_error($sformatf("uplink gated: port %0d class %0d kept %0d frames for the next window whose projected time fitted",
                         wire_port[k], wire_class[k], wire_waited_fit[k]));
    if (wire_early[k] + wire_overrun[k] != 0)
      tb_error($sformatf("uplink gated: port %0d class %0d ran %0d frames before the opening and %0d after the close",
                         wire_port[k], wire_class[k], wire_early[k], wire_overrun[k]));
    if (wire_first_late[k] + wire_later_late[k] != 0)
      tb_error($sformatf("uplink gated: port %0d class %0d started %0d first frames and %0d later frames after their schedule plus 12.8 ns",
                         wire_port[k], wire_class[k], wire_first_late[k], wire_later_late[k]));
    if (wire_gap_bad[k] + wire_band_bad[k] + wire_lane_bad[k] != 0)
      tb_error($sformatf("uplink gated: port %0d class %0d left %0d gaps outside 9 to 15 bytes, %0d windows outside the deficit idle count and %0d starts outside lanes 0 and 4",
                         wire_port[k], wire_class[k], wire_gap_bad[k], wire_band_bad[k], wire_lane_bad[k]));
    if (wire_windows[k] < cycles * 3 / 4)
      tb_error($sformatf("uplink gated: port %0d class %0d measured in %0d windows of %0d",
                         wire_port[k], wire_class[k], wire_windows[k], cycles));
  end
  for (int j = 0; j < NUM_UPLINKS; j++) begin
    longint unsigned late_after;
    stat_read(stat_index(UPLINK_PORT_BASE + j, STAT_DROP_BASE + DROP_LATE), late_after);
    $display("uplink gated: port %0d DROP_LATE %0d", UPLINK_PORT_BASE + j,
             late_after - late_before[j]);
    if (late_after != late_before[j])
      tb_error($sformatf("uplink gated: port %0d counted %0d copies as DROP_LATE",
                         UPLINK_PORT_BASE + j, late_after - late_before[j]));
  end
endtask

// Host input cut
function automatic tb_frame wire_host_frame(input int unsigned length);
  tb_frame frame;
  int      target;
  target = random_port(HOST_PORT);
  frame  = make_frame(HOST_PORT, station_mac(target, rand_range(0, 3)), length,
                      3'(rand_range(0, 5)));
  if (rand_pct(50)) begin
    frame.directed  = 1;
    frame.dest_mask = 1 << target;
  end
  return frame;
endfunction

task automatic wire_host_drops(output longint unsigned counts[NUM_DROP_REASONS]);
  counts[0] = 0;
  for (int r = 1; r < NUM_DROP_REASONS; r++)
    stat_read(stat_index(HOST_PORT, STAT_DROP_BASE + r), counts[r]);
endtask

// Port a host frame was sent to, from its destination address
function automatic int wire_host_target(input tb_frame frame);
  return int'(frame.data[4]);
endfunction

// Whether the copy of a host frame left after a time
function automatic bit wire_arrived_after(input tb_frame frame, input realtime after);
  longint unsigned key;
  key = {32'(wire_host_target(frame)), frame.id};
  return egress_start.exists(key) && egress_start[key] > after;
endfunction

int unsigned wire_cut_missed = 0;

// A frame from the host cut by a reset of the host domain just after the
// transfer of its beat k, with three frames queued behind it. The cut frame
// must count once as DROP_TRUNCATED at the host port and nothing else, and
// after the reset it is offered again from its start and must arrive whole,
// as must the frames behind it.
task automatic wire_host_cut(input int beat);
  tb_frame         cut;
  tb_frame         behind  [$];
  longint unsigned prior   [NUM_DROP_REASONS];
  longint unsigned after   [NUM_DROP_REASONS];
  int unsigned     low;
  realtime         first_at;
  realtime         reset_at;
  real             delay_ns;
  int              hold_ns;
  bit              resent;
  int unsigned     behind_seen;
  string           other;

  drain();
  #2000;
  wire_host_drops(prior);

  low = 8 * beat + 1 > 60 ? 8 * beat + 1 : 60;
  cut = wire_host_frame(rand_range(low, 1518));
  void'(send(cut));
  for (int m = 0; m < 3; m++) begin
    behind.push_back(wire_host_frame(rand_range(60, 1518)));
    void'(send(behind[$]));
  end

  // The source counts a beat on the falling edge before the rising edge
  // that transfers it
  fork
    wait (u_axis_source.current == cut && u_axis_source.beat == beat);
    #50_000;
  join_any
  disable fork;
  if (u_axis_source.current != cut || u_axis_source.beat != beat) begin
    tb_error($sformatf("host cut: frame %0d never reached beat %0d", cut.id, beat));
    return;
  end
  @(posedge host_clk);
  delay_ns = 0.1 * real'(rand_range(2, 40));
  #(delay_ns);
  first_at = cut.t_first;
  reset_at = $realtime;
  hold_ns = rand_range(200, 2000);
  host_rst_n = 0;
  #(hold_ns);
  host_rst_n = 1;
  wait_ports_up();
  drain();

  // Counts reach the statistics through the port's event crossing
  #10_000;
  wire_host_drops(after);

  other = "";
  for (int r = 1; r < NUM_DROP_REASONS; r++) begin
    drop_reason_e reason;
    reason = drop_reason_e'(r);
    if (reason == DROP_TRUNCATED || after[r] == prior[r]) continue;
    other = {other, $sformatf(" %s +%0d", reason.name(), after[r] - prior[r])};
  end
  resent = wire_arrived_after(cut, reset_at);
  behind_seen = 0;
  foreach (behind[m]) if (wire_arrived_after(behind[m], reset_at)) behind_seen++;
  $display(
      "host cut: beat %0d of frame %0d (%0d bytes, %0d beats, %s to port %0d), first beat at %0.1f ns, reset %0.1f ns after the edge that took beat %0d, at %0.1f ns for %0d ns: host DROP_TRUNCATED +%0d, other drops%s. Sent again whole: %s, %0d of 3 frames behind it arrived",
      beat, cut.id, cut.data.size(), (cut.data.size() + 7) / 8,
      cut.directed ? "directed" : "looked up", wire_host_target(cut), first_at, delay_ns, beat,
      reset_at, hold_ns, after[DROP_TRUNCATED] - prior[DROP_TRUNCATED],
      other == "" ? " none" : other, resent ? "yes" : "no", behind_seen);
  if (after[DROP_TRUNCATED] - prior[DROP_TRUNCATED] != 1) begin
    wire_cut_missed++;
    tb_error($sformatf(
             "host cut: frame %0d cut after beat %0d counts %0d times as DROP_TRUNCATED, expected once",
             cut.id, beat, after[DROP_TRUNCATED] - prior[DROP_TRUNCATED]));
  end
  if (other != "")
    tb_error($sformatf("host cut: frame %0d cut after beat %0d also counts%s", cut.id, beat, other));
  if (!resent)
    tb_error($sformatf("host cut: frame %0d did not reach port %0d after the reset", cut.id,
                       wire_host_target(cut)));
  if (behind_seen != 3)
    tb_error($sformatf("host cut: %0d of the 3 frames behind frame %0d arrived", behind_seen,
                       cut.id));
endtask

// Host frames cut by a reset of the host domain after each of beats 1 to 8
task automatic test_host_cut_beats();
  allowed_errors = 32'(1 << ERR_PORT_DOWN);
  learn_stations();
  for (int beat = 1; beat <= 8; beat++) wire_host_cut(beat);
  $display("host cut: %0d of 8 cut frames not counted once as DROP_TRUNCATED", wire_cut_missed);
endtask

task automatic run_wire_test(input string name, output bit found);
  found = 1;
  case (name)
    "uplink_wire_rate": test_uplink_wire_rate();
    "uplink_wire_gated": test_uplink_wire_gated();
    "host_cut_beats": test_host_cut_beats();
    default: found = 0;
  endcase
endtask
