// Copy accounting across resets, faults and poison, included into tb_hub

// Counters and model counts at the last mark
longint unsigned ledger_sent       [NUM_PORTS];
longint unsigned ledger_replaced   [NUM_PORTS];
longint unsigned ledger_drops      [NUM_PORTS][NUM_DROP_REASONS];
int unsigned     ledger_copies     [NUM_PORTS];
int unsigned     ledger_model_drops[NUM_PORTS][NUM_DROP_REASONS];
int unsigned     ledger_first_id = 0;
longint          ledger_received   [NUM_PORTS];

function automatic bit ledger_egress_reason(input int r);
  return drop_reason_e'(r) inside {DROP_LATE, DROP_NO_SPACE, DROP_NO_DESC, DROP_FANOUT,
                                   DROP_PORT_DOWN, DROP_POISON};
endfunction

task automatic ledger_read_port(input int port, output longint unsigned sent,
                              output longint unsigned replaced,
                              output longint unsigned drops[NUM_DROP_REASONS]);
  stat_read(stat_index(port, STAT_TX_FRAMES), sent);
  stat_read(stat_index(port, STATS_REPLACED_COPIES), replaced);
  drops[0] = 0;
  for (int r = 1; r < NUM_DROP_REASONS; r++) stat_read(stat_index(port, STAT_DROP_BASE + r), drops[r]);
endtask

task automatic ledger_mark();
  for (int p = 0; p < NUM_PORTS; p++) begin
    ledger_read_port(p, ledger_sent[p], ledger_replaced[p], ledger_drops[p]);
    ledger_copies[p] = model.copies_to[p];
    ledger_received[p] = board.sent_frames[p];
    for (int r = 0; r < NUM_DROP_REASONS; r++) ledger_model_drops[p][r] = model.drops[p][r];
  end
  ledger_first_id = next_id;
endtask

// Statistics and the model both start from zero at a core reset
function automatic void ledger_zero();
  for (int p = 0; p < NUM_PORTS; p++) begin
    ledger_sent[p] = 0;
    ledger_replaced[p] = 0;
    for (int r = 0; r < NUM_DROP_REASONS; r++) begin
      ledger_drops[p][r] = 0;
      ledger_model_drops[p][r] = model.drops[p][r];
    end
    ledger_copies[p] = model.copies_to[p];
    ledger_received[p] = board.sent_frames[p];
  end
  ledger_first_id = next_id;
endfunction

// Copies handed to a port since the mark that its far end did not receive
// whole, to find the one a count is missing for
function automatic void ledger_show_missing(input string what, input int port);
  foreach (board.by_key[key]) begin
    copy_c copy;
    copy = board.by_key[key];
    if (copy.out_port != port || copy.id < ledger_first_id) continue;
    $display("%s: port %0d did not receive frame %0d from port %0d whole, class %0d, %0d bytes, %s, taken in at %0.1f ns%s",
             what, port, copy.id, copy.in_port, copy.tclass, copy.stored_bytes,
             copy.express ? "express" : "preemptable", copy.t_in,
             port < NUM_LINKS && corner_link_aborted(port, copy.id) ? ", ended by an abort" : "");
  end
endfunction

// Every port must have counted, since the mark, exactly the copies the
// model handed it, plus any copies in flight that a core reset left to the
// port to count. A frame dropped at ingress where the model did not expect
// it would hide copies, so that fails the check as well. The counts read
// become the next mark.
task automatic ledger_balance(input string what, input int unsigned extra[NUM_PORTS]);
  for (int p = 0; p < NUM_PORTS; p++) begin
    longint unsigned sent;
    longint unsigned replaced;
    longint unsigned drops[NUM_DROP_REASONS];
    longint          counted;
    longint          handed;
    string           line;
    ledger_read_port(p, sent, replaced, drops);
    counted = longint'(sent - ledger_sent[p]) + longint'(replaced - ledger_replaced[p]);
    line = $sformatf("sent %0d", sent - ledger_sent[p]);
    if (replaced != ledger_replaced[p]) line = {line, $sformatf(", replaced %0d", replaced - ledger_replaced[p])};
    for (int r = 1; r < NUM_DROP_REASONS; r++) begin
      drop_reason_e reason;
      longint       delta;
      longint       model_delta;
      reason = drop_reason_e'(r);
      delta  = longint'(drops[r] - ledger_drops[p][r]);
      model_delta = longint'(model.drops[p][r] - ledger_model_drops[p][r]);
      if (ledger_egress_reason(r)) begin
        counted += delta;
        if (delta != 0) line = {line, $sformatf(", %s %0d", reason.name(), delta)};
      end else begin
        if (delta != 0) line = {line, $sformatf(", ingress %s %0d", reason.name(), delta)};
        if (delta != model_delta)
          tb_error($sformatf("%s: port %0d dropped %0d frames as %s at ingress, the model %0d, so its copies cannot be told",
                             what, p, delta, reason.name(), model_delta));
      end
      ledger_drops[p][r] = drops[r];
      ledger_model_drops[p][r] = model.drops[p][r];
    end
    handed = longint'(model.copies_to[p] - ledger_copies[p]) + longint'(extra[p]);
    $display("%s: port %0d handed %0d copies, counted %0d (%s), %0d received whole", what, p, handed,
             counted, line, board.sent_frames[p] - ledger_received[p]);
    if (counted != handed) begin
      tb_error($sformatf("%s: port %0d counted %0d copies as sent, dropped or replaced, %0d were handed to it",
                         what, p, counted, handed));
      ledger_show_missing(what, p);
    end
    ledger_sent[p] = sent;
    ledger_replaced[p] = replaced;
    ledger_copies[p] = model.copies_to[p];
    ledger_received[p] = board.sent_frames[p];
  end
  ledger_first_id = next_id;
