`timescale 1ns / 1ps
// Unit testbench for ptl_host

`define TB_ERROR(args) begin error_count++; $error args; end

module tb;
  import ptl_pkg::*;

  localparam longint unsigned PERIOD_PS = 6400;
  localparam longint unsigned PS_PER_NS = 1000;
  localparam longint unsigned PS_PER_SEC = 64'd1_000_000_000_000;

  class frame_c;
    byte unsigned          data      [$];
    host_tuser_in_t        tuser_in;
    host_tuser_out_t       tuser_out;
    in_meta_t              meta;
    word_err_e             err;
    bit                    bad;
    bit                    bad_keep;
    bit                    ts_req;
    bit              [7:0] ts_tag;
    ctime_t                ts;
  endclass

  int error_count = 0;

  function automatic bit same_bytes(input byte unsigned a[$], input byte unsigned b[$]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  // Clock, reset, time copy
  logic                                   clk;
  logic                                   rst_n;
  logic                                   keep_rst_n;
  longint unsigned                        now_ps;
  longint unsigned                        cycle;

  logic            [       WORD_BITS-1:0] s_axis_tdata;
  logic            [                 7:0] s_axis_tkeep;
  logic                                   s_axis_tlast;
  logic            [ HOST_TUSER_IN_W-1:0] s_axis_tuser;
  logic                                   s_axis_tvalid;
  logic                                   s_axis_tready;
  logic            [       WORD_BITS-1:0] m_axis_tdata;
  logic            [                 7:0] m_axis_tkeep;
  logic                                   m_axis_tlast;
  logic            [HOST_TUSER_OUT_W-1:0] m_axis_tuser;
  logic                                   m_axis_tvalid;
  logic                                   m_axis_tready;
  logic                                   port_xing_in_valid;
  xword_t                                 port_xing_in_word;
  logic                                   xing_port_in_ready;
  logic                                   port_core_taken;
  logic                                   xing_port_eg_valid;
  xword_t                                 xing_port_eg_word;
  logic                                   port_xing_eg_ready;
  logic                                   port_xing_evt_valid;
  port_evt_t                              port_xing_evt;
  logic                                   xing_port_evt_ready;
  logic                                   xing_port_evt_valid;
  port_evt_t                              xing_port_evt;
  logic                                   port_xing_evt_ready;
  tod_t                                   xing_port_time;
  ctime_t                                 xing_port_ctime;
  logic                                   xing_port_core_up;
  port_cfg_t                              xing_port_cfg;

  initial begin
    clk = 1'b0;
    forever #3.2 clk = ~clk;
  end

  ptl_host dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .keep_rst_n         (keep_rst_n),
      .s_axis_tdata       (s_axis_tdata),
      .s_axis_tkeep       (s_axis_tkeep),
      .s_axis_tlast       (s_axis_tlast),
      .s_axis_tuser       (s_axis_tuser),
      .s_axis_tvalid      (s_axis_tvalid),
      .s_axis_tready      (s_axis_tready),
      .m_axis_tdata       (m_axis_tdata),
      .m_axis_tkeep       (m_axis_tkeep),
      .m_axis_tlast       (m_axis_tlast),
      .m_axis_tuser       (m_axis_tuser),
      .m_axis_tvalid      (m_axis_tvalid),
      .m_axis_tready      (m_axis_tready),
      .port_xing_in_valid (port_xing_in_valid),
      .port_xing_in_word  (port_xing_in_word),
      .xing_port_in_ready (xing_port_in_ready),
      .port_core_taken    (port_core_taken),
      .xing_port_eg_valid (xing_port_eg_valid),
      .xing_port_eg_word  (xing_port_eg_word),
      .port_xing_eg_ready (port_xing_eg_ready),
      .port_xing_evt_valid(port_xing_evt_valid),
      .port_xing_evt      (port_xing_evt),
      .xing_port_evt_ready(xing_port_evt_ready),
      .xing_port_evt_valid(xing_port_evt_valid),
      .xing_port_evt      (xing_port_evt),
      .port_xing_evt_ready(port_xing_evt_ready),
      .xing_port_time     (xing_port_time),
      .xing_port_ctime    (xing_port_ctime),
      .xing_port_core_up  (xing_port_core_up),
      .xing_port_cfg      (xing_port_cfg)
  );

  function automatic ctime_t ctime_of(input longint unsigned ps);
    longint unsigned ns;
    ns = ps / PS_PER_NS;
    return {2'((ns / 1_000_000_000) % 4), 30'(ns % 1_000_000_000)};
  endfunction

  function automatic tod_t tod_of(input longint unsigned ps);
    tod_t value;
    value.sec = 48'(ps / PS_PER_SEC);
    value.ns  = 30'((ps / PS_PER_NS) % 1_000_000_000);
    return value;
  endfunction

  // Host to hub: frames waiting at the AXI master, then expected at the crossing
  frame_c    s_frames             [$];
  frame_c    in_expected          [$];
  frame_c    in_received          [$];
  frame_c    in_current;
  bit        in_in_frame;
  int        s_beat;
  int        s_valid_percent;
  int        in_ready_percent;
  longint    s_last_accept_cycle;
  longint    s_first_accept_cycle;

  port_evt_t events               [$];
  longint    copy_frames;
  longint    copy_bytes;
  longint    copy_cut;
  longint    copies_before_reset;
  longint    frame_cut;
  bit        ts_enable = 1'b1;

  // First beats taken, and the toggles the core would see for them
  longint    first_taken = 0;
  longint    taken_toggles = 0;

  // Hub to host: words at the egress crossing, then expected at the AXI slave
  xword_t    eg_queue             [$];
  frame_c    m_expected           [$];
  frame_c    m_received           [$];
  frame_c    m_current;
  bit        m_in_frame;
  int        eg_valid_percent;
  int        m_ready_percent;
  longint    m_first_cycle;
  longint    m_last_cycle;

  function automatic void host_send(input int length, input bit bad_keep);
    frame_c frame;
    frame = new();
    repeat (length) frame.data.push_back(8'($urandom));
    frame.tuser_in.directed    = 1'($urandom);
    frame.tuser_in.dest_mask   = NUM_NET_PORTS'($urandom);
    frame.tuser_in.class_valid = 1'($urandom);
    frame.tuser_in.tclass      = 3'($urandom);
    frame.tuser_in.ts_req      = 1'($urandom);
    frame.tuser_in.ts_tag      = 8'($urandom);
    frame.bad_keep             = bad_keep;
    if (bad_keep) frame.err = WERR_FRAMING;
    else if (length > MAX_FRAME_BYTES) frame.err = WERR_LENGTH;
    else frame.err = WERR_NONE;
    s_frames.push_back(frame);
    in_expected.push_back(frame);
  endfunction

  function automatic void hub_send(input int length, input bit poison, input longint offset_ns);
    frame_c frame;
    xword_t word;
    longint unsigned stamp_ps;
    frame = new();
    repeat (length) frame.data.push_back(8'($urandom));
    stamp_ps                = longint'(now_ps) + offset_ns * longint'(PS_PER_NS);
    frame.tuser_out         = '0;
    frame.tuser_out.in_port = 4'($urandom_range(0, NUM_NET_PORTS - 1));
    frame.tuser_out.tclass  = 3'($urandom);
    frame.tuser_out.ts      = tod_of(stamp_ps);
    frame.bad               = poison;
    frame.ts_req            = ts_enable && 1'($urandom);
    frame.ts_tag            = 8'($urandom);
    word                    = '0;
    word.sof                = 1'b1;
    word.data[31:0]         = ctime_of(stamp_ps);
    word.data[34:32]        = frame.tuser_out.tclass;
    word.data[38:35]        = frame.tuser_out.in_port;
    word.data[46:39]        = frame.ts_tag;
    word.data[47]           = frame.ts_req;
    eg_queue.push_back(word);
    for (int base = 0; base < length; base += 8) begin
      word = '0;
      for (int lane = 0; lane < 8; lane++) begin
        if (base + lane < length) word.data[8*lane+:8] = frame.data[base+lane];
      end
      if (base + 8 >= length) begin
        word.eof   = 1'b1;
        word.bytes = 3'(length - base);
        word.err   = poison ? WERR_CRC : WERR_NONE;
      end
      eg_queue.push_back(word);
    end
    m_expected.push_back(frame);
  endfunction

  // AXI master driving the host side
  task automatic drive_s_axis();
    frame_c frame;
    int     count;
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tkeep  = '0;
    s_axis_tlast  = 1'b0;
    s_axis_tuser  = '0;
    if (s_frames.size() == 0) return;
    if (s_beat == 0 && $urandom_range(1, 100) > s_valid_percent) return;
    frame = s_frames[0];
    count = frame.data.size() - 8 * s_beat;
    s_axis_tvalid = 1'b1;
    s_axis_tlast = (count <= 8);
    s_axis_tuser = frame.tuser_in;
    s_axis_tkeep = (count >= 8) ? 8'hFF : 8'((1 << count) - 1);
    for (int lane = 0; lane < 8; lane++) begin
      if (lane < count) s_axis_tdata[8*lane+:8] = frame.data[8*s_beat+lane];
    end
    if (frame.bad_keep && s_beat == 1) s_axis_tkeep = 8'hF0;
  endtask

  task automatic sink_ingress();
    if (port_xing_in_valid !== 1'b1 || xing_port_in_ready !== 1'b1) return;
    if (port_xing_in_word.sof) begin
      if (in_in_frame) `TB_ERROR(("ingress: metadata word inside a frame"));
      in_current      = new();
      in_current.meta = in_meta_t'(port_xing_in_word.data);
      in_in_frame     = 1'b1;
    end else begin
      if (!in_in_frame) begin
        `TB_ERROR(("ingress: data word outside a frame"));
        return;
      end
      for (int lane = 0; lane < 8; lane++) begin
        if (!port_xing_in_word.eof || port_xing_in_word.bytes == 0 || lane < port_xing_in_word.bytes) begin
          in_current.data.push_back(port_xing_in_word.data[8*lane+:8]);
        end
      end
      if (port_xing_in_word.eof) begin
        in_current.err = port_xing_in_word.err;
        in_received.push_back(in_current);
        in_in_frame = 1'b0;
      end
    end
  endtask

  task automatic sink_m_axis();
    if (m_axis_tvalid !== 1'b1 || m_axis_tready !== 1'b1) return;
    if (!m_in_frame) begin
      m_current           = new();
      m_current.tuser_out = host_tuser_out_t'(m_axis_tuser);
      // The copy the port reads in the clock after the transfer edge
      m_current.ts        = ctime_of(now_ps + PERIOD_PS);
      m_in_frame          = 1'b1;
      if (m_first_cycle < 0) m_first_cycle = longint'(cycle);
    end else if (m_axis_tuser[HOST_TUSER_OUT_W-4:0] != '0) begin
      `TB_ERROR(("m_axis: tuser set on a later beat"));
    end
    m_last_cycle = longint'(cycle);
    for (int lane = 0; lane < 8; lane++) begin
      if (m_axis_tkeep[lane]) m_current.data.push_back(m_axis_tdata[8*lane+:8]);
    end
    if (m_axis_tlast) begin
      m_current.bad = m_axis_tuser[HOST_TUSER_OUT_W-3];
      m_received.push_back(m_current);
      m_in_frame = 1'b0;
    end
  endtask

  // Everything the testbench drives changes on the falling edge
  always @(negedge clk) begin
    cycle = cycle + 1;
    now_ps = now_ps + PERIOD_PS;
    xing_port_time = tod_of(now_ps);
    xing_port_ctime = ctime_of(now_ps);

    xing_port_in_ready = xing_port_core_up && ($urandom_range(1, 100) <= in_ready_percent);
    sink_ingress();
    m_axis_tready = ($urandom_range(1, 100) <= m_ready_percent);
    sink_m_axis();
    xing_port_evt_ready = ($urandom_range(0, 3) != 0);
    if (port_xing_evt_valid === 1'b1 && xing_port_evt_ready) begin
      if (port_xing_evt.kind == EVT_STAT) count_copy(port_xing_evt);
      else events.push_back(port_xing_evt);
    end

    xing_port_eg_valid = 1'b0;
    xing_port_eg_word  = '0;
    if (eg_queue.size() != 0 && $urandom_range(1, 100) <= eg_valid_percent) begin
      xing_port_eg_valid = 1'b1;
      xing_port_eg_word  = eg_queue[0];
    end
    drive_s_axis();
    #1;
    if (xing_port_eg_valid && port_xing_eg_ready === 1'b1 && eg_queue.size() != 0) begin
      void'(eg_queue.pop_front());
    end
    if (s_axis_tvalid && s_axis_tready === 1'b1 && s_frames.size() != 0) begin
      if (s_first_accept_cycle < 0) s_first_accept_cycle = longint'(cycle);
      if (s_beat == 0) begin
        s_frames[0].ts = ctime_of(now_ps + PERIOD_PS);
        first_taken++;
      end
      s_last_accept_cycle = longint'(cycle);
      if (s_axis_tlast) begin
        void'(s_frames.pop_front());
        s_beat = 0;
      end else begin
        s_beat++;
      end
    end
  end

  always @(port_core_taken) begin
    if (keep_rst_n === 1'b1) taken_toggles++;
  end

  // Port-side view of the core coming up two clocks after a reset
  int up_delay = 0;

  always @(negedge clk) begin
    if (!rst_n) up_delay = 2;
    else if (up_delay > 0) begin
      up_delay--;
      if (up_delay == 0) xing_port_core_up = 1'b1;
    end
  end

  // tready stays low through reset and until the core is up
  always @(posedge clk) begin
    if ((!rst_n || !xing_port_core_up) && s_axis_tready === 1'b1) begin
      `TB_ERROR(("s_axis_tready high while the port is not up"));
    end
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    while ((s_frames.size() != 0 || eg_queue.size() != 0 || m_in_frame) && guard < 100000) begin
      @(negedge clk);
      guard++;
    end
    wait_cycles(30);
  endtask

  task automatic check_in(input string phase);
    frame_c expected;
    frame_c received;
    int index;
    index = 0;
    while (in_expected.size() != 0) begin
      expected = in_expected.pop_front();
      if (in_received.size() == 0) begin
        `TB_ERROR(("%s: ingress frame %0d missing", phase, index));
        break;
      end
      received = in_received.pop_front();
      if (received.err != expected.err) begin
        `TB_ERROR(
            ("%s: ingress frame %0d error %s, expected %s", phase, index, received.err.name(),
                   expected.err.name()));
      end else if (expected.err == WERR_NONE) begin
        if (!same_bytes(received.data, expected.data)) begin
          `TB_ERROR(
              ("%s: ingress frame %0d data mismatch (%0d bytes, expected %0d)", phase, index,
                     received.data.size(), expected.data.size()));
        end
        if (received.meta.directed != expected.tuser_in.directed ||
            received.meta.dest_mask != expected.tuser_in.dest_mask ||
            received.meta.class_valid != expected.tuser_in.class_valid ||
            received.meta.tclass != expected.tuser_in.tclass ||
            received.meta.rtag_valid ||
            received.meta.seq_or_tag != {expected.tuser_in.ts_req, 7'd0, expected.tuser_in.ts_tag} ||
            received.meta.ts != expected.ts) begin
          `TB_ERROR(
              ("%s: ingress frame %0d metadata %h does not match tuser %h", phase, index,
                     received.meta, expected.tuser_in));
        end
      end
      index++;
    end
    if (in_received.size() != 0) begin
      `TB_ERROR(("%s: %0d ingress frames more than expected", phase, in_received.size()));
      in_received.delete();
    end
  endtask

  // A copy handed before the last core reset is counted with the code's top
  // bit set, and the core keeps it out of the copies it holds for the port
  function automatic void count_copy(input port_evt_t evt);
    if (evt.code[7]) begin
      copies_before_reset += longint'(evt.value);
      evt.code[7] = 1'b0;
      if (evt.code == 8'(STATS_TX_BYTES) || evt.code == 8'(STATS_DROP_BASE + DROP_TRUNCATED))
        `TB_ERROR(("host port marked a count of %0d in counter %0d", evt.value, evt.code));
    end
    if (evt.code == 8'(STATS_TX_FRAMES)) copy_frames += longint'(evt.value);
    else if (evt.code == 8'(STATS_TX_BYTES)) copy_bytes += longint'(evt.value);
    else if (evt.code == 8'(STATS_DROP_BASE + DROP_PORT_DOWN)) copy_cut += longint'(evt.value);
    else if (evt.code == 8'(STATS_DROP_BASE + DROP_TRUNCATED)) frame_cut += longint'(evt.value);
    else `TB_ERROR(("host port counted %0d in counter %0d", evt.value, evt.code));
  endfunction

  task automatic check_m(input string phase);
    frame_c expected;
    frame_c received;
    int index;
    longint good_frames;
    longint good_bytes;
    index = 0;

    // Every good copy counted once, with its bytes, and no flagged one
    wait_cycles(40);
    good_frames = 0;
    good_bytes  = 0;
    foreach (m_expected[i]) begin
      if (!m_expected[i].bad) begin
        good_frames++;
        good_bytes += m_expected[i].data.size();
      end
    end
    if (copy_frames != good_frames || copy_bytes != good_bytes) begin
      `TB_ERROR(("%s: %0d frames and %0d bytes counted as sent, expected %0d and %0d", phase,
                 copy_frames, copy_bytes, good_frames, good_bytes));
    end
    copy_frames = 0;
    copy_bytes  = 0;
    if (copy_cut != 0 || frame_cut != 0) begin
      `TB_ERROR(("%s: %0d copies and %0d frames counted as cut by the core", phase, copy_cut,
                 frame_cut));
    end
    while (m_expected.size() != 0) begin
      expected = m_expected.pop_front();
      if (m_received.size() == 0) begin
        `TB_ERROR(("%s: host frame %0d missing", phase, index));
        break;
      end
      received = m_received.pop_front();
      if (!same_bytes(received.data, expected.data)) begin
        `TB_ERROR(
            ("%s: host frame %0d data mismatch (%0d bytes, expected %0d)", phase, index,
                   received.data.size(), expected.data.size()));
      end
      if (received.bad != expected.bad) begin
        `TB_ERROR(
            ("%s: host frame %0d bad flag %0b, expected %0b", phase, index, received.bad, expected.bad));
      end
      if (expected.ts_req) begin
        if (events.size() == 0) begin
          `TB_ERROR(("%s: host frame %0d has no timestamp event", phase, index));
        end else begin
          port_evt_t stamp;
          stamp = events.pop_front();
          if (stamp.kind != EVT_TX_TSTAMP || stamp.code != expected.ts_tag ||
              stamp.value != received.ts || stamp.tclass != expected.tuser_out.tclass) begin
            `TB_ERROR(
                ("%s: host frame %0d timestamp event %p, expected tag %h at %h", phase, index,
                       stamp, expected.ts_tag, received.ts));
          end
        end
      end
      received.tuser_out.rsvd = '0;
      if (received.tuser_out != expected.tuser_out) begin
        `TB_ERROR(
            ("%s: host frame %0d tuser %h, expected %h", phase, index, received.tuser_out,
                   expected.tuser_out));
      end
      index++;
    end
    if (m_received.size() != 0) begin
      `TB_ERROR(("%s: %0d host frames more than expected", phase, m_received.size()));
      m_received.delete();
    end
    if (events.size() != 0) begin
      `TB_ERROR(("%s: %0d events more than expected", phase, events.size()));
      events.delete();
    end
  endtask

  task automatic host_reset();
    @(negedge clk);
    #1;
    host_reset_now();
  endtask

  task automatic host_reset_now();
    rst_n = 1'b0;
    xing_port_core_up = 1'b0;
    wait_cycles(4);
    s_frames.delete();
    s_beat = 0;
    eg_queue.delete();
    in_expected.delete();
    in_received.delete();
    in_in_frame = 1'b0;
    m_expected.delete();
    m_received.delete();
    m_in_frame = 1'b0;
    events.delete();
    copy_frames = 0;
    copy_bytes = 0;
    copy_cut = 0;
    frame_cut = 0;
    copies_before_reset = 0;
    rst_n = 1'b1;
  endtask

  initial begin : main
    longint offset;

    now_ps               = 64'd10 * PS_PER_SEC + 64'd300_000_000 * PS_PER_NS;
    cycle                = 0;
    rst_n                = 1'b0;
    keep_rst_n           = 1'b0;
    xing_port_core_up    = 1'b0;
    xing_port_evt_ready  = 1'b1;
    xing_port_evt_valid  = 1'b0;
    xing_port_evt        = '0;
    copy_cut             = 0;
    frame_cut            = 0;
    xing_port_cfg        = '0;
    s_beat               = 0;
    s_valid_percent      = 100;
    in_ready_percent     = 100;
    eg_valid_percent     = 100;
    m_ready_percent      = 100;
    in_in_frame          = 1'b0;
    m_in_frame           = 1'b0;
    m_first_cycle        = -1;
    s_first_accept_cycle = -1;
    // A frame is already offered while the port is in reset
    host_send(64, 1'b0);
    wait_cycles(2);
    keep_rst_n = 1'b1;
    wait_cycles(3);
    rst_n = 1'b1;
    wait_idle();
    check_in("first frame after reset");

    // Random traffic both ways under backpressure
    $display("%0t phase: %s", $time, "random traffic with backpressure");
    s_valid_percent  = 70;
    in_ready_percent = 60;
    eg_valid_percent = 70;
    m_ready_percent  = 60;
    for (int i = 0; i < 150; i++) begin
      host_send($urandom_range(1, 1518), 1'b0);
      offset = ($urandom_range(0, 3) == 0) ? longint'($urandom_range(0, 900)) :
          -longint'($urandom_range(0, 900_000_000));
      hub_send($urandom_range(1, 1518), $urandom_range(0, 7) == 0, offset);
    end
    wait_idle();
    check_in("random traffic");
    check_m("random traffic");

    // Length and keep errors, each followed by a good frame
    $display("%0t phase: %s", $time, "length and keep errors");
    host_send(1519, 1'b0);
    host_send(100, 1'b0);
    host_send(3000, 1'b0);
    host_send(60, 1'b0);
    host_send(100, 1'b1);
    host_send(1518, 1'b0);
    wait_idle();
    check_in("errors");

    // Full rate both ways with 64-byte frames
    $display("%0t phase: %s", $time, "back-to-back 64-byte frames");
    s_valid_percent      = 100;
    in_ready_percent     = 100;
    eg_valid_percent     = 100;
    m_ready_percent      = 100;
    s_first_accept_cycle = -1;
    m_first_cycle        = -1;
    for (int i = 0; i < 100; i++) begin
      host_send(64, 1'b0);
      hub_send(64, 1'b0, -1000);
    end
    wait_idle();
    $display("host to hub: %0d clocks for 100 frames, hub to host: %0d clocks",
             s_last_accept_cycle - s_first_accept_cycle + 1, m_last_cycle - m_first_cycle + 1);
    if (s_last_accept_cycle - s_first_accept_cycle + 1 > 9 * 100) begin
      `TB_ERROR(("host to hub slower than 9 clocks per 64-byte frame"));
    end
    if (m_last_cycle - m_first_cycle + 1 > 9 * 100) begin
      `TB_ERROR(("hub to host slower than 9 clocks per 64-byte frame"));
    end
    check_in("full rate");
    check_m("full rate");

    // Core down in mid-frame both ways
    $display("%0t phase: %s", $time, "core down mid-frame");
    m_ready_percent = 50;
    host_send(1000, 1'b0);
    ts_enable = 1'b0;
    hub_send(1000, 1'b0, -5);
    ts_enable = 1'b1;
    wait_cycles(40);
    #2;
    xing_port_core_up = 1'b0;
    eg_queue.delete();
    in_in_frame = 1'b0;
    void'(in_expected.pop_back());
    m_expected[0].bad = 1'b1;
    m_expected[0].data.delete();
    wait_cycles(20);
    xing_port_core_up = 1'b1;
    host_send(200, 1'b0);
    hub_send(200, 1'b0, -5);
    wait_idle();
    check_in("core down");
    // Each direction counts its cut frame once the core is back
    if (copy_cut != 1 || frame_cut != 1) begin
      `TB_ERROR(("core down: %0d port-down copies and %0d truncated frames, expected 1 and 1",
                 copy_cut, frame_cut));
    end
    if (copies_before_reset != 1)
      `TB_ERROR(("core down: %0d copies counted as handed before the reset, expected 1",
                 copies_before_reset));
    copies_before_reset = 0;
    copy_cut  = 0;
    frame_cut = 0;
    // The closed host frame holds its first beats and one flagged beat
    if (m_received.size() != 0) begin
      frame_c closed;
      closed = m_received[0];
      if (!closed.bad || closed.data.size() == 0 || closed.data.size() >= 1000) begin
        `TB_ERROR(
            ("core down: host frame not closed with a bad beat (%0d bytes, bad %0b)",
                   closed.data.size(), closed.bad));
      end
      void'(m_received.pop_front());
      void'(m_expected.pop_front());
    end else begin
      `TB_ERROR(("core down: no closed host frame"));
    end
    check_m("core down");

    // Core down and up again while the host holds tready low mid-copy
    $display("%0t phase: %s", $time, "core down with m_axis held");
    m_ready_percent = 100;
    ts_enable = 1'b0;
    hub_send(1000, 1'b0, -5);
    ts_enable = 1'b1;
    while (!m_in_frame) wait_cycles(1);
    wait_cycles(3);
    m_ready_percent = 0;
    wait_cycles(4);
    #2;
    xing_port_core_up = 1'b0;
    eg_queue.delete();
    m_expected[0].bad = 1'b1;
    m_expected[0].data.delete();
    wait_cycles(20);
    xing_port_core_up = 1'b1;
    hub_send(200, 1'b0, -5);
    wait_cycles(40);
    m_ready_percent = 50;
    wait_idle();
    if (copy_cut != 1 || frame_cut != 0) begin
      `TB_ERROR(("core held: %0d port-down copies and %0d truncated frames, expected 1 and 0",
                 copy_cut, frame_cut));
    end
    if (copies_before_reset != 1)
      `TB_ERROR(("core held: %0d copies counted as handed before the reset, expected 1",
                 copies_before_reset));
    copies_before_reset = 0;
    copy_cut = 0;
    if (m_received.size() != 0) begin
      frame_c closed;
      closed = m_received[0];
      if (!closed.bad || closed.data.size() == 0 || closed.data.size() >= 1000) begin
        `TB_ERROR(
            ("core held: host frame not closed with a bad beat (%0d bytes, bad %0b)",
                   closed.data.size(), closed.bad));
      end
      void'(m_received.pop_front());
      void'(m_expected.pop_front());
    end else begin
      `TB_ERROR(("core held: no closed host frame"));
    end
    check_m("core held");

    // The last beat of a whole copy held across a core reset. That copy is
    // sent after the reset but was handed before it, and the next copy is not.
    $display("%0t phase: %s", $time, "core down with a last beat held");
    m_ready_percent = 0;
    ts_enable = 1'b0;
    hub_send(8, 1'b0, -5);
    wait_cycles(20);
    if (m_axis_tvalid !== 1'b1 || m_axis_tlast !== 1'b1)
      `TB_ERROR(("last beat held: tvalid %b tlast %b, expected the last beat", m_axis_tvalid,
                 m_axis_tlast));
    #2;
    xing_port_core_up = 1'b0;
    wait_cycles(20);
    xing_port_core_up = 1'b1;
    hub_send(200, 1'b0, -5);
    ts_enable = 1'b1;
    wait_cycles(40);
    m_ready_percent = 50;
    wait_idle();
    if (copies_before_reset != 1 || copy_cut != 0)
      `TB_ERROR(("last beat held: %0d copies counted as handed before the reset and %0d cut",
                 copies_before_reset, copy_cut));
    copies_before_reset = 0;
    check_m("last beat held");

    // Reset in mid-frame, traffic offered in the first clock after it
    $display("%0t phase: %s", $time, "reset mid-frame");
    host_send(1500, 1'b0);
    hub_send(1500, 1'b0, -5);
    wait_cycles(50);
    host_reset();
    host_send(300, 1'b0);
    hub_send(300, 1'b1, -5);
    wait_idle();
    check_in("reset");
    check_m("reset");

    // Reset after each number of beats of a frame, and between frames. The
    // toggle for the core keeps every first beat taken.
    $display("%0t phase: %s", $time, "reset after 0 to 6 beats");
    for (int beats = 0; beats <= 6; beats++) begin
      host_send(200, 1'b0);
      if (beats == 0) begin
        wait_idle();
      end else begin
        do begin
          @(negedge clk);
          #2;
        end while (s_beat != beats);
      end
      host_reset_now();
      wait_cycles(10);
      host_send(100, 1'b0);
      wait_idle();
      check_in($sformatf("reset after %0d beats", beats));
      if (taken_toggles != first_taken) begin
        `TB_ERROR(("reset after %0d beats: %0d toggles for %0d first beats taken", beats,
                   taken_toggles, first_taken));
      end
    end
    $display("first beats taken: %0d, toggles: %0d", first_taken, taken_toggles);
    if (taken_toggles != first_taken) begin
      `TB_ERROR(("%0d toggles for %0d first beats taken", taken_toggles, first_taken));
    end

    if (error_count == 0) $display("PASS tb_host");
    $finish;
  end

endmodule
