// Gate windows and fit

// Host copies directed to one link in one class
function automatic tb_frame window_host_frame(input int link, input int tclass,
                                              input int unsigned length);
  tb_frame frame;
  frame = make_frame(HOST_PORT, station_mac(link, 0), length, 3'(tclass));
  frame.directed    = 1;
  frame.dest_mask   = 1 << link;
  frame.class_valid = 1;
  frame.tclass      = tclass;
  return frame;
endfunction

// Spans, in 4 ns units, of the gated dispatches of one length to one context
int unsigned window_span_ctx = 0;
int unsigned window_span_len = 0;
int unsigned window_span_last = 0;
int unsigned window_span_seen = 0;

`ifndef PTL_GATE_LEVEL
always @(posedge core_clk) begin
  if (u_hub.u_sched.sched_egress_dispatch_valid && u_hub.u_sched.egress_sched_dispatch_ready &&
      u_hub.u_sched.sched_egress_dispatch.meta.gated &&
      int'(u_hub.u_sched.sched_egress_dispatch.ctx) == window_span_ctx &&
      int'(u_hub.u_sched.sched_egress_dispatch.entry.len) == window_span_len) begin
    window_span_last = u_hub.u_sched.sched_egress_dispatch.meta.win_span;
    window_span_seen++;
  end
end
`endif

// Link 3 carries every class express, and class 5 is open 400 ns of every
// 500 ns. The host sends a 128-byte copy of class 5, which fits no opening
// and is dropped as late, and a 60-byte copy right behind it, which fits
// every opening. A pair comes about every 3 us with the host clock 400 ppm
// off the core's. A first sweep sends the pairs at every phase of the cycle
// in 5 ns steps. The latest phase at which a copy still fits the coming
// opening gives the narrowest window. Further sweeps cover 12 ns around it
// in steps of 0.4 ns, each with the list's base moved on by 3 ns up to
// 48 ns. A dispatch at the narrowest window of one base always lands at
// the same point of the 50 ns cadence of the ports' time copies, so the
// bases are needed to meet every point of it. Every 60-byte copy must leave
// inside its gate, and only the 128-byte copies are counted late.
task automatic window_fit_list(input int link, input int tclass, input int unsigned base_ns);
  logic        [7:0] gates     [] = '{~(8'h01 << tclass), 8'hFF};
  int unsigned       intervals [] = '{100, 400};
  gate_load(link, gates, intervals, 500, base_ns, 0);
  gate_arm(link, ptp_now() + 20_000);
  wait_swap(link);
  #2_000;
endtask