endtask

function automatic void ledger_no_extra(output int unsigned extra[NUM_PORTS]);
  foreach (extra[p]) extra[p] = 0;
endfunction

// A frame whose copies may end poisoned or lost. The model counts its
// copies, but the scoreboard waits for none of them.
task automatic ledger_send_unwatched(input tb_frame frame);
  copy_c copies[$];
  void'(model.predict(frame, copies));
  tx_queue[frame.in_port].push_back(frame);
endtask

// Copies one port has counted in all, as sent, replaced or an egress drop
task automatic ledger_port_total(input int port, output longint total, output string line);
  longint unsigned sent;
  longint unsigned replaced;
  longint unsigned drops[NUM_DROP_REASONS];
  ledger_read_port(port, sent, replaced, drops);
  total = longint'(sent + replaced);
  line = $sformatf("sent %0d, replaced %0d", sent, replaced);
  for (int r = 1; r < NUM_DROP_REASONS; r++) begin
    drop_reason_e reason;
    if (!ledger_egress_reason(r)) continue;
    reason = drop_reason_e'(r);
    total += longint'(drops[r]);
    if (drops[r] != 0) line = {line, $sformatf(", %s %0d", reason.name(), drops[r])};
  end
endtask

// A single copy under test, counted exactly once since the total before it
task automatic ledger_expect_one(input int port, input longint earlier, input string what);
  longint          total;
  string           line;
  longint unsigned uncorrectable;
  ledger_port_total(port, total, line);
  stat_read(STAT_CELL_UNCORRECTABLE, uncorrectable);
  $display("%s: port %0d counted %0d for one copy, totals now %s, %0d uncorrectable cell words in all",
           what, port, total - earlier, line, uncorrectable);
  if (total - earlier != 1)
    tb_error($sformatf("%s: port %0d counted one copy %0d times", what, port, total - earlier));
endtask

task automatic ledger_wait_uplink_start(input int uplink, input string what);
  bit      started;
  realtime began;
  started = 0;
  began = $realtime;
  while (!started && $realtime - began < 50_000) begin
    @(negedge xgmii_clk[uplink]);
    started = xgmii_start(xgmii_txd[uplink], xgmii_txc[uplink]);
  end
  if (!started) tb_error($sformatf("%s: no copy started on uplink %0d", what, uplink));
endtask

// Best-effort frames of classes 0 to 5 from one port to another
bit ledger_stream_stop = 0;

