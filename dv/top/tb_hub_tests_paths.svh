// Drop reasons, gate swaps, shaper limits, preemption and recovery windows

// Counters
function automatic int stream_stat(input int stream, input int counter);
  return 'h1000 + 16 * stream + counter;
endfunction

task automatic drop_count(input int port, input drop_reason_e reason,
                          output longint unsigned value);
  stat_read(stat_index(port, STAT_DROP_BASE + int'(reason)), value);
endtask

task automatic drop_total(input drop_reason_e reason, output longint unsigned value);
  longint unsigned count;
  value = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    drop_count(p, reason, count);
    value += count;
  end
endtask

task automatic expect_stat(input int index, input longint unsigned expected, input string what);
  longint unsigned value;
  stat_read(index, value);
  if (value != expected)
    tb_error($sformatf("%s: counter %04x reads %0d, expected %0d", what, index, value, expected));
endtask

task automatic expect_drop_delta(input int port, input drop_reason_e reason,
                                 input longint unsigned baseline, input longint unsigned expected);
  longint unsigned value;
  drop_count(port, reason, value);
  if (value - baseline != expected)
    tb_error($sformatf(
             "port %0d: %s counted %0d more drops, expected %0d",
             port,
             reason.name(),
             value - baseline,
             expected
             ));
endtask

// A frame that the hub must drop. It goes to its port without a prediction,
// so any copy of it that leaves is reported by the scoreboard.
task automatic send_dropped(input tb_frame frame);
  tx_queue[frame.in_port].push_back(frame);
endtask

// Per-stream filter and meter entries
task automatic filter_write(input int stream, input bit block, input bit gate_open,
                            input int meter, input bit drop_yellow, input int unsigned max_sdu);
  reg_write(WIN_PSFP + WIN_DATA0, {
            5'h0, 11'(max_sdu), 8'(meter < 0 ? 0 : meter), 3'h0, drop_yellow, meter >= 0,
            gate_open, block, 1'b1});
  window_command(WIN_PSFP, OP_WRITE, stream);
endtask

task automatic meter_write(input int meter, input int unsigned cir, input int unsigned cbs,
                           input int unsigned eir, input int unsigned ebs);
  reg_write(WIN_METER + WIN_DATA0, cir);
  reg_write(WIN_METER + WIN_DATA0 + 4, cbs);
  reg_write(WIN_METER + WIN_DATA0 + 8, eir);
  reg_write(WIN_METER + WIN_DATA0 + 12, ebs);
  window_command(WIN_METER, OP_WRITE, meter);
endtask

// Stream counters 0 to 6: matched, passed, filter, gate, SDU, red, yellow
task automatic expect_filter_counts(input int stream, input int unsigned counts[7]);
  string names[7] = '{"matched", "passed", "filter", "gate", "SDU", "meter drops", "meter yellow"};
  for (int k = 0; k < 7; k++)
    expect_stat(stream_stat(stream, k), counts[k], $sformatf("stream %0d %s", stream, names[k]));
endtask

// Stream filter, gate, SDU and meter drops from uplink 8 toward a listener
// on link 4, then frames on a disabled port, a frame whose only destination
// is its own port, a VLAN that leaves the ingress port out, and a frame cut
// by a reset of its uplink.
localparam int FILTER_TALKER = UPLINK_PORT_BASE;
localparam int FILTER_LISTENER = 4;

function automatic tb_frame stream_frame(input int stream, input int unsigned length);
  return make_frame(FILTER_TALKER, 48'h0200_0000_8800 | 48'(stream), length, 3'd2);
endfunction

task automatic test_stream_filter_drops();
  longint unsigned baseline[NUM_DROP_REASONS];
  int unsigned     counts[7];
  tb_frame         frame;
  logic    [31:0]  data;

  learn_stations();
  for (int s = 10; s <= 14; s++)
    fdb_insert(48'h0200_0000_8800 | 48'(s), 12'd1, port_mask_t'(1) << FILTER_LISTENER, 0, s);
  for (int r = 1; r < NUM_DROP_REASONS; r++)
    drop_count(FILTER_TALKER, drop_reason_e'(r), baseline[r]);

  // Blocked stream
  filter_write(10, 1, 1, -1, 0, 0);
  for (int n = 0; n < 3; n++) send_dropped(stream_frame(10, 100));

  // Closed stream gate, then open
  filter_write(11, 0, 0, -1, 0, 0);
  for (int n = 0; n < 2; n++) send_dropped(stream_frame(11, 100));
  drain();
  #2000;
  filter_write(11, 0, 1, -1, 0, 0);
  void'(send(stream_frame(11, 100)));

  // Maximum SDU of 200 bytes, the stored length with the VLAN tag
  filter_write(12, 0, 1, -1, 0, 200);
  void'(send(stream_frame(12, 200)));
  send_dropped(stream_frame(12, 201));
  send_dropped(stream_frame(12, 1000));

  // Meters that never refill: 1,000 committed and 500 excess bytes for
  // 400-byte frames give green, green, yellow, red
  meter_write(3, 0, 1000, 0, 500);
  meter_write(4, 0, 1000, 0, 500);
  filter_write(13, 0, 1, 3, 0, 0);
  filter_write(14, 0, 1, 4, 1, 0);
  for (int n = 0; n < 3; n++) void'(send(stream_frame(13, 400)));
  send_dropped(stream_frame(13, 400));
  for (int n = 0; n < 2; n++) void'(send(stream_frame(14, 400)));
  for (int n = 0; n < 2; n++) send_dropped(stream_frame(14, 400));
  drain();
  #2000;

  counts = '{3, 0, 3, 0, 0, 0, 0};
  expect_filter_counts(10, counts);
  counts = '{3, 1, 0, 2, 0, 0, 0};
  expect_filter_counts(11, counts);
  counts = '{3, 1, 0, 0, 2, 0, 0};
  expect_filter_counts(12, counts);
  counts = '{4, 3, 0, 0, 0, 1, 1};
  expect_filter_counts(13, counts);
  counts = '{4, 2, 0, 0, 0, 2, 2};
  expect_filter_counts(14, counts);
  expect_drop_delta(FILTER_TALKER, DROP_FILTER, baseline[DROP_FILTER], 3);
  expect_drop_delta(FILTER_TALKER, DROP_GATE, baseline[DROP_GATE], 2);
  expect_drop_delta(FILTER_TALKER, DROP_SDU, baseline[DROP_SDU], 2);
  expect_drop_delta(FILTER_TALKER, DROP_METER, baseline[DROP_METER], 3);

  // Disabled port: its frames are filter drops at the port
  drop_count(UPLINK_PORT_BASE + 1, DROP_FILTER, baseline[DROP_FILTER]);
  reg_read(port_reg(UPLINK_PORT_BASE + 1, PORT_CTRL), data);
  reg_write(port_reg(UPLINK_PORT_BASE + 1, PORT_CTRL), data & ~32'h1);
  #1000;
  for (int n = 0; n < 4; n++)
    send_dropped(make_frame(UPLINK_PORT_BASE + 1, station_mac(2, n), 200, 3'd0));
  drain();
  #2000;
  reg_write(port_reg(UPLINK_PORT_BASE + 1, PORT_CTRL), data);
  #1000;
  expect_drop_delta(UPLINK_PORT_BASE + 1, DROP_FILTER, baseline[DROP_FILTER], 4);

  // No port left: a station learned on the ingress port itself
  drop_count(FILTER_TALKER, DROP_NO_ROUTE, baseline[DROP_NO_ROUTE]);
  for (int n = 0; n < 3; n++)
    if (send(make_frame(FILTER_TALKER, station_mac(FILTER_TALKER, n), 120, 3'd0)) != DROP_NO_ROUTE)
      tb_error("model routes a frame to its own port");
  drain();
  #2000;
  expect_drop_delta(FILTER_TALKER, DROP_NO_ROUTE, baseline[DROP_NO_ROUTE], 3);

  // VLAN 7 without the ingress port
  drop_count(FILTER_TALKER, DROP_VLAN, baseline[DROP_VLAN]);
  vlan_write(12'd7, ~(port_mask_t'(1) << FILTER_TALKER));
  for (int n = 0; n < 2; n++) begin
    frame = new();
    frame.id = next_id++;
    frame.in_port = FILTER_TALKER;
    frame.data = build_frame(station_mac(2, 0), station_mac(FILTER_TALKER, 0), 1, 3'd0, 12'd7, 150,
                             frame.id);
    if (send(frame) != DROP_VLAN) tb_error("model passes a frame from outside its VLAN");
  end
  drain();
  #2000;
  expect_drop_delta(FILTER_TALKER, DROP_VLAN, baseline[DROP_VLAN], 2);

  // Uplink reset in the middle of a long frame. The reset also takes the
  // port down, so its drop counts are no longer exact.
  drop_counts_exact = 0;
  allowed_errors |= 32'(1 << ERR_PORT_DOWN);
  drop_count(UPLINK_PORT_BASE + 1, DROP_TRUNCATED, baseline[DROP_TRUNCATED]);
  frame = make_frame(UPLINK_PORT_BASE + 1, station_mac(2, 1), 1500, 3'd0);
  frame.t_first = 0;
  send_dropped(frame);
  // Polled, since Verilator evaluates the condition of a wait on a class
  // member in every time step from time zero, while the handle is still null
  while (frame.t_first == 0) #1;
  #400;
  xgmii_rst_n[1] = 0;
  #1000;
  xgmii_rst_n[1] = 1;
  wait_ports_up();
  #2000;
  expect_drop_delta(UPLINK_PORT_BASE + 1, DROP_TRUNCATED, baseline[DROP_TRUNCATED], 1);

  // Traffic goes on afterwards
  unicast_sweep(300);
endtask

// Vector recovery on three streams from uplink 8 to link 2, each frame
// sent alone. Stream 20 has in-order mode off and stream 21 on, both with a
// history of 8. Stream 22 has a reset timeout of 3 us.
localparam int RECOVERY_LISTENER = 2;
localparam int RECOVERY_HISTORY = 8;

task automatic send_sequence(input int stream, input logic [15:0] seq,
                             input drop_reason_e expected);
  tb_frame      frame;
  drop_reason_e reason;
  frame = new();
  frame.id = next_id++;
  frame.in_port = UPLINK_PORT_BASE;
  frame.data = insert_rtag(
      build_frame(48'h0200_0000_9900 | 48'(stream), 48'h0200_0000_6602, 1, 3'd4, 12'd1, 90,
                  frame.id), seq);
  reason = send(frame);
  if (reason != expected)
    tb_error($sformatf("stream %0d sequence %0d: model gives %s, expected %s", stream, seq,
                       reason.name(), expected.name()));
  #1500;
endtask

// Stream counters 1 and 7 to 11: passed, duplicates, rogue, out of order,
// lost and resets
task automatic expect_recovery_counts(input int stream, input int unsigned counts[6]);
  int    index [6] = '{1, 7, 8, 9, 10, 11};
  string names [6] = '{"passed", "duplicates", "rogue", "out of order", "lost", "resets"};
  for (int k = 0; k < 6; k++)
    expect_stat(stream_stat(stream, index[k]), counts[k], $sformatf("stream %0d %s", stream,
                                                                    names[k]));
endtask

task automatic test_recovery_windows();
  longint unsigned baseline[NUM_DROP_REASONS];
  longint unsigned resets;
  int unsigned     counts[6];
  logic    [31:0]  data;

  learn_stations();
  stream_write(20, 0, 1, 0, RECOVERY_HISTORY);
  stream_write(21, 0, 1, 1, RECOVERY_HISTORY);
  recovery_stream_write(22, 3, RECOVERY_HISTORY);
  for (int s = 20; s <= 22; s++)
    fdb_insert(48'h0200_0000_9900 | 48'(s), 12'd1, port_mask_t'(1) << RECOVERY_LISTENER, 0, s);
  for (int r = 1; r < NUM_DROP_REASONS; r++)
    drop_count(UPLINK_PORT_BASE, drop_reason_e'(r), baseline[r]);

  // First, next, after a loss, front edge, rogue ahead, late, back edge,
  // rogue behind and a duplicate of the newest
  send_sequence(20, 100, DROP_NONE);
  send_sequence(20, 101, DROP_NONE);
  send_sequence(20, 104, DROP_NONE);
  send_sequence(20, 111, DROP_NONE);
  send_sequence(20, 120, DROP_ROGUE);
  send_sequence(20, 105, DROP_NONE);
  send_sequence(20, 104, DROP_DUPLICATE);
  send_sequence(20, 103, DROP_ROGUE);
  send_sequence(20, 111, DROP_DUPLICATE);
  send_sequence(20, 118, DROP_NONE);

  // In-order mode drops what the history has not seen behind the newest
  send_sequence(21, 200, DROP_NONE);
  send_sequence(21, 203, DROP_NONE);
  send_sequence(21, 201, DROP_OUT_OF_ORDER);
  send_sequence(21, 203, DROP_DUPLICATE);
  send_sequence(21, 196, DROP_OUT_OF_ORDER);
  drain();
  #2000;

  counts = '{6, 2, 2, 0, 14, 0};
  expect_recovery_counts(20, counts);
  counts = '{2, 1, 0, 2, 2, 0};
  expect_recovery_counts(21, counts);
  window_command(WIN_STREAM, OP_READ, 20);
  reg_read(WIN_STREAM + WIN_DATA0 + 4, data);
  if (data[31:16] != 16'd118)
    tb_error($sformatf("stream 20: recovery sequence reads %0d, expected 118", data[31:16]));
  expect_drop_delta(UPLINK_PORT_BASE, DROP_DUPLICATE, baseline[DROP_DUPLICATE], 3);
  expect_drop_delta(UPLINK_PORT_BASE, DROP_ROGUE, baseline[DROP_ROGUE], 2);
  expect_drop_delta(UPLINK_PORT_BASE, DROP_OUT_OF_ORDER, baseline[DROP_OUT_OF_ORDER], 2);

  // The reset timeout runs out with no frame, so the sweep resets the
  // stream before the next frame comes. That frame would be rogue without
  // the reset.
  send_sequence(22, 300, DROP_NONE);
  send_sequence(22, 301, DROP_NONE);
  #20_000;
  stat_read(stream_stat(22, 11), resets);
  if (resets != 1)
    tb_error($sformatf("stream 22: %0d recovery resets after 20 us idle, expected 1", resets));
  model.streams[22].started = 0;
  send_sequence(22, 150, DROP_NONE);
  send_sequence(22, 151, DROP_NONE);
  drain();
  #20_000;
  counts = '{4, 0, 0, 0, 0, 2};
  expect_recovery_counts(22, counts);
endtask

// Copies held behind closed gates on every network port but uplink 8 and
// a stalled host port, while uplink 8 floods 60-byte broadcasts. Once the
// free descriptors that are not promised run out, copies are dropped as
// having no descriptor. Broadcasts of a hold class from link 0, promised one
// descriptor per cell and granted about 44 cells by a small ingress
// threshold, then use up their promise and drop the rest of their copies for
// fan-out.
localparam int unsigned CLOSED_CYCLE_NS = 1_000_000;

// The admin list of a port, armed separately so that no port is armed while
// another one's list is still being written
task automatic gate_load(input int port, input logic [7:0] gates[], input int unsigned intervals[],
                         input int unsigned cycle_ns, input longint base_ns,
                         input int unsigned guard_ns);
  logic [31:0] data;
  int          bank;
  reg_read(gcl_reg(port, GCL_CTRL), data);
  bank = data[4] ? 0 : 1;
  foreach (gates[k]) gcl_entry(port, bank, k, gates[k], 0, intervals[k]);
  reg_write(gcl_reg(port, GCL_ADMIN_LEN), gates.size());
  reg_write(gcl_reg(port, GCL_ADMIN_BASE_NS), 32'(base_ns % 1_000_000_000));
  reg_write(gcl_reg(port, GCL_ADMIN_BASE_SEC), 32'(base_ns / 1_000_000_000));
  reg_write(gcl_reg(port, GCL_ADMIN_CYCLE), cycle_ns);
  reg_write(gcl_reg(port, GCL_GUARD), guard_ns);
endtask

task automatic gate_arm(input int port, input longint swap_ns);
  reg_write(gcl_reg(port, GCL_SWAP_NS), 32'(swap_ns % 1_000_000_000));
  reg_write(gcl_reg(port, GCL_SWAP_SEC), 32'(swap_ns / 1_000_000_000));
  reg_write(gcl_reg(port, GCL_CTRL), 32'h3);
endtask

function automatic longint ptp_now();
  return longint'($realtime - ptp_zero);
endfunction

task automatic wait_swap(input int port);
  logic [31:0] data;
  realtime     start;
  start = $realtime;
  do begin
    #500;
    reg_read(gcl_reg(port, GCL_CTRL), data);
    if ($realtime - start > 100_000) begin
      tb_error($sformatf("port %0d: swap still armed after 100 us", port));
      break;
    end
  end while (data[1]);
endtask

task automatic test_descriptor_drops();
  localparam int unsigned FLOOD_FRAMES = 1000;
  logic            [7:0] closed         [] = '{8'h00};
  int unsigned           whole_cycle    [] = '{CLOSED_CYCLE_NS};
  longint unsigned       no_desc_before;
  longint unsigned       no_desc_after;
  longint unsigned       fanout_before;
  longint unsigned       fanout_after;
  longint unsigned       space_before;
  longint unsigned       space_after;
  logic            [31:0] free;
  tb_frame               flood          [$];
  tb_frame               frame;
  int unsigned           delivered;
  longint                swap_at;

  learn_stations();
  thresh_write(0, 1, thresh_value(16, 0), THRESH_EG_RESET);
  set_class_mode(0, 8'h00, 8'h02);
  reg_write(port_reg(0, PORT_FANOUT), 32'h1111_1111);
  drop_total(DROP_NO_DESC, no_desc_before);
  drop_total(DROP_FANOUT, fanout_before);
  drop_total(DROP_NO_SPACE, space_before);

  // Every gate closed on links and uplink 9, host stalled
  swap_at = ptp_now() + 60_000;
  for (int p = 0; p < NUM_NET_PORTS; p++)
    if (p != UPLINK_PORT_BASE) gate_load(p, closed, whole_cycle, CLOSED_CYCLE_NS, swap_at, 0);
  for (int p = 0; p < NUM_NET_PORTS; p++) if (p != UPLINK_PORT_BASE) gate_arm(p, swap_at);
  for (int p = 0; p < NUM_NET_PORTS; p++) if (p != UPLINK_PORT_BASE) wait_swap(p);
  host_sink_hold = 1;

  // Flood until the unpromised descriptors are gone
  for (int n = 0; n < FLOOD_FRAMES; n++) begin
    frame = make_frame(UPLINK_PORT_BASE, 48'hFFFF_FFFF_FFFF, 60, 3'd0);
    void'(send(frame, 1));
    flood.push_back(frame);
    while (tx_queue[UPLINK_PORT_BASE].size() > 4) #50;
  end
  wait (tx_queue[UPLINK_PORT_BASE].size() == 0);
  #3000;
  drop_total(DROP_NO_DESC, no_desc_after);
  reg_read(REG_FREE_DESC, free);
  $display("descriptor drops: %0d copies without a descriptor, FREE_DESC %0d",
           no_desc_after - no_desc_before, free[13:0]);
  if (no_desc_after == no_desc_before)
    tb_error("no copy was dropped for want of a descriptor");

  // Hold-class broadcasts from link 0, as far as its credit goes
  for (int n = 0; n < 60; n++) begin
    frame = make_frame(0, 48'hFFFF_FFFF_FFFF, 60, 3'd1);
    void'(send(frame, 1));
    flood.push_back(frame);
  end
  fork
    wait (tx_idle(0));
    #50_000;
  join_any
  disable fork;
  #3000;
  drop_total(DROP_FANOUT, fanout_after);
  reg_read(REG_FREE_DESC, free);
  $display("descriptor drops: %0d copies of the link broadcasts dropped for fan-out, %0d frames still at link 0, FREE_DESC %0d",
           fanout_after - fanout_before, tx_queue[0].size() + link_outstanding[0], free[13:0]);
  if (fanout_after == fanout_before) tb_error("no copy was dropped for fan-out");

  // Open everything and count what leaves, until every descriptor is back
  host_sink_hold = 0;
  for (int p = 0; p < NUM_NET_PORTS; p++) if (p != UPLINK_PORT_BASE) reg_write(gcl_reg(p, GCL_CTRL), 0);
  drain();
  begin
    realtime start;
    start = $realtime;
    do begin
      #5000;
      reg_read(REG_FREE_DESC, free);
    end while (free[13:0] != NUM_DESC && $realtime - start < 1_000_000);
  end
  #5000;
  drop_total(DROP_NO_DESC, no_desc_after);
  drop_total(DROP_FANOUT, fanout_after);
  drop_total(DROP_NO_SPACE, space_after);
  delivered = 0;
  foreach (flood[i])
    for (int p = 0; p < NUM_PORTS; p++)
      if (p != flood[i].in_port && egress_start.exists({32'(p), flood[i].id})) delivered++;
  $display("descriptor drops: %0d copies offered, %0d sent, %0d no descriptor, %0d fan-out, %0d no space",
           flood.size() * (NUM_PORTS - 1), delivered, no_desc_after - no_desc_before,
           fanout_after - fanout_before, space_after - space_before);
  if (longint'(delivered) + (no_desc_after - no_desc_before) + (fanout_after - fanout_before) +
      (space_after - space_before) != longint'(flood.size() * (NUM_PORTS - 1)))
    tb_error("copies sent and dropped do not add up to the copies offered");
endtask

// Express frames on link 0 whose gate opens for their projected time plus
// 20 ns, while preemptable 1,518-byte frames keep the link busy. An express
// frame that waits for the cut of a preemptable link frame misses its window
// and is dropped as late. Every express frame either leaves inside its gate
// or is counted late.
localparam int unsigned LATE_CYCLE_NS = 5_000;
localparam int unsigned LATE_WINDOW_NS = 256 + 20;

task automatic test_late_express();
  logic            [7:0] gates      [] = '{8'h7F, 8'hFF};
  int unsigned           intervals  [] = '{LATE_CYCLE_NS - LATE_WINDOW_NS, LATE_WINDOW_NS};
  longint unsigned       late_before;
  longint unsigned       late_after;
  longint unsigned       misses_before;
  longint unsigned       misses_after;
  tb_frame               express    [$];
  int unsigned           delivered;

  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'h80, 8'h00);
  learn_stations();
  drop_count(0, DROP_LATE, late_before);
  stat_read(stat_index(0, 17), misses_before);
  gate_load(0, gates, intervals, LATE_CYCLE_NS, 0, 0);
  gate_arm(0, ptp_now() + 20_000);
  wait_swap(0);
  #LATE_CYCLE_NS;

  fork
    for (int n = 0; n < 40; n++) begin
      void'(send(make_frame(UPLINK_PORT_BASE + 1, station_mac(0, n % 4), 1518, 3'd0)));
      while (tx_queue[UPLINK_PORT_BASE+1].size() > 1) #100;
      #2000;
    end
    begin
      #4000;
      for (int n = 0; n < 30; n++) begin
        tb_frame frame;
        frame = make_frame(UPLINK_PORT_BASE, station_mac(0, n % 4), 60, 3'd7);
        void'(send(frame, 1));
        express.push_back(frame);
        #(LATE_CYCLE_NS * 2);
      end
    end
  join
  drain();
  #3000;

  drop_count(0, DROP_LATE, late_after);
  stat_read(stat_index(0, 17), misses_after);
  delivered = 0;
  foreach (express[i]) begin
    real phase;
    if (!egress_start.exists({32'(0), express[i].id})) continue;
    delivered++;
    phase = egress_start[{32'(0), express[i].id}] - ptp_zero;
    phase = phase - LATE_CYCLE_NS * $floor(phase / LATE_CYCLE_NS);
    if (phase < LATE_CYCLE_NS - LATE_WINDOW_NS - 20.0 ||
        phase + projected_ns(0, 60) > LATE_CYCLE_NS + 20.0)
      tb_error($sformatf("link 0: express frame %0d starts %0.1f ns into the cycle, gate opens at %0d",
                         express[i].id, phase, LATE_CYCLE_NS - LATE_WINDOW_NS));
  end
  $display("late express: %0d of %0d express frames sent, %0d counted late, %0d window misses",
           delivered, express.size(), late_after - late_before, misses_after - misses_before);
  if (late_after == late_before) tb_error("link 0: no express frame was dropped as late");
  if (longint'(delivered) + (late_after - late_before) != longint'(express.size()))
    tb_error("link 0: express frames sent and dropped late do not add up");
  reg_write(gcl_reg(0, GCL_CTRL), 0);
endtask

// The list of the late express test on link 0 drops every 60-byte class 7
// packet as late. A swap then widens the window to 1,000 ns. Packets queued
// while the swap is armed wait for it instead of being dropped on the old
// list's figure, and every packet sent after the swap leaves inside the new
// window.
localparam int unsigned WIDE_WINDOW_NS = 1_000;

// With +late_window_ns the narrow window takes that length instead.
task automatic test_late_swap();
  logic            [7:0] gates      [] = '{8'h7F, 8'hFF};
  int unsigned           narrow_ns;
  int unsigned           narrow     [];
  int unsigned           wide       [] = '{LATE_CYCLE_NS - WIDE_WINDOW_NS, WIDE_WINDOW_NS};
  longint unsigned       late_before;
  longint unsigned       late_narrow;
  longint unsigned       late_after;
  longint                swap_at;
  tb_frame               dropped    [$];
  tb_frame               kept       [$];
  tb_frame               frame;

  if (!$value$plusargs("late_window_ns=%d", narrow_ns)) narrow_ns = LATE_WINDOW_NS;
  narrow = '{LATE_CYCLE_NS - narrow_ns, narrow_ns};
  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'h80, 8'h00);
  learn_stations();
  gate_load(0, gates, narrow, LATE_CYCLE_NS, 0, 0);
  gate_arm(0, ptp_now() + 20_000);
  wait_swap(0);
  #(LATE_CYCLE_NS * 3);

  // Narrow window: each packet is dropped
  drop_count(0, DROP_LATE, late_before);
  for (int n = 0; n < 4; n++) begin
    frame = make_frame(UPLINK_PORT_BASE, station_mac(0, n % 4), 60, 3'd7);
    void'(send(frame, 1));
    dropped.push_back(frame);
    #2000;
  end
  #3000;
  drop_count(0, DROP_LATE, late_narrow);
  foreach (dropped[i])
    if (egress_start.exists({32'(0), dropped[i].id}))
      tb_error($sformatf("link 0: frame %0d left through a %0d ns window", dropped[i].id,
                         narrow_ns));
  if (late_narrow - late_before != longint'(dropped.size()))
    tb_error($sformatf("link 0: %0d of %0d packets longer than their window counted late",
                       late_narrow - late_before, dropped.size()));

  // Wide window armed, packets queued before the swap wait for it. The swap
  // lands on a cycle start, so no all-open gap comes before the new list.
  swap_at = LATE_CYCLE_NS * ((ptp_now() + 30_000) / LATE_CYCLE_NS);
  gate_load(0, gates, wide, LATE_CYCLE_NS, 0, 0);
  gate_arm(0, swap_at);
  for (int n = 0; n < 6; n++) begin
    frame = make_frame(UPLINK_PORT_BASE, station_mac(0, n % 4), 60, 3'd7);
    void'(send(frame));
    kept.push_back(frame);
    #3000;
  end
  wait_swap(0);

  // Right after the swap, before the new list's figure is known, and later
  for (int n = 0; n < 6; n++) begin
    frame = make_frame(UPLINK_PORT_BASE, station_mac(0, n % 4), 60, 3'd7);
    void'(send(frame));
    kept.push_back(frame);
    #(LATE_CYCLE_NS);
  end
  drain();
  #3000;

  drop_count(0, DROP_LATE, late_after);
  foreach (kept[i]) begin
    real phase;
    if (!egress_start.exists({32'(0), kept[i].id})) begin
      tb_error($sformatf("link 0: frame %0d never left after the swap", kept[i].id));
      continue;
    end
    phase = egress_start[{32'(0), kept[i].id}] - ptp_zero;
    if (phase < real'(swap_at))
      tb_error($sformatf("link 0: frame %0d left before the swap", kept[i].id));
    phase = phase - LATE_CYCLE_NS * $floor(phase / LATE_CYCLE_NS);
    if (phase < LATE_CYCLE_NS - WIDE_WINDOW_NS - 20.0 ||
        phase + projected_ns(0, 60) > LATE_CYCLE_NS + 20.0)
      tb_error($sformatf("link 0: frame %0d starts %0.1f ns into the cycle, gate opens at %0d",
                         kept[i].id, phase, LATE_CYCLE_NS - WIDE_WINDOW_NS));
  end
  $display("late swap: %0d of %0d dropped under the %0d ns window, %0d more after the swap was armed, %0d sent",
           late_narrow - late_before, dropped.size(), narrow_ns, late_after - late_narrow,
           kept.size());
  if (late_after != late_narrow) tb_error("link 0: packets dropped late after the swap was armed");
  reg_write(gcl_reg(0, GCL_CTRL), 0);
endtask

// Class 3 of uplink 9 is closed in every entry of its list. Its copies wait
// without being counted and do not hold up class 0 of the same port, and
// they leave once a list that opens class 3 is swapped in.
task automatic test_gate_never_open();
  localparam int OUT = UPLINK_PORT_BASE + 1;
  logic            [7:0] closed_gates [] = '{8'hF7, 8'h01};
  int unsigned           closed_times [] = '{3000, 2000};
  logic            [7:0] open_gates   [] = '{8'hFF};
  int unsigned           open_times   [] = '{5000};
  longint unsigned       late_before;
  longint unsigned       late_after;
  tb_frame               held         [$];
  tb_frame               passing      [$];
  tb_frame               frame;

  // The swap lands on a cycle start, since every gate is open before the
  // first cycle of a list
  learn_stations();
  gate_load(OUT, closed_gates, closed_times, 5000, 0, 0);
  gate_arm(OUT, 5000 * ((ptp_now() + 20_000) / 5000));
  wait_swap(OUT);
  drop_count(OUT, DROP_LATE, late_before);

  for (int n = 0; n < 4; n++) begin
    frame = make_frame(UPLINK_PORT_BASE, station_mac(OUT, n % 4), 200, 3'd3);
    void'(send(frame));
    held.push_back(frame);
  end
  for (int n = 0; n < 8; n++) begin
    frame = make_frame(UPLINK_PORT_BASE, station_mac(OUT, n % 4), 200, 3'd0);
    void'(send(frame));
    passing.push_back(frame);
    #1000;
  end
  #30_000;

  foreach (held[i])
    if (egress_start.exists({32'(OUT), held[i].id}))
      tb_error($sformatf("uplink 9: class 3 frame %0d left while its gate never opens", held[i].id));
  foreach (passing[i])
    if (!egress_start.exists({32'(OUT), passing[i].id}))
      tb_error($sformatf("uplink 9: class 0 frame %0d held up behind class 3", passing[i].id));
  drop_count(OUT, DROP_LATE, late_after);
  if (late_after != late_before)
    tb_error($sformatf("uplink 9: %0d copies counted late while class 3 never opens",
                       late_after - late_before));

  // A list that opens class 3 lets them go
  gate_load(OUT, open_gates, open_times, 5000, 0, 0);
  gate_arm(OUT, ptp_now() + 20_000);
  wait_swap(OUT);
  drain();
  #3000;
  drop_count(OUT, DROP_LATE, late_after);
  $display("never open: %0d class 3 frames held and then sent, %0d class 0 frames passed, %0d counted late",
           held.size(), passing.size(), late_after - late_before);
  if (late_after != late_before) tb_error("uplink 9: class 3 copies counted late");
  reg_write(gcl_reg(OUT, GCL_CTRL), 0);
endtask

// Class 7 of uplink 9 opens for 1 us every 10 us. A frame waits for each
// opening, and the far end starts sending local fault ordered sets 100 ns
// before it, so the port cannot start the frame in its window and drops it
// as late. Every class 7 frame either leaves inside its gate or is counted
// late.
localparam int unsigned FAULT_CYCLE_NS = 10_000;
localparam int unsigned FAULT_WINDOW_NS = 1_000;

task automatic test_late_uplink();
  localparam int OUT = UPLINK_PORT_BASE + 1;
  logic            [7:0] gates     [] = '{8'h7F, 8'hFF};
  int unsigned           intervals [] = '{FAULT_CYCLE_NS - FAULT_WINDOW_NS, FAULT_WINDOW_NS};
  longint unsigned       late_before;
  longint unsigned       late_after;
  longint unsigned       down_before;
  longint unsigned       down_after;
  tb_frame               gated     [$];
  int unsigned           delivered;

  allowed_errors |= 32'(1 << ERR_PORT_DOWN);
  learn_stations();
  drop_count(OUT, DROP_LATE, late_before);
  drop_count(OUT, DROP_PORT_DOWN, down_before);
  gate_load(OUT, gates, intervals, FAULT_CYCLE_NS, 0, 0);
  gate_arm(OUT, ptp_now() + 20_000);
  wait_swap(OUT);

  for (int n = 0; n < 8; n++) begin
    tb_frame frame;
    longint  cycle_start;
    cycle_start = FAULT_CYCLE_NS * (ptp_now() / FAULT_CYCLE_NS + 1);
    #(real'(cycle_start + 200 - ptp_now()));
    frame = make_frame(UPLINK_PORT_BASE, station_mac(OUT, n % 4), 60, 3'd7);
    void'(send(frame, 1));
    gated.push_back(frame);
    #(real'(cycle_start + FAULT_CYCLE_NS - FAULT_WINDOW_NS - 100 - ptp_now()));
    g_xgmii[1].u_bfm.send_fault(400, 0);
  end
  drain();
  #5000;

  drop_count(OUT, DROP_LATE, late_after);
  drop_count(OUT, DROP_PORT_DOWN, down_after);
  delivered = 0;
  foreach (gated[i]) begin
    real phase;
    if (!egress_start.exists({32'(OUT), gated[i].id})) continue;
    delivered++;
    phase = egress_start[{32'(OUT), gated[i].id}] - ptp_zero;
    phase = phase - FAULT_CYCLE_NS * $floor(phase / FAULT_CYCLE_NS);
    if (phase < FAULT_CYCLE_NS - FAULT_WINDOW_NS - 20.0)
      tb_error($sformatf("uplink 9: class 7 frame %0d starts %0.1f ns into the cycle, gate opens at %0d",
                         gated[i].id, phase, FAULT_CYCLE_NS - FAULT_WINDOW_NS));
  end
  // A copy that waits for its window when the fault comes is dropped with the
  // port, not as late
  $display("late uplink: %0d of %0d gated frames sent, %0d counted late, %0d port-down", delivered,
           gated.size(), late_after - late_before, down_after - down_before);
  if (down_after == down_before) tb_error("uplink 9: no gated frame was dropped for the fault");
  if (longint'(delivered) + (late_after - late_before) + (down_after - down_before) !=
      longint'(gated.size()))
    tb_error("uplink 9: gated frames sent and dropped do not add up");
  reg_write(gcl_reg(OUT, GCL_CTRL), 0);
endtask

// Gate list swaps on link 1 and uplink 9 with a guard band of 20 us, which
// no window of the lists fits, so class-0 frames wait while their gate is
// open. The second swap lands while they wait. Swaps too close to the
// present are refused, and so are admin writes while a swap is armed.
localparam int unsigned GUARD_NS = 20_000;

task automatic check_operating(input int port, input int bank, input int unsigned length,
                               input int unsigned cycle_ns);
  logic [31:0] data;
  reg_read(gcl_reg(port, GCL_CTRL), data);
  if (data[4] != bank[0] || data[1])
    tb_error($sformatf("port %0d: GCL_CTRL reads %08x, expected bank %0d in use and no swap armed",
                       port, data, bank));
  reg_expect(gcl_reg(port, 16'h20), length, $sformatf("port %0d GCL_OPER_LEN", port));
  reg_expect(gcl_reg(port, 16'h24), cycle_ns, $sformatf("port %0d GCL_OPER_CYCLE", port));
endtask

task automatic test_gate_swaps();
  int                     ports         [2] = '{1, UPLINK_PORT_BASE + 1};
  logic            [ 7:0] first_gates   [] = '{8'hFF, 8'hFE};
  int unsigned            first_times   [] = '{3000, 1000};
  logic            [ 7:0] second_gates  [] = '{8'hFF, 8'hFE};
  int unsigned            second_times  [] = '{4000, 1000};
  logic            [31:0] data;
  logic            [31:0] status;
  bit                     error;
  int                     bank          [2];
  longint                 swap_at;
  tb_frame                waiting       [$];
  realtime                release_at;

  required_errors |= 32'(1 << ERR_GCL_SWAP);
  learn_stations();

  // First swap, which puts a list in operation on both ports
  swap_at = ptp_now() + 20_000;
  foreach (ports[i]) begin
    reg_read(gcl_reg(ports[i], GCL_CTRL), data);
    bank[i] = data[4] ? 0 : 1;
    gate_load(ports[i], first_gates, first_times, 4000, 0, GUARD_NS);
  end
  foreach (ports[i]) gate_arm(ports[i], swap_at);
  foreach (ports[i]) begin
    wait_swap(ports[i]);
    check_operating(ports[i], bank[i], 2, 4000);
  end

  // A swap 3 us ahead is refused
  foreach (ports[i]) begin
    reg_write(REG_ERR_STATUS, 32'(1 << ERR_GCL_SWAP));
    reg_write(REG_ERR_FIRST, 32'h8000_0000);
    reg_write(gcl_reg(ports[i], GCL_SWAP_NS), 32'(ptp_now() + 3000));
    reg_write(gcl_reg(ports[i], GCL_CTRL), 32'h3);
    #2000;
    check_operating(ports[i], bank[i], 2, 4000);
    reg_read(REG_ERR_STATUS, status);
    if (!status[ERR_GCL_SWAP])
      tb_error($sformatf("port %0d: refused swap without ERR_GCL_SWAP, ERR_STATUS %08x", ports[i],
                         status));
    reg_read(REG_ERR_FIRST, data);
    if (!data[31] || data[4:0] != 5'(ERR_GCL_SWAP) || data[11:8] != 4'(ports[i]))
      tb_error($sformatf("port %0d: ERR_FIRST reads %08x after a refused swap", ports[i], data));
  end

  // Class-0 frames wait, since no opening fits the guard band
  for (int n = 0; n < 8; n++) begin
    tb_frame frame;
    frame = make_frame(n % 2 ? HOST_PORT : UPLINK_PORT_BASE, station_mac(ports[n/4], n % 4), 100,
                       3'd0);
    void'(send(frame));
    waiting.push_back(frame);
  end

  // Second swap at a time when both lists hold class 0 open
  swap_at = 4000 * ((ptp_now() + 30_000) / 4000) + 500;
  foreach (ports[i]) begin
    bank[i] = 1 - bank[i];
    gate_load(ports[i], second_gates, second_times, 5000, swap_at, GUARD_NS);
  end
  foreach (ports[i]) gate_arm(ports[i], swap_at);

  // Admin writes are refused while the swap is armed
  foreach (ports[i]) begin
    u_apb.access(1, gcl_reg(ports[i], GCL_ADMIN_LEN), 1, data, error);
    if (!error) tb_error($sformatf("port %0d: GCL_ADMIN_LEN written while a swap is armed", ports[i]));
    reg_expect(gcl_reg(ports[i], GCL_ADMIN_LEN), 2, $sformatf("port %0d GCL_ADMIN_LEN", ports[i]));
    reg_write(WIN_GCL + WIN_DATA0, 32'h0000_0000);
    reg_write(WIN_GCL + WIN_DATA0 + 4, 100);
    reg_write(WIN_GCL + WIN_CMD, (32'(OP_WRITE) << 16) | 32'((ports[i] << 9) | (bank[i] << 8)));
    do reg_read(WIN_GCL + WIN_WSTATUS, status); while (status[0]);
    if (!status[1])
      tb_error($sformatf("port %0d: admin list entry written while a swap is armed", ports[i]));
  end
  foreach (ports[i]) begin
    wait_swap(ports[i]);
    check_operating(ports[i], bank[i], 2, 5000);
  end
  window_command(WIN_GCL, OP_READ, (ports[0] << 9) | (bank[0] << 8));
  reg_expect(WIN_GCL + WIN_DATA0, 32'h0000_00FF, "first entry of the new list");

  // Nothing has left yet. Without the guard band the frames fit.
  #2000;
  foreach (waiting[i])
    if (egress_start.exists({32'(ports[0]), waiting[i].id}) ||
        egress_start.exists({32'(ports[1]), waiting[i].id}))
      tb_error($sformatf("frame %0d left while the guard band held its class", waiting[i].id));
  release_at = $realtime;
  foreach (ports[i]) reg_write(gcl_reg(ports[i], GCL_GUARD), 0);
  drain();

  // Every frame inside an opening of the new list
  foreach (waiting[i]) begin
    int  port;
    real start;
    real phase;
    port = ports[0];
    if (!egress_start.exists({32'(port), waiting[i].id})) port = ports[1];
    if (!egress_start.exists({32'(port), waiting[i].id})) continue;
    start = egress_start[{32'(port), waiting[i].id}];
    if (start < release_at)
      tb_error($sformatf("frame %0d left before the guard band was cleared", waiting[i].id));
    phase = start - ptp_zero - real'(swap_at);
    phase = phase - 5000.0 * $floor(phase / 5000.0);
    if (phase < 0.0 || phase + projected_ns(port, 100) > 4000.0 + 20.0)
      tb_error($sformatf("port %0d: frame %0d sent %0.1f ns into the cycle, gate open to 4000",
                         port, waiting[i].id, phase));
  end
  foreach (ports[i]) reg_write(gcl_reg(ports[i], GCL_CTRL), 0);
endtask

// Shaper on class 2 of uplink 9 at 2.5 Gb/s. First hiCredit: class 2 waits
// 12 us behind class 7, so its credit stops at 2,000 bits, and the burst
// after must stay within the slope plus hiCredit. Then loCredit: with
// -2,000 bits, each 1,500-byte frame leaves its credit at the floor, so
// frames follow 800 ns after the end of the one before.
localparam int unsigned SHAPER_SLOPE_KBPS = 2_500_000;

task automatic shaper_write(input int hi_credit, input int lo_credit);
  reg_write(WIN_CBS + WIN_DATA0, 32'((2 << 1) | 1));
  reg_write(WIN_CBS + WIN_DATA0 + 4, SHAPER_SLOPE_KBPS);
  reg_write(WIN_CBS + WIN_DATA0 + 8, 32'(hi_credit));
  reg_write(WIN_CBS + WIN_DATA0 + 12, 32'(lo_credit));
  window_command(WIN_CBS, OP_WRITE, ((UPLINK_PORT_BASE + 1) << 1) | 0);
endtask

task automatic test_shaper_limits();
  localparam int HI_CREDIT = 2000;
  localparam int LO_CREDIT = -2000;
  localparam int OUT = UPLINK_PORT_BASE + 1;
  tb_frame shaped [$];
  realtime starts [$];
  real     bits   [$];
  real     slope;
  real     excess;
  real     spacing;
  real     expected;
  int      burst;

  slope = real'(SHAPER_SLOPE_KBPS) / 1e6;
  learn_stations();
  shaper_write(HI_CREDIT, -1_000_000);

  // Class 7 from two ports, then class 2 behind it
  for (int n = 0; n < 10; n++) begin
    void'(send(make_frame(HOST_PORT, station_mac(OUT, n % 4), 1500, 3'd7)));
    void'(send(make_frame(UPLINK_PORT_BASE, station_mac(OUT, n % 4), 1500, 3'd7)));
  end
  for (int n = 0; n < 20; n++) begin
    tb_frame frame;
    frame = make_frame(UPLINK_PORT_BASE, station_mac(OUT, n % 4), 60, 3'd2);
    void'(send(frame));
    shaped.push_back(frame);
  end
  drain();
  foreach (shaped[i]) begin
    if (!egress_start.exists({32'(OUT), shaped[i].id})) continue;
    starts.push_back(egress_start[{32'(OUT), shaped[i].id}]);
  end
  starts.sort();
  bits.push_back(0.0);
  foreach (starts[i]) bits.push_back(bits[$] + 8.0 * real'(60 + 24));
  excess = -1e9;
  for (int i = 0; i < starts.size(); i++)
    for (int j = i + 1; j < starts.size(); j++)
      if (bits[j] - bits[i] - slope * (starts[j] - starts[i]) > excess)
        excess = bits[j] - bits[i] - slope * (starts[j] - starts[i]);
  burst = 1;
  while (burst < starts.size() && starts[burst] - starts[burst-1] < 80.0) burst++;
  $display("shaper: class 2 burst of %0d frames after waiting, worst excess %0.1f bits, hiCredit %0d",
           burst, excess, HI_CREDIT);
  if (starts.size() != shaped.size()) tb_error("shaper: class 2 frames missing");
  if (excess > HI_CREDIT + slope * 25.6)
    tb_error($sformatf("shaper: %0.1f bits above the slope after a wait, hiCredit %0d", excess,
                       HI_CREDIT));
  if (burst < 3) tb_error($sformatf("shaper: burst of %0d frames only after a 12 us wait", burst));

  // Floor
  shaper_write(HI_CREDIT, LO_CREDIT);
  shaped.delete();
  starts.delete();
  for (int n = 0; n < 10; n++) begin
    tb_frame frame;
    frame = make_frame(UPLINK_PORT_BASE, station_mac(OUT, n % 4), 1500, 3'd2);
    void'(send(frame));
    shaped.push_back(frame);
  end
  drain();
  foreach (shaped[i])
    if (egress_start.exists({32'(OUT), shaped[i].id}))
      starts.push_back(egress_start[{32'(OUT), shaped[i].id}]);
  starts.sort();
  expected = uplink_projected_ns(1500) - real'(LO_CREDIT) / slope;
  spacing = starts.size() > 2 ? (starts[$] - starts[1]) / real'(starts.size() - 2) : 0.0;
  $display("shaper: 1,500-byte frames every %0.1f ns with loCredit %0d, %0.1f expected",
           spacing, LO_CREDIT, expected);
  if (starts.size() != shaped.size()) tb_error("shaper: class 2 frames missing at the floor");
  else if (spacing < expected - 6.4 || spacing > expected + 25.6)
    tb_error($sformatf("shaper: frames every %0.1f ns at the floor, expected %0.1f", spacing,
                       expected));
  reg_write(WIN_CBS + WIN_DATA0, 0);
  window_command(WIN_CBS, OP_WRITE, (OUT << 1) | 0);
endtask

// Express 60-byte frames every 600 ns from uplink 8 to link 0 while long
// preemptable frames go the same way. Each gap leaves room for one or two
// 64-byte pieces, so the preemptable packets are cut in every fragment.
task automatic test_preemption_cuts();
  longint unsigned cuts_before;
  longint unsigned cuts_after;
  int unsigned     seen_before;

  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'h80, 8'h00);
  learn_stations();
  stat_read(stat_index(0, 19), cuts_before);
  seen_before = link_cuts_seen[0];
  link_cut_frags[0] = '0;
  fork
    for (int n = 0; n < 4; n++)
      void'(send(make_frame(UPLINK_PORT_BASE + 1, station_mac(0, n % 4), 1518, 3'd0)));
    begin
      #300;
      for (int n = 0; n < 80; n++) begin
        void'(send(make_frame(UPLINK_PORT_BASE, station_mac(0, n % 4), 60, 3'd7)));
        #600;
      end
    end
  join
  drain();
  #2000;
  stat_read(stat_index(0, 19), cuts_after);
  $display("preemption cuts: %0d counted, %0d seen by the endpoint, fragments cut %b",
           cuts_after - cuts_before, link_cuts_seen[0] - seen_before, link_cut_frags[0]);
  for (int k = 0; k < 6; k++)
    if (!link_cut_frags[0][k]) tb_error($sformatf("link 0: no cut in fragment %0d", k));
  if (cuts_after - cuts_before < longint'(link_cuts_seen[0] - seen_before))
    tb_error("link 0: fewer preemption cuts counted than the endpoint saw");
endtask

task automatic run_paths_test(input string name, output bit found);
  found = 1;
  case (name)
    "stream_filter_drops": test_stream_filter_drops();
    "recovery_windows": test_recovery_windows();
    "descriptor_drops": test_descriptor_drops();
    "late_express": test_late_express();
    "late_uplink": test_late_uplink();
    "late_swap": test_late_swap();
    "gate_never_open": test_gate_never_open();
    "gate_swaps": test_gate_swaps();
    "shaper_limits": test_shaper_limits();
    "preemption_cuts": test_preemption_cuts();
    default: found = 0;
  endcase
endtask
