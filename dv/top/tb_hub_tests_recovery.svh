// Stream recovery corner cases

localparam int WRAP_TIMEOUT_US = 5;
localparam int WRAP_HISTORY = 8;
localparam int WRAP_LINK = 3;
localparam int WRAP_FRAMES_BEFORE = 5;
localparam int WRAP_FRAMES_AFTER = 6;

// Either outcome is accepted within one microsecond, the unit of the
// timeout field, of the timeout
localparam int WRAP_TOLERANCE_NS = 1000;

task automatic recovery_stream_write(input int stream, input int unsigned timeout_us,
                                     input int unsigned history);
  reg_write(WIN_STREAM + WIN_DATA0, {16'(timeout_us), 6'h0, 6'(history), 1'b0, 1'b1, 1'b1, 1'b0});
  reg_write(WIN_STREAM + WIN_DATA0 + 4, 32'h0);
  reg_write(WIN_STREAM + WIN_DATA0 + 8, 32'h0);
  reg_write(WIN_STREAM + WIN_DATA0 + 12, 32'h0);
  window_command(WIN_STREAM, OP_WRITE, stream);
  model.set_stream(stream, 0, 1, 1, history);
endtask

// One frame of a ring stream arriving on both uplinks, the first copy on a
// random one and its twin on the other right after
task automatic send_ring_twins(input mac_t da, input logic [15:0] seq, output realtime first_at);
  tb_frame frame;
  tb_frame twin;
  copy_c   copies[$];
  int      first;
  frame = new();
  frame.id = next_id++;
  frame.data = insert_rtag(build_frame(da, 48'h0200_0000_6601, 1, 3'd5, 12'd1, 100, frame.id), seq);
  first = UPLINK_PORT_BASE + rand_range(0, 1);
  frame.in_port = first;
  twin = frame.copy();
  twin.in_port = first == UPLINK_PORT_BASE ? UPLINK_PORT_BASE + 1 : UPLINK_PORT_BASE;
  void'(send(frame, 0, UPLINK_PORT_BASE));
  first_at = $realtime;
  if (model.predict(twin, copies) != DROP_DUPLICATE)
    tb_error($sformatf("model passes the twin of sequence %0d", seq));
  #(rand_range(20, 200));
  tx_queue[twin.in_port].push_back(twin);
endtask

// Recovery resets of a stream counted so far
task automatic read_recovery_resets(input int stream, output longint unsigned value);
  stat_read('h1000 + 16 * stream + 11, value);
endtask

// The sequence number wraps from 65,535 to 0 across a pause near the reset
// timeout. Whether or not the timeout has fired, frame 0 must pass, every
// twin must go as a duplicate and nothing as rogue or out of order. The
// pause is swept across the timeout in 100 ns steps, one stream per step.
task automatic test_frer_wrap();
  int unsigned steps;
  int unsigned timeout_ns;
  timeout_ns = WRAP_TIMEOUT_US * 1000;
  steps = 41;
  for (int step = 0; step < steps; step++) begin
    int                     stream;
    mac_t                   listener;
    int                     pause_ns;
    longint unsigned        resets_before;
    longint unsigned        resets_after;
    longint unsigned        value;
    logic            [15:0] seq;
    realtime                last_first;
    stream   = 200 + step;
    listener = 48'h0200_0000_7700 | 48'(step);
    pause_ns = int'(timeout_ns) - 2000 + 100 * step;
    recovery_stream_write(stream, WRAP_TIMEOUT_US, WRAP_HISTORY);
    fdb_insert(listener, 12'd1, port_mask_t'(1) << WRAP_LINK, 0, stream);

    // Before the wrap, with the reset count read while frames still pass
    seq = 16'(65536 - WRAP_FRAMES_BEFORE);
    fork
      begin
        #1500;
        read_recovery_resets(stream, resets_before);
      end
      for (int n = 0; n < WRAP_FRAMES_BEFORE; n++) begin
        send_ring_twins(listener, seq, last_first);
        seq++;
        if (n != WRAP_FRAMES_BEFORE - 1) #(1000 - ($realtime - last_first));
      end
    join

    // The pause, measured between first copies, and the frames after it
    #(real'(pause_ns) - ($realtime - last_first));
    if (pause_ns > int'(timeout_ns) + WRAP_TOLERANCE_NS) model.streams[stream].started = 0;
    fork
      begin
        #2500;
        read_recovery_resets(stream, resets_after);
      end
      for (int n = 0; n < WRAP_FRAMES_AFTER; n++) begin
        send_ring_twins(listener, seq, last_first);
        seq++;
        #(1000 - ($realtime - last_first));
      end
    join
    drain();

    if (pause_ns < int'(timeout_ns) - WRAP_TOLERANCE_NS && resets_after != resets_before)
      tb_error($sformatf(
               "stream %0d: pause of %0d ns under the %0d us timeout reset recovery",
               stream,
               pause_ns,
               WRAP_TIMEOUT_US
               ));
    if (pause_ns > int'(timeout_ns) + WRAP_TOLERANCE_NS && resets_after != resets_before + 1)
      tb_error($sformatf(
               "stream %0d: pause of %0d ns over the %0d us timeout counted %0d resets",
               stream,
               pause_ns,
               WRAP_TIMEOUT_US,
               resets_after - resets_before
               ));
    if (resets_after > resets_before + 1)
      tb_error(
          $sformatf(
          "stream %0d: %0d resets counted across one pause", stream, resets_after - resets_before));

    // Stream counters: every frame passed once, every twin a duplicate
    stat_read('h1000 + 16 * stream + 1, value);
    if (value != WRAP_FRAMES_BEFORE + WRAP_FRAMES_AFTER)
      tb_error($sformatf(
               "stream %0d: %0d frames passed, expected %0d",
               stream,
               value,
               WRAP_FRAMES_BEFORE + WRAP_FRAMES_AFTER
               ));
    stat_read('h1000 + 16 * stream + 7, value);
    if (value != WRAP_FRAMES_BEFORE + WRAP_FRAMES_AFTER)
      tb_error($sformatf(
               "stream %0d: %0d duplicates, expected %0d",
               stream,
               value,
               WRAP_FRAMES_BEFORE + WRAP_FRAMES_AFTER
               ));
    for (int k = 8; k <= 9; k++) begin
      stat_read('h1000 + 16 * stream + k, value);
      if (value != 0)
        tb_error($sformatf(
                 "stream %0d: %0d %s drops", stream, value, k == 8 ? "rogue" : "out-of-order"));
    end
    $display("pause %0d ns: %0d recovery resets", pause_ns, resets_after - resets_before);
  end
endtask

task automatic run_recovery_test(input string name, output bit found);
  found = 1;
  case (name)
    "frer_wrap": test_frer_wrap();
    default: found = 0;
  endcase
endtask