task automatic ledger_stream(input int from, input int to, input int unsigned min_length,
                             input int unsigned max_length, input int unsigned pause_per_byte);
  while (!ledger_stream_stop) begin
    tb_frame     frame;
    int unsigned length;
    length = rand_range(min_length, max_length);
    frame = make_frame(from, station_mac(to, rand_range(0, 3)), length, 3'(rand_range(0, 5)));
    if (from == HOST_PORT) begin
      frame.directed  = 1;
      frame.dest_mask = 1 << to;
    end
    void'(send(frame));
    while (tx_queue[from].size() > 2 && !ledger_stream_stop) #100;
    #(pause_per_byte * length);
  end
endtask

// Poisoned uplink copies discarded at a fault
// Class 7 of uplink 9 opens for 1 us every 10 us. A lone frame waits for
// each opening, every cell is damaged while it waits, and the far end sends
// fault ordered sets shortly before the opening, so the poisoned copy waits
// in the MAC when the port goes down. Each copy must be counted once. Then
// uplink 9 carries best-effort traffic and its domain is reset mid-frame,
// and every copy of that phase must be counted once too.
task automatic test_ledger_uplink_poison_fault();
  localparam int OUT = UPLINK_PORT_BASE + 1;
  localparam int unsigned CYCLE_NS = 10_000;
  localparam int unsigned WINDOW_NS = 1_000;
  int unsigned none[NUM_PORTS];
  int          sources[3];

  drop_counts_exact = 0;
  check_tx_stats = 0;
  allowed_errors = 32'(1 << ERR_PORT_DOWN) | 32'(1 << ERR_CELL_ECC);
  required_errors = 32'(1 << ERR_PORT_DOWN) | 32'(1 << ERR_CELL_ECC);
  ledger_no_extra(none);
  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'hC0, 8'h00);
  learn_stations();
  ptp_calibrate();
  sched_gate_pair(OUT, 8'h7F, CYCLE_NS - WINDOW_NS, WINDOW_NS, 0);
  #20_000;

  ledger_mark();
  for (int n = 0; n < 6; n++) begin
    tb_frame frame;
    real     cycle_start;
    int      lead;
    bit      remote;
    string   what;
    longint  earlier;
    string   line;
    ledger_port_total(OUT, earlier, line);
    cycle_start = CYCLE_NS * ($floor(ptp_at($realtime) / CYCLE_NS) + 1);
    #(cycle_start + 200.0 - ptp_at($realtime));
    frame = make_frame(UPLINK_PORT_BASE, station_mac(OUT, n % 4), rand_range(60, 300), 3'd7);
    ledger_send_unwatched(frame);
    #3000;
    corner_damage_cells(1);
    lead = rand_range(40, 160);
    remote = n % 2;
    what = $sformatf("uplink poison fault %0d", n);
    $display("%s: frame %0d of %0d bytes, %s fault from %0d ns before the opening", what, frame.id,
             frame.data.size(), remote ? "remote" : "local", lead);
    #(cycle_start + CYCLE_NS - WINDOW_NS - lead - ptp_at($realtime));
    uplink_send_fault(1, 400, remote);
    #(2.0 * CYCLE_NS);
    ledger_expect_one(OUT, earlier, what);
  end
  drain();
  #10_000;
  ledger_balance("uplink poison fault, faults", none);

  // Held count of uplink 9 after the poisoned copies
  sources[0] = 0;
  sources[1] = 3;
  sources[2] = UPLINK_PORT_BASE;
  ledger_stream_stop = 0;
  fork
    begin
      foreach (sources[i]) begin
        automatic int from = sources[i];
        fork
          ledger_stream(from, OUT, 200, 1500, 2);
        join_none
      end
      wait fork;
    end
    begin
      #(rand_range(15_000, 25_000));
      wait (domain_uplink_busy[1]);
      #(rand_range(3, 40));
      $display("uplink poison fault: uplink %0d reset at %0.0f ns", OUT, $realtime);
      reset_one(RESET_UPLINK, 1);
      #(rand_range(10_000, 20_000));
      wait (domain_uplink_busy[1]);
      #(rand_range(3, 40));
      $display("uplink poison fault: uplink %0d reset at %0.0f ns", OUT, $realtime);
      reset_one(RESET_UPLINK, 1);
      #10_000;
      ledger_stream_stop = 1;
    end
  join
  drain();
  thresh_wait_empty();
  #20_000;
  ledger_balance("uplink poison fault, resets of uplink 9", none);
  reg_write(gcl_reg(OUT, GCL_CTRL), 0);
endtask

// Core reset with copies cut on uplink 9 and on m_axis
// Each round puts a long copy on uplink 9's wire and holds a copy to the
// host in mid-frame, then resets the core with frames from the host to
// uplink 9 waiting on s_axis, so new copies reach uplink 9 as soon as the
// core is up. The host holds m_axis until copies to it are queued after the
// reset, so the count of its cut copy arrives after them. Then both domains
// are reset with copies in flight. Statistics restart at the core reset, so
// each of the two ports must count its cut copy and every copy handed to it
// afterwards exactly once.
task automatic ledger_core_down();
  for (int p = 0; p < NUM_PORTS; p++) port_disturbed[p] = 1;
  board.make_all_optional();
  core_rst_n  = 0;
  link_pcs_up = '0;
  model.reset();
  model.port_up = active_ports;
endtask

task automatic ledger_core_up();
  #(rand_range(200, 1000));
  core_rst_n = 1;
  wait_init_done();
  configure_links();
  link_pcs_up = active_ports[NUM_LINKS-1:0];
  wait_ports_up();
  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'hC0, 8'h00);
endtask

task automatic ledger_wait_host_source_idle();
  while (tx_queue[HOST_PORT].size() != 0 || u_axis_source.current != null) #100;
  #3000;
endtask

task automatic test_ledger_core_reset_held();
  localparam int OUT = UPLINK_PORT_BASE + 1;
  int unsigned extra[NUM_PORTS];
  int          rounds;

  if (!$value$plusargs("rounds=%d", rounds)) rounds = 3;
  drop_counts_exact = 0;
  check_tx_stats = 0;
  link_expect_resync = 1;
  allowed_errors = 32'(1 << ERR_PORT_DOWN);
  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'hC0, 8'h00);
  learn_stations();

  for (int round = 0; round < rounds; round++) begin
    tb_frame to_host;
    tb_frame to_uplink;
    realtime began;
    string   what;
    what = $sformatf("core reset held %0d", round);
    for (int p = 0; p < NUM_PORTS; p++) port_disturbed[p] = 0;
    fdb_insert(station_mac(HOST_PORT, 0), 12'd1, port_mask_t'(1) << HOST_PORT, 0);

    // Copy to the host held a few beats in
    to_host = make_frame(UPLINK_PORT_BASE, station_mac(HOST_PORT, 0), 1000, 3'd0);
    void'(send(to_host));
    began = $realtime;
    while ((u_axis_sink.in_frame == 0 || u_axis_sink.collected.size() < 40) &&
           $realtime - began < 50_000)
      @(posedge host_clk);
    host_sink_hold = 1'b1;
    if (u_axis_sink.in_frame == 0) tb_error($sformatf("%s: the copy to the host never started", what));

    // Copy on uplink 9's wire
    to_uplink = make_frame(HOST_PORT, station_mac(OUT, 0), 1500, 3'd0);
    to_uplink.directed  = 1;
    to_uplink.dest_mask = 1 << OUT;
    void'(send(to_uplink));
    ledger_wait_uplink_start(1, what);
    #(rand_range(50, 400));
    if (xgmii_txc[1] == 8'hFF) tb_error($sformatf("%s: the copy on uplink 9 ended before the reset", what));

    // Reset, with frames to uplink 9 waiting for s_axis_tready
    $display("%s: core reset at %0.0f ns", what, $realtime);
    ledger_core_down();
    ledger_zero();

    // The host crossing may take a beat in the first clocks of the reset,
    // so the frames are queued once s_axis_tready is low.
    repeat (8) @(posedge host_clk);
    if (s_axis_tready !== 1'b0) tb_error($sformatf("%s: s_axis_tready high in the core reset", what));
    for (int n = 0; n < 12; n++) begin
      tb_frame frame;
      frame = make_frame(HOST_PORT, station_mac(OUT, n % 4), rand_range(60, 400), 3'd0);
      frame.directed  = 1;
      frame.dest_mask = 1 << OUT;
      void'(send(frame));
    end
    ledger_core_up();
    $display("%s: core up at %0.0f ns", what, $realtime);

    // Copies to the host queued behind the held one, then the release
    for (int k = 0; k < 4; k++)
      fdb_insert(station_mac(HOST_PORT, k), 12'd1, port_mask_t'(1) << HOST_PORT, 0);
    for (int p = 0; p < NUM_PORTS; p++) port_disturbed[p] = 0;
    for (int n = 0; n < 4; n++)
      void'(send(make_frame(UPLINK_PORT_BASE, station_mac(HOST_PORT, 0), rand_range(60, 300), 3'd0)));
    #5000;
    host_sink_hold = 1'b0;

    // Domain resets with copies in flight
    ledger_stream_stop = 0;
    fork
      ledger_stream(HOST_PORT, OUT, 200, 1500, 1);
      begin
        #(rand_range(5_000, 10_000));
        wait (domain_uplink_busy[1]);
        #(rand_range(3, 40));
        $display("%s: uplink %0d reset at %0.0f ns", what, OUT, $realtime);
        reset_one(RESET_UPLINK, 1);
        #5000;
        ledger_stream_stop = 1;
      end
    join
    ledger_wait_host_source_idle();
    ledger_stream_stop = 0;
    fork
      ledger_stream(UPLINK_PORT_BASE, HOST_PORT, 200, 1500, 1);
      begin
        #(rand_range(5_000, 10_000));
        wait (domain_host_out_busy);
        #(rand_range(3, 40));
        $display("%s: host reset at %0.0f ns", what, $realtime);
        reset_one(RESET_HOST, 0);
        #5000;
        ledger_stream_stop = 1;
      end
    join
    drain();
    thresh_wait_empty();
    #20_000;

    // The copy cut on each port at the core reset is theirs to count
    ledger_no_extra(extra);
    extra[OUT] = 1;
    extra[HOST_PORT] = 1;
    ledger_balance(what, extra);
    learn_stations();
  end
endtask

// Poisoned express link copies lost with the link
// A lone 1,500-byte express copy to one link has every cell damaged soon
// after it starts, and the link is lost shortly after that, by a PCS loss
// or by a reset of its domain. The copy must be counted once, whether the
// poison or the loss got to it first.
task automatic test_ledger_express_poison_loss();
  int unsigned none[NUM_PORTS];
  int          link;
  int          rounds;

  if (!$value$plusargs("rounds=%d", rounds)) rounds = 8;
  drop_counts_exact = 0;
  check_tx_stats = 0;
  link_expect_resync = 1;
  allowed_errors = 32'(1 << ERR_PORT_DOWN) | 32'(1 << ERR_CELL_ECC);
  ledger_no_extra(none);
  link = rand_range(0, NUM_LINKS - 1);
  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'hC0, 8'h00);
  learn_stations();
  ledger_mark();

  for (int round = 0; round < rounds; round++) begin
    tb_frame     frame;
    int unsigned starts;
    int          delay;
    int          gap;
    bit          domain_reset;
    realtime     began;
    string       what;
    longint      earlier;
    string       line;
    what = $sformatf("express poison loss %0d", round);
    domain_reset = round % 2;
    delay = rand_range(0, 2000);
    gap = rand_range(20, 300);
    ledger_port_total(link, earlier, line);

    frame = make_frame(UPLINK_PORT_BASE, station_mac(link, round % 4), 1500, 3'd7);
    starts = corner_link_starts[link];
    ledger_send_unwatched(frame);
    began = $realtime;
    while (corner_link_starts[link] == starts && $realtime - began < 20_000) #1;
    if (corner_link_starts[link] == starts) tb_error($sformatf("%s: the copy never started", what));
    $display("%s: frame %0d on link %0d, damage %0d ns after its start, %s %0d ns later", what,
             frame.id, link, delay, domain_reset ? "domain reset" : "PCS loss", gap);
    #(delay);
    corner_damage_cells(1);
    #(gap);
    port_disturbed[link] = 1;
    board.make_port_optional(link);
    if (domain_reset) begin
      link_rst_n[link] = 0;
      #(rand_range(1000, 3000));
      link_rst_n[link] = 1;
    end else begin
      link_pcs_up[link] = 0;
      #(rand_range(1000, 3000));
      link_pcs_up[link] = 1;
    end
    wait_ports_up();
    #5000;
    port_disturbed[link] = 0;
    drain();
    #10_000;
    ledger_expect_one(link, earlier, what);
  end

  // A last copy goes through whole
  void'(send(make_frame(UPLINK_PORT_BASE, station_mac(link, 0), 1500, 3'd7)));
  drain();
  thresh_wait_empty();
  #10_000;
  ledger_balance("express poison loss, all rounds", none);