task automatic test_window_fit();
  localparam int LINK = 3;
  localparam int CLASS = 5;
  localparam int unsigned CYCLE_NS = 500;
  localparam int unsigned OPEN_NS = 400;
  localparam int COARSE = 100;
  localparam int FINE = 30;
  localparam int BASES = 17;
  logic     [31:0] data;
  longint unsigned late_before;
  longint unsigned late_after;
  longint unsigned miss_before;
  longint unsigned miss_after;
  tb_frame         short_copies [$];
  int              short_bases  [$];
  int unsigned     delivered;
  real             start_min;
  real             start_max;
  real             sweep_start;
  real             narrow_phase;
  int unsigned     narrow_span;
  int unsigned     span_min;
  int unsigned     span_count   [16];

  port_ppm[HOST_PORT] = rand_pct(50) ? 400 : -400;
  reg_read(port_reg(LINK, PORT_CLASS_MODE), data);
  set_class_mode(LINK, 8'hFF, data[15:8]);
  learn_stations();
  ptp_calibrate();
  window_fit_list(LINK, CLASS, 0);
  drop_count(LINK, DROP_LATE, late_before);
  stat_read(stat_index(LINK, 17), miss_before);
  window_span_ctx = 2 * LINK;
  window_span_len = 60;
  sweep_start = real'(rand_range(0, 99)) / 20.0;
  narrow_phase = sweep_start;
  narrow_span = '1;
  span_min = '1;
  foreach (span_count[k]) span_count[k] = 0;

  for (int n = 0; n < COARSE + BASES * FINE; n++) begin
    tb_frame     long_copy;
    tb_frame     short_copy;
    real         target;
    real         phase;
    int unsigned seen;
    int          base;
    base = n < COARSE ? 0 : 3 * ((n - COARSE) / FINE);
    if (n >= COARSE && (n - COARSE) % FINE == 0 && base != 0) begin
      drain();
      window_fit_list(LINK, CLASS, base);
    end
    if (n < COARSE) target = sweep_start + 5.0 * real'(n);
    else target = narrow_phase + real'(base) - 3.0 + 0.4 * real'((n - COARSE) % FINE);
    target = target - CYCLE_NS * $floor(target / CYCLE_NS);
    phase = fit_ptp($realtime + 1_000.0);
    phase = phase - CYCLE_NS * $floor(phase / CYCLE_NS);
    #(1_000.0 + (target >= phase ? target - phase : target - phase + CYCLE_NS));
    seen = window_span_seen;
    long_copy  = window_host_frame(LINK, CLASS, 128);
    short_copy = window_host_frame(LINK, CLASS, 60);
    void'(send(long_copy, 1));
    void'(send(short_copy, 1));
    short_copies.push_back(short_copy);
    short_bases.push_back(base);
    #2_000;
    if (window_span_seen == seen) continue;
    if (window_span_last < span_min) span_min = window_span_last;
    span_count[window_span_last < 15 ? window_span_last : 15]++;
    if (n < COARSE && window_span_last < narrow_span) begin
      narrow_span  = window_span_last;
      narrow_phase = target;
    end
  end
  drain();
  #(4 * CYCLE_NS);

  drop_count(LINK, DROP_LATE, late_after);
  stat_read(stat_index(LINK, 17), miss_after);
  delivered = 0;
  start_min = 1e9;
  start_max = -1e9;
  foreach (short_copies[i]) begin
    real phase;
    real opening;
    if (!egress_start.exists({32'(LINK), short_copies[i].id})) begin
      tb_error($sformatf("link %0d: 60-byte copy %0d never left", LINK, short_copies[i].id));
      continue;
    end
    delivered++;
    phase   = ptp_at(egress_start[{32'(LINK), short_copies[i].id}]);
    phase   = phase - real'(short_bases[i]);
    phase   = phase - CYCLE_NS * $floor(phase / CYCLE_NS);
    opening = real'(CYCLE_NS - OPEN_NS);
    if (phase < opening - 1.0 || phase + projected_ns(LINK, 60) > CYCLE_NS + 12.8)
      tb_error($sformatf("link %0d: 60-byte copy %0d starts %0.1f ns into the cycle of its list, gate open %0.1f to %0d",
                         LINK, short_copies[i].id, phase, opening, CYCLE_NS));
    if (phase < start_min) start_min = phase;
    if (phase > start_max) start_max = phase;
  end
  $display(
      "window fit: host at %0d ppm, %0d of %0d 60-byte copies sent, starts %0.1f to %0.1f ns into the cycles, DROP_LATE %0d for %0d 128-byte copies, window misses %0d",
      port_ppm[HOST_PORT], delivered, short_copies.size(), start_min, start_max,
      late_after - late_before, short_copies.size(), miss_after - miss_before);
`ifndef PTL_GATE_LEVEL
  $display("window fit: narrowest window at %0.2f ns into the cycle, spans of 60-byte dispatches %0d to 8 units: %0d %0d %0d %0d %0d %0d %0d %0d %0d",
           narrow_phase, span_min, span_count[0], span_count[1], span_count[2], span_count[3],
           span_count[4], span_count[5], span_count[6], span_count[7], span_count[8]);
`endif
  if (late_after - late_before != longint'(short_copies.size()))
    tb_error($sformatf("link %0d: DROP_LATE rose by %0d for %0d copies that fit no opening", LINK,
                       late_after - late_before, short_copies.size()));
  if (miss_after != miss_before)
    tb_error($sformatf("link %0d: %0d window misses on an idle link", LINK,
                       miss_after - miss_before));
  reg_write(gcl_reg(LINK, GCL_CTRL), 0);
endtask

// Host copies of 40 bytes to link 2, class 6 express. A link pads them to
// 60 bytes, so the gate check must count 60 bytes. In a 250 ns opening, which
// holds a 40-byte packet but not a 60-byte one, every copy is dropped as late.
task automatic test_window_short();
  localparam int LINK = 2;
  localparam int CLASS = 6;
  localparam int unsigned CYCLE_NS = 5_000;
  logic     [31:0] data;
  longint unsigned late_before;
  longint unsigned late_after;
  tb_frame         narrow      [$];

  reg_read(port_reg(LINK, PORT_CLASS_MODE), data);
  set_class_mode(LINK, 8'h40, data[15:8]);
  learn_stations();
  sched_gate_pair(LINK, ~(8'h01 << CLASS), CYCLE_NS - 250, 250, 0);
  #(2 * CYCLE_NS);
  drop_count(LINK, DROP_LATE, late_before);
  for (int n = 0; n < 6; n++) begin
    tb_frame frame;
    frame = window_host_frame(LINK, CLASS, 40);
    void'(send(frame, 1));
    narrow.push_back(frame);
    #(CYCLE_NS + 700);
  end
  #(2 * CYCLE_NS);

  drop_count(LINK, DROP_LATE, late_after);
  foreach (narrow[i])
    if (egress_start.exists({32'(LINK), narrow[i].id}))
      tb_error($sformatf("link %0d: 40-byte copy %0d left through a 250 ns opening", LINK,
                         narrow[i].id));
  $display("window short: %0d of %0d copies late in the narrow opening",
           late_after - late_before, narrow.size());
  if (late_after - late_before != longint'(narrow.size()))
    tb_error($sformatf("link %0d: %0d of %0d 40-byte copies counted late in a 250 ns opening",
                       LINK, late_after - late_before, narrow.size()));
  reg_write(gcl_reg(LINK, GCL_CTRL), 0);
endtask

// Five host copies of 40 bytes to link 2, class 6 express, queued while the
// gate is closed before a 2 us opening. They go back to back, each at least
// the 256 ns of a 60-byte packet after the one before, because the link pads
// them to 60 bytes and the scheduler projects them so.
task automatic test_window_short_run();
  localparam int LINK = 2;
  localparam int CLASS = 6;
  localparam int unsigned CYCLE_NS = 5_000;
  logic [31:0] data;
  tb_frame     burst         [$];
  real         padded_ns;
  real         start_gap_min;
  real         cycle_start;

  reg_read(port_reg(LINK, PORT_CLASS_MODE), data);
  set_class_mode(LINK, 8'h40, data[15:8]);
  learn_stations();
  ptp_calibrate();
  padded_ns = projected_ns(LINK, 60);
  sched_gate_pair(LINK, ~(8'h01 << CLASS), CYCLE_NS - 2_000, 2_000, 0);
  #(2 * CYCLE_NS);
  cycle_start = CYCLE_NS * ($floor(ptp_at($realtime) / CYCLE_NS) + 1);
  #(cycle_start + 500.0 - ptp_at($realtime));
  for (int n = 0; n < 5; n++) begin
    tb_frame frame;
    frame = window_host_frame(LINK, CLASS, 40);
    void'(send(frame, 1));
    burst.push_back(frame);
  end
  drain();
  #(2 * CYCLE_NS);

  start_gap_min = 1e9;
  foreach (burst[i]) begin
    real gap;
    if (!egress_start.exists({32'(LINK), burst[i].id})) begin
      tb_error($sformatf("link %0d: 40-byte copy %0d never left", LINK, burst[i].id));
      continue;
    end
    if (i == 0 || !egress_start.exists({32'(LINK), burst[i-1].id})) continue;
    gap = egress_start[{32'(LINK), burst[i].id}] - egress_start[{32'(LINK), burst[i-1].id}];
    if (gap < start_gap_min) start_gap_min = gap;
    if (gap < padded_ns - 1.0)
      tb_error($sformatf("link %0d: 40-byte copy %0d starts %0.1f ns after the one before, less than the %0.1f ns of a 60-byte packet",
                         LINK, burst[i].id, gap, padded_ns));
  end
  $display("window short run: back-to-back starts at least %0.1f ns apart", start_gap_min);
  reg_write(gcl_reg(LINK, GCL_CTRL), 0);
endtask

// Unlisted offsets of the gate blocks (+0x28 to +0x3C) and of the list and
// shaper windows (+0x08, +0x0C, +0x30 to +0x3C). Each read and write
// completes with apb_pslverr, reads as zero and changes none of the listed
// registers around it.
task automatic test_gate_holes();
  logic [15:0] holes  [$];
  logic [15:0] listed [$];
  logic [31:0] saved  [$];
  int unsigned flagged;

  for (int p = 0; p < NUM_NET_PORTS; p++) begin
    for (int offset = 'h00; offset <= 'h24; offset += 4) listed.push_back(gcl_reg(p, 16'(offset)));
    for (int offset = 'h28; offset <= 'h3C; offset += 4) holes.push_back(gcl_reg(p, 16'(offset)));
  end
  for (int w = 0; w < 2; w++) begin
    logic [15:0] base;
    base = w == 0 ? WIN_GCL : WIN_CBS;
    listed.push_back(base + WIN_WSTATUS);
    for (int offset = 'h10; offset <= 'h2C; offset += 4) listed.push_back(base + 16'(offset));
    holes.push_back(base + 16'h08);
    holes.push_back(base + 16'h0C);
    for (int offset = 'h30; offset <= 'h3C; offset += 4) holes.push_back(base + 16'(offset));
  end

  // Data registers hold a pattern, so a write that lands in them shows
  for (int w = 0; w < 2; w++)
    for (int d = 0; d < 8; d++)
      reg_write((w == 0 ? WIN_GCL : WIN_CBS) + WIN_DATA0 + 16'(4 * d), 32'h5A00_0000 | d);
  foreach (listed[i]) begin
    logic [31:0] value;
    reg_read(listed[i], value);
    saved.push_back(value);
  end

  flagged = 0;
  foreach (holes[i]) begin
    logic [31:0] value;
    bit          error;
    u_apb.access(0, holes[i], 0, value, error);
    if (!error) tb_error($sformatf("read of unlisted %04x completes without pslverr", holes[i]));
    else flagged++;
    if (value != 0) tb_error($sformatf("read of unlisted %04x gives %08x", holes[i], value));
    u_apb.access(1, holes[i], 32'hFFFF_FFFF, value, error);
    if (!error) tb_error($sformatf("write of unlisted %04x completes without pslverr", holes[i]));
    else flagged++;
    u_apb.access(0, holes[i], 0, value, error);
    if (value != 0) tb_error($sformatf("unlisted %04x reads %08x after a write", holes[i], value));
  end

  foreach (listed[i]) begin
    logic [31:0] value;
    reg_read(listed[i], value);
    if (value != saved[i])
      tb_error($sformatf("%04x reads %08x after the writes to unlisted offsets, %08x before",
                         listed[i], value, saved[i]));
  end
  $display("gate holes: %0d of %0d accesses to %0d unlisted offsets flagged with pslverr", flagged,
           2 * holes.size(), holes.size());
endtask

// Uplink broadcasts back to back, a third of them express class 7, on
// top of host broadcasts, while every link opens class 0 for 600 ns of each
// 1 us. The express copies push class 0 copies past the common gate close,
// so the links put them back and send them again later.
localparam int SENT_COUNTS_FRAMES = 800;
localparam int unsigned SENT_COUNTS_LENGTH = 60;

task automatic sent_counts_uplink_flood(input int port, output int unsigned express_frames);
  express_frames = 0;
  for (int n = 0; n < SENT_COUNTS_FRAMES; n++) begin
    tb_frame       frame;
    bit            tagged_frame;
    logic    [2:0] pcp;
    mac_t          source;
    tagged_frame = rand_range(0, 2) == 0;
    frame = new();
    frame.id = next_id++;
    frame.in_port = port;
    pcp = tagged_frame ? 3'd7 : 3'd0;
    source = station_mac(port, rand_range(0, 3));
    frame.data = build_frame(48'hFFFF_FFFF_FFFF, source, tagged_frame, pcp, 12'd1,
                             SENT_COUNTS_LENGTH, frame.id);
    void'(send(frame, 1));
    if (tagged_frame) express_frames++;
    while (tx_queue[port].size() > 4) #20;
  end
endtask

task automatic sent_counts_host_flood();
  for (int n = 0; n < SENT_COUNTS_FRAMES; n++) begin
    void'(send(make_frame(HOST_PORT, 48'hFFFF_FFFF_FFFF, SENT_COUNTS_LENGTH, 3'd0), 1));
    while (tx_queue[HOST_PORT].size() > 4) #20;
  end
endtask

function automatic bit sent_counts_copy_drop(input drop_reason_e reason);
  return reason inside {DROP_LATE, DROP_NO_SPACE, DROP_NO_DESC, DROP_FANOUT, DROP_PORT_DOWN,
                        DROP_POISON};
endfunction

// Every copy the model hands a port must either reach the far end and be
// counted as sent there, frames and bytes, or be counted once as a copy
// drop at that port. Copies may be dropped for want of descriptors, so the
// scoreboard waits for none of them and we balance the counts at the end.
task automatic test_sent_counts_putback();
  logic            [ 7:0] gates            [] = '{8'hFE, 8'hFF};
  int unsigned            intervals        [] = '{400, 600};
  logic            [31:0] data;
  longint                 swap_ns;
  int unsigned            handed_before    [NUM_PORTS           ];
  longint                 left_before      [NUM_PORTS           ];
  longint                 left_bytes_before[NUM_PORTS           ];
  longint unsigned        sent_before      [NUM_PORTS           ];
  longint unsigned        sent_bytes_before[NUM_PORTS           ];
  longint unsigned        received_before  [NUM_UPLINKS         ];
  longint unsigned        misses_before    [NUM_LINKS           ];
  longint unsigned        aborts_before    [NUM_LINKS           ];
  int unsigned            express_frames   [NUM_UPLINKS         ];
  longint unsigned        putbacks;
  int unsigned            wire_aborts;
  int unsigned            short_ports;
  int unsigned            first_id;
  int unsigned            aborted_before;
  logic            [31:0] free;
  longint unsigned        drops_before     [NUM_PORTS           ] [NUM_DROP_REASONS];

  check_tx_stats = 0;
  for (int i = 0; i < NUM_LINKS; i++) begin
    reg_read(port_reg(i, PORT_CLASS_MODE), data);
    set_class_mode(i, 8'h80, data[15:8]);
  end
  learn_stations();

  // Common gate list, armed on every link for the same swap
  for (int i = 0; i < NUM_LINKS; i++) gate_load(i, gates, intervals, 1_000, 0, 0);
  swap_ns = ptp_now() + 30_000;
  for (int i = 0; i < NUM_LINKS; i++) gate_arm(i, swap_ns);
  for (int i = 0; i < NUM_LINKS; i++) wait_swap(i);

  // Marks
  for (int p = 0; p < NUM_PORTS; p++) begin
    handed_before[p] = model.copies_to[p];
    left_before[p] = board.sent_frames[p];
    left_bytes_before[p] = board.sent_bytes[p];
    stat_read(stat_index(p, STAT_TX_FRAMES), sent_before[p]);
    stat_read(stat_index(p, STAT_TX_BYTES), sent_bytes_before[p]);
    for (int r = 1; r < NUM_DROP_REASONS; r++)
    if (sent_counts_copy_drop(drop_reason_e'(r)) || (p >= UPLINK_PORT_BASE && p < HOST_PORT))
      drop_count(p, drop_reason_e'(r), drops_before[p][r]);
  end
  for (int u = 0; u < NUM_UPLINKS; u++)
    stat_read(stat_index(UPLINK_PORT_BASE + u, STAT_RX_FRAMES), received_before[u]);
  for (int i = 0; i < NUM_LINKS; i++) begin
    stat_read(stat_index(i, 17), misses_before[i]);
    stat_read(stat_index(i, 18), aborts_before[i]);
    link_aborted_ids[i].delete();
  end

  // Traffic
  first_id = next_id;
  aborted_before = board.aborted_seen;
  fork
    sent_counts_uplink_flood(UPLINK_PORT_BASE, express_frames[0]);
    sent_counts_uplink_flood(UPLINK_PORT_BASE + 1, express_frames[1]);
    sent_counts_host_flood();
  join
  drain();
  $display("sent counts: traffic in by %0.1f us", $realtime / 1000.0);
  admission_wait_free();

  // Sent counts of the last copies come a few microseconds after their acks
  #20_000;
  reg_read(REG_FREE_DESC, free);
  if (free[13:0] != NUM_DESC)
    tb_error($sformatf(
             "sent counts: FREE_DESC reads %0d before the counts are read, so copies are still queued",
             free[13:0]
             ));

  // Uplink frames
  for (int u = 0; u < NUM_UPLINKS; u++) begin
    int              port;
    longint unsigned received;
    port = UPLINK_PORT_BASE + u;
    stat_read(stat_index(port, STAT_RX_FRAMES), received);
    $display("sent counts: uplink %0d sent %0d broadcasts, %0d of them class 7, %0d received", u,
             SENT_COUNTS_FRAMES, express_frames[u], received - received_before[u]);
    if (received - received_before[u] != SENT_COUNTS_FRAMES)
      tb_error($sformatf(
               "sent counts: uplink %0d received %0d of %0d frames",
               u,
               received - received_before[u],
               SENT_COUNTS_FRAMES
               ));
    for (int r = 1; r < NUM_DROP_REASONS; r++) begin
      drop_reason_e    reason;
      longint unsigned value;
      reason = drop_reason_e'(r);
      if (sent_counts_copy_drop(reason)) continue;
      drop_count(port, reason, value);
      if (value != drops_before[port][r])
        tb_error($sformatf(
                 "sent counts: uplink %0d dropped %0d frames as %s",
                 u,
                 value - drops_before[port][r],
                 reason.name()
                 ));
    end
  end

  // Sent and dropped copies of every port
  short_ports = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    longint unsigned frames;
    longint unsigned bytes;
    longint          handed;
    longint          left;
    longint          left_bytes;
    int unsigned     on_wire;
    longint          dropped;
    string           line;
    stat_read(stat_index(p, STAT_TX_FRAMES), frames);
    stat_read(stat_index(p, STAT_TX_BYTES), bytes);
    frames -= sent_before[p];
    bytes -= sent_bytes_before[p];
    handed  = longint'(model.copies_to[p] - handed_before[p]);
    left    = board.sent_frames[p] - left_before[p];
    left_bytes = board.sent_bytes[p] - left_bytes_before[p];
    on_wire = 0;
    for (int unsigned id = first_id; id < next_id; id++)
    if (egress_start.exists({32'(p), id})) on_wire++;
    dropped = 0;
    line    = "";
    for (int r = 1; r < NUM_DROP_REASONS; r++) begin
      drop_reason_e    reason;
      longint unsigned value;
      reason = drop_reason_e'(r);
      if (!sent_counts_copy_drop(reason)) continue;
      drop_count(p, reason, value);
      if (value == drops_before[p][r]) continue;
      dropped += longint'(value - drops_before[p][r]);
      line = {line, $sformatf(", %s %0d", reason.name(), value - drops_before[p][r])};
    end
    $display(
        "sent counts: port %0d handed %0d copies, %0d left whole (%0d bytes) of %0d seen, counted %0d sent (%0d bytes)%s",
        p, handed, left, left_bytes, on_wire, frames, bytes, line);
    if (frames != left || bytes != left_bytes) begin
      short_ports++;
      tb_error($sformatf(
               "sent counts: port %0d counted %0d frames and %0d bytes sent, %0d and %0d left it",
               p,
               frames,
               bytes,
               left,
               left_bytes
               ));
    end
    if (handed - left != dropped)
      tb_error($sformatf(
               "sent counts: port %0d never sent %0d of its copies, its copy drops add up to %0d",
               p,
               handed - left,
               dropped
               ));
  end

  // Put-backs
  putbacks = 0;
  wire_aborts = 0;
  for (int i = 0; i < NUM_LINKS; i++) begin
    longint unsigned misses;
    longint unsigned aborts;
    stat_read(stat_index(i, 17), misses);
    stat_read(stat_index(i, 18), aborts);
    putbacks += (misses - misses_before[i]) + (aborts - aborts_before[i]);
    wire_aborts += link_aborted_ids[i].size();
    $display("sent counts: link %0d, %0d window misses, %0d gate aborts", i,
             misses - misses_before[i], aborts - aborts_before[i]);
  end
  $display(
      "sent counts: %0d put-backs (window misses and gate aborts), %0d packets aborted on the wire, %0d copies seen with a bad FCS or flag, %0d ports with sent counts short",
      putbacks, wire_aborts, board.aborted_seen - aborted_before, short_ports);
  if (putbacks == 0) tb_error("sent counts: no link put a copy back");
endtask

task automatic run_window_test(input string name, output bit found);
  found = 1;
  case (name)
    "window_fit": test_window_fit();
    "window_short": test_window_short();
    "window_short_run": test_window_short_run();
    "gate_holes": test_gate_holes();
    "sent_counts_putback": test_sent_counts_putback();
    default: found = 0;
  endcase
endtask