endtask

// Poisoned link copies whose first link frame is replaced
// As in protocol model case 7, the endpoint accepts the first link frame of
// a preemptable packet but its acks are lost, the replay timer expires
// inside that frame, and the frame's replay RAM word is uncorrectable, so
// the link frame is replaced while its packet is still being sent. Every
// cell is damaged at the same time, so the egress reader poisons the rest of
// the packet. The copy must be counted once, as replaced or as poisoned.
task automatic test_ledger_replaced_poison();
  int unsigned none[NUM_PORTS];
  int          link;
  int          rounds;
  link = REPLAY_LINK;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 3;
  drop_counts_exact = 0;
  check_tx_stats = 0;
  allowed_errors = 32'(1 << ERR_REPLAY_ECC) | 32'(1 << ERR_CELL_ECC);
  ledger_no_extra(none);
  model_case_prepare(link);
  link_orphans_after_abort[link] = 1;
  reg_write(REG_REPLAY_CFG, 32'h0008_012C);
  ledger_mark();

  for (int round = 0; round < rounds; round++) begin
    tb_frame     frame;
    int unsigned heads;
    int unsigned zero_aborts;
    realtime     began;
    bit          found;
    link_hdr_t   hdr;
    string       what;
    longint      earlier;
    string       line;
    what = $sformatf("replaced poison %0d", round);
    ledger_port_total(link, earlier, line);
    heads = link_rx_heads[link];
    zero_aborts = link_zero_aborts[link];
    link_drop_ack_pct[link] = 100;
    frame = make_frame(UPLINK_PORT_BASE, station_mac(link, round % 4), round == 0 ? 1500 : rand_range(700, 1500),
                       3'd1);
    ledger_send_unwatched(frame);

    began = $realtime;
    while (link_rx_heads[link] == heads && $realtime - began < 20_000) #1;
    hdr = link_hdr_t'({link_rx_head[link][0], link_rx_head[link][1], link_rx_head[link][2],
                       link_rx_head[link][3]});
    if (link_rx_heads[link] == heads || !hdr.first || hdr.express) begin
      tb_error($sformatf("%s: first link frame of the packet not seen", what));
    end else begin
      replay_damage_payload(link_rx_head[link], found);
      if (!found) tb_error($sformatf("%s: first link frame not found in the replay RAM", what));
      corner_damage_cells(1);
    end
    $display("%s: frame %0d of %0d bytes on link %0d", what, frame.id, frame.data.size(), link);
    while (link_zero_aborts[link] == zero_aborts && $realtime - began < 30_000) #10;
    link_drop_ack_pct[link] = 0;
    if (link_zero_aborts[link] == zero_aborts)
      tb_error($sformatf("%s: no K_ABORT substitute with zero payload seen", what));
    drain();
    #10_000;
    ledger_expect_one(link, earlier, what);
    corner_check_credit_rest(link, 1, what);
  end
  reg_write(REG_REPLAY_CFG, 32'h0008_1770);
  void'(send(make_frame(UPLINK_PORT_BASE, station_mac(link, 1), 600, 3'd1)));
  drain();
  thresh_wait_empty();
  #10_000;
  ledger_balance("replaced poison, all rounds", none);
endtask

// Random traffic with resets, faults and poison
// Each round picks ports whose domains it disturbs: a link, an uplink and
// the host port, each with some chance. These send nothing in the round, so
// every frame reaches the core whole, while every port takes copies. A round
// may begin with a core reset in mid-traffic. During the round the chosen
// link and the host have their domains reset, the chosen uplink is reset or
// receives a local or remote fault, and every stored cell may be damaged
// once. After the traffic every port must have counted exactly the copies
// the model handed it.
task automatic ledger_random_events(input int link, input int uplink, input bit host,
                                  input bit poison);
  fork
    if (link >= 0) begin
      repeat (rand_range(1, 2)) begin
        #(rand_range(5_000, 30_000));
        $display("accounting random: link %0d reset at %0.0f ns", link, $realtime);
        reset_one(RESET_LINK, link);
      end
    end
    if (uplink >= 0) begin
      repeat (rand_range(1, 3)) begin
        int kind;
        #(rand_range(5_000, 30_000));
        kind = rand_range(0, 2);
        $display("accounting random: uplink %0d %s at %0.0f ns", UPLINK_PORT_BASE + uplink,
                 kind == 0 ? "reset" : kind == 1 ? "local fault" : "remote fault", $realtime);
        if (kind == 0) begin
          reset_one(RESET_UPLINK, uplink);
        end else begin
          port_disturbed[UPLINK_PORT_BASE+uplink] = 1;
          board.make_port_optional(UPLINK_PORT_BASE + uplink);
          uplink_send_fault(uplink, rand_range(200, 2000), kind == 2);
          #5000;
          port_disturbed[UPLINK_PORT_BASE+uplink] = 0;
        end
      end
    end
    if (host) begin
      #(rand_range(5_000, 40_000));
      $display("accounting random: host reset at %0.0f ns", $realtime);
      reset_one(RESET_HOST, 0);
    end
    if (poison) begin
      #(rand_range(5_000, 40_000));
      board.make_all_optional();
      corner_damage_cells(1);
    end
  join
endtask

task automatic test_ledger_random();
  int unsigned none[NUM_PORTS];
  int          rounds;
  int unsigned frames;

  if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
  frames = test_frames;
  drop_counts_exact = 0;
  check_tx_stats = 0;
  link_expect_resync = 1;
  allowed_errors = 32'(1 << ERR_PORT_DOWN) | 32'(1 << ERR_CELL_ECC);
  ledger_no_extra(none);
  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'hC0, 8'h00);
  learn_stations();
  program_groups(6);

  for (int round = 0; round < rounds; round++) begin
    int         link;
    int         uplink;
    bit         host;
    bit         poison;
    bit         core;
    port_mask_t senders;
    string      what;
    what = $sformatf("accounting random round %0d", round);
    link   = rand_pct(70) ? rand_range(0, NUM_LINKS - 1) : -1;
    uplink = rand_pct(70) ? rand_range(0, NUM_UPLINKS - 1) : -1;
    host   = rand_pct(50);
    poison = rand_pct(60);
    core   = round != 0 && rand_pct(50);
    $display("%s: link %0d, uplink %0d, host %0b, poison %0b, core reset %0b", what,
             link, uplink >= 0 ? int'(UPLINK_PORT_BASE) + uplink : -1, host, poison, core);

    // Core reset in mid-traffic, then the tables again
    if (core) begin
      traffic_stop = 0;
      fork
        all_traffic(frames, 800, 60, 1518, 30, 8'h3F);
        begin
          #(rand_range(5_000, 15_000));
          $display("%s: core reset at %0.0f ns", what, $realtime);
          reset_one(RESET_CORE, 0);
        end
      join
      drain();
      board.make_all_optional();
      for (int p = 0; p < NUM_PORTS; p++) port_disturbed[p] = 0;
      traffic_stop = 0;
      for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'hC0, 8'h00);
      learn_stations();
      program_groups(6);
    end

    thresh_wait_empty();
    if (round == 0 || core) ledger_mark();
    senders = active_ports;
    if (link >= 0) senders[link] = 1'b0;
    if (uplink >= 0) senders[UPLINK_PORT_BASE+uplink] = 1'b0;
    if (host) senders[HOST_PORT] = 1'b0;
    fork
      begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          automatic int port = p;
          if (!senders[port]) continue;
          fork
            port_traffic(port, frames, 800, 60, 1518, 30, 8'hFF);
          join_none
        end
        wait fork;
      end
      ledger_random_events(link, uplink, host, poison);
    join
    drain();
    thresh_wait_empty();
    #20_000;
    ledger_balance(what, none);
  end
endtask

// Frame, byte and drop counters of every port
task automatic ledger_read_all(output longint unsigned counts[NUM_PORTS][64]);
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int k = 0; k < 64; k++) counts[p][k] = 0;
    stat_read(stat_index(p, STAT_RX_FRAMES), counts[p][STAT_RX_FRAMES]);
    stat_read(stat_index(p, STAT_RX_BYTES), counts[p][STAT_RX_BYTES]);
    stat_read(stat_index(p, STAT_TX_FRAMES), counts[p][STAT_TX_FRAMES]);
    stat_read(stat_index(p, STAT_TX_BYTES), counts[p][STAT_TX_BYTES]);
    for (int r = 1; r < NUM_DROP_REASONS; r++) begin
      stat_read(stat_index(p, STAT_DROP_BASE + r), counts[p][STAT_DROP_BASE+r]);
    end
  end
endtask

// Drop counts under uplink overload
// Both uplinks flood 60-byte broadcasts at line rate while one endpoint link
// sends express broadcasts, another sends broadcasts of hold class 3 and the
// host sends class 3 broadcasts by its sideband. Every copy the model hands a
// port must either leave it or be counted there as a copy drop, and the
// frame and byte counters of every port must match what its far end saw.
task automatic test_ledger_drop_counts();
  localparam logic [2:0] HOLD_CLASS = 3'd3;
  tb_frame                flood            [        $];
  tb_frame                offered          [        $];
  tb_frame                host_frames      [        $];
  int                     express_link;
  int                     hold_link;
  int unsigned            uplink_frames;
  int unsigned            express_packets;
  int unsigned            hold_packets;
  int unsigned            host_packets;
  longint unsigned        at_start         [NUM_PORTS] [              64];
  longint unsigned        at_end           [NUM_PORTS] [              64];
  longint unsigned        delta            [NUM_PORTS] [              64];
  int unsigned            model_before     [NUM_PORTS] [NUM_DROP_REASONS];
  int unsigned            copies_before    [NUM_PORTS];
  longint                 seen_before      [NUM_PORTS];
  longint                 seen_bytes_before[NUM_PORTS];
  int unsigned            arrived_before   [NUM_PORTS];
  longint unsigned        offered_frames   [NUM_PORTS];
  longint unsigned        offered_bytes    [NUM_PORTS];
  int unsigned            no_copy          [NUM_PORTS];
  int unsigned            host_short;
  logic            [31:0] status;
  realtime                start;

  if (!$value$plusargs("flood=%d", uplink_frames)) uplink_frames = 2000;
  if (!$value$plusargs("express_packets=%d", express_packets)) express_packets = 600;
  if (!$value$plusargs("hold_packets=%d", hold_packets)) hold_packets = 300;
  if (!$value$plusargs("host_packets=%d", host_packets)) host_packets = 100;
  if (!$value$plusargs("express_link=%d", express_link))
    express_link = rand_range(0, NUM_LINKS - 1);
  if (!$value$plusargs("hold_link=%d", hold_link))
    do hold_link = rand_range(0, NUM_LINKS - 1); while (hold_link == express_link);
  if (express_link == hold_link || express_link >= NUM_LINKS || hold_link >= NUM_LINKS)
    $fatal(
        1,
        "drop counts: links %0d and %0d do not make an express and a hold link",
        express_link,
        hold_link
    );
  $display("drop counts: express link %0d, hold link %0d", express_link, hold_link);
  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'hC0, 8'(1 << HOLD_CLASS));

  // The hold link still holds credit granted while class 3 was a drop
  // class, so it spends that before the flood.
  for (int n = 0; n < 64; n++) void'(send(beside_frame(hold_link, 60, 1, HOLD_CLASS)));
  drain();
  admission_wait_free();

  // Frames
  for (int n = 0; n < int'(uplink_frames); n++)
    for (int u = 0; u < NUM_UPLINKS; u++)
      flood.push_back(beside_frame(UPLINK_PORT_BASE + u, 60, 0, 3'd0));
  for (int n = 0; n < int'(express_packets); n++)
    offered.push_back(beside_frame(express_link, 60, 1, 3'(rand_range(6, 7))));
  for (int n = 0; n < int'(hold_packets); n++)
    offered.push_back(beside_frame(hold_link, 60, 1, HOLD_CLASS));
  for (int n = 0; n < int'(host_packets); n++) begin
    tb_frame frame;
    frame = beside_frame(HOST_PORT, 60, 0, 3'd0);
    frame.class_valid = 1;
    frame.tclass = HOLD_CLASS;
    host_frames.push_back(frame);
    offered.push_back(frame);
  end
  foreach (offered[i])
    if (offered[i].express != (offered[i].in_port == express_link) ||
        (offered[i].in_port != express_link && offered[i].tclass != HOLD_CLASS))
      $fatal(
          1,
          "drop counts: frame %0d from port %0d goes in class %0d, express %0b",
          offered[i].id,
          offered[i].in_port,
          offered[i].tclass,
          offered[i].express
      );
  foreach (offered_frames[p]) begin
    offered_frames[p] = 0;
    offered_bytes[p]  = 0;
  end
  foreach (flood[i]) begin
    offered_frames[flood[i].in_port]++;
    offered_bytes[flood[i].in_port] += flood[i].data.size();
  end
  foreach (offered[i]) begin
    offered_frames[offered[i].in_port]++;
    offered_bytes[offered[i].in_port] += offered[i].data.size();
  end

  // Baselines
  ledger_read_all(at_start);
  for (int p = 0; p < NUM_PORTS; p++) begin
    copies_before[p] = model.copies_to[p];
    seen_before[p] = board.sent_frames[p];
    seen_bytes_before[p] = board.sent_bytes[p];
    arrived_before[p] = egress_seen[p];
    for (int r = 0; r < NUM_DROP_REASONS; r++) model_before[p][r] = model.drops[p][r];
  end

  // Everything starts at once
  uplink_lossy = 1;
  start = $realtime;
  foreach (flood[i]) void'(send(flood[i], 1));
  foreach (offered[i]) void'(send(offered[i], 1));
  wait (tx_queue[UPLINK_PORT_BASE].size() == 0 && tx_queue[UPLINK_PORT_BASE+1].size() == 0);
  $display("drop counts: flood over at %0.1f us", ($realtime - start) / 1000.0);
  drain();
  admission_wait_free();
  #10_000;
  $display("drop counts: all out at %0.1f us", ($realtime - start) / 1000.0);

  // Uplinks kept line rate
  for (int u = 0; u < NUM_UPLINKS; u++) begin
    realtime spacing;
    spacing = (flood[2*(uplink_frames-1)+u].t_first - flood[u].t_first) / (uplink_frames - 1);
    if (spacing > 67.25)
      tb_error($sformatf("drop counts: uplink %0d sent one frame every %0.2f ns", u, spacing));
  end

  // Every offered frame taken
  for (int p = 0; p < NUM_PORTS; p++)
    if (!tx_idle(p))
      tb_error($sformatf("drop counts: port %0d still holds %0d frames", p, tx_queue[p].size()));

  ledger_read_all(at_end);
  foreach (delta[p, k]) delta[p][k] = at_end[p][k] - at_start[p][k];

  // Frames received, and drops the model knows
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (delta[p][STAT_RX_FRAMES] != offered_frames[p] || delta[p][STAT_RX_BYTES] != offered_bytes[p])
      tb_error($sformatf(
               "drop counts: port %0d received %0d frames, %0d bytes by the counters, %0d and %0d sent to it",
               p,
               delta[p][STAT_RX_FRAMES],
               delta[p][STAT_RX_BYTES],
               offered_frames[p],
               offered_bytes[p]
               ));
    for (int r = 1; r < NUM_DROP_REASONS; r++) begin
      drop_reason_e reason;
      reason = drop_reason_e'(r);
      if (reason inside {DROP_NO_SPACE, DROP_NO_DESC, DROP_FANOUT}) continue;
      if (delta[p][STAT_DROP_BASE+r] != longint'(model.drops[p][r] - model_before[p][r]))
        tb_error($sformatf(
                 "drop counts: port %0d counted %0d as %s, the model %0d",
                 p,
                 delta[p][STAT_DROP_BASE+r],
                 reason.name(),
                 model.drops[p][r] - model_before[p][r]
                 ));
    end
  end
  reg_read(REG_ERR_STATUS, status);
  if (status[ERR_FIFO_OVERFLOW]) tb_error("drop counts: ERR_FIFO_OVERFLOW is set");

  // Frames with no copy out at all, which a cut at reception would leave
  foreach (no_copy[p]) no_copy[p] = 0;
  foreach (flood[i]) begin
    bit any;
    any = 0;
    for (int p = 0; p < NUM_PORTS; p++) if (egress_start.exists({32'(p), flood[i].id})) any = 1;
    if (!any) no_copy[flood[i].in_port]++;
  end
  foreach (offered[i]) begin
    bit any;
    any = 0;
    for (int p = 0; p < NUM_PORTS; p++) if (egress_start.exists({32'(p), offered[i].id})) any = 1;
    if (!any) no_copy[offered[i].in_port]++;
  end
  for (int p = 0; p < NUM_PORTS; p++)
    if (offered_frames[p] != 0)
      $display(
          "drop counts: port %0d sent %0d frames, %0d without any copy out",
          p,
          offered_frames[p],
          no_copy[p]
      );

  // Copies owed against copies out and copy drops. No frame is cut at
  // reception under this load, so every copy the model handed is owed.
  for (int p = 0; p < NUM_PORTS; p++) begin
    longint handed;
    longint seen;
    longint seen_bytes;
    longint counted;
    string  line;
    handed = longint'(model.copies_to[p] - copies_before[p]);
    seen = board.sent_frames[p] - seen_before[p];
    seen_bytes = board.sent_bytes[p] - seen_bytes_before[p];
    counted = 0;
    line = "";
    for (int r = 1; r < NUM_DROP_REASONS; r++) begin
      drop_reason_e reason;
      reason = drop_reason_e'(r);
      if (!ledger_egress_reason(r)) continue;
      counted += longint'(delta[p][STAT_DROP_BASE+r]);
      if (delta[p][STAT_DROP_BASE+r] != 0)
        line = {line, $sformatf(", %s %0d", reason.name(), delta[p][STAT_DROP_BASE+r])};
    end
    $display("drop counts: port %0d handed %0d, %0d out, %0d missing, %0d counted%s", p, handed,
             seen, handed - seen, counted, line);
    if (egress_seen[p] - arrived_before[p] != seen)
      $display(
          "drop counts: port %0d, far end received %0d frames, %0d of them whole copies",
          p,
          egress_seen[p] - arrived_before[p],
          seen
      );
    if (handed - seen != counted)
      tb_error($sformatf(
               "drop counts: port %0d is missing %0d copies and counted %0d drops",
               p,
               handed - seen,
               counted
               ));
    if (delta[p][STAT_TX_FRAMES] != seen || delta[p][STAT_TX_BYTES] != seen_bytes)
      tb_error($sformatf(
               "drop counts: port %0d sent %0d frames, %0d bytes by the counters, %0d and %0d seen",
               p,
               delta[p][STAT_TX_FRAMES],
               delta[p][STAT_TX_BYTES],
               seen,
               seen_bytes
               ));
  end

  // Host copies are admitted on their own descriptors and never dropped
  // for space in a hold class
  host_short = 0;
  foreach (host_frames[i])
    for (int p = 0; p < HOST_PORT; p++)
      if (!egress_start.exists({32'(p), host_frames[i].id})) host_short++;
  if (host_short != 0)
    tb_error($sformatf(
             "drop counts: %0d copies of %0d host frames never left", host_short, host_packets));
endtask

task automatic run_accounting_test(input string name, output bit found);
  found = 1;
  case (name)
    "ledger_uplink_poison_fault": test_ledger_uplink_poison_fault();
    "ledger_core_reset_held": test_ledger_core_reset_held();
    "ledger_express_poison_loss": test_ledger_express_poison_loss();
    "ledger_replaced_poison": test_ledger_replaced_poison();
    "ledger_random": test_ledger_random();
    "ledger_drop_counts": test_ledger_drop_counts();
    default: found = 0;
  endcase
endtask
