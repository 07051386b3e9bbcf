// Scheduling, gating and saturation

// Start of each frame of one class on a port if its frames were sent back
// to back in their windows, each started only where it ends before the
// window closes. A frame is ready 2 us after its last ingress byte.
function automatic void ideal_window_starts(input int port, input tb_frame frames[$],
                                            input real first_open, input real window_ns,
                                            input real cycle_ns, output real starts[$]);
  real at;
  at = first_open;
  starts.delete();
  foreach (frames[k]) begin
    real length_ns;
    real ready;
    real open;
    length_ns = projected_ns(port, frames[k].data.size());
    ready = frames[k].t_last - core_release + 2000.0;
    if (ready > at) at = ready;
    forever begin
      open = first_open + cycle_ns * $floor((at - first_open) / cycle_ns);
      if (at >= open && at + length_ns <= open + window_ns) break;
      at = open + cycle_ns;
    end
    starts.push_back(at);
    at += length_ns;
  end
endfunction

// Two preemptable hold classes of one endpoint port, each backlogged, with
// gate windows that take turns. Each class must send at least 99% of what
// its own windows allow.
task automatic test_putback_windows();
  localparam int unsigned WINDOW_NS = 10_000;
  localparam int unsigned CYCLE_NS = 2 * WINDOW_NS;
  localparam int PORT = 3;
  logic        [31:0] data;
  logic        [31:0] now_ns;
  int                 bank;
  int unsigned        count;
  tb_frame            frames [2] [$];
  real                ideal  [$];

  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'h80, 8'h3F);
  learn_stations();

  // Class 0 open in the first half of each cycle and class 1 in the second
  reg_read(gcl_reg(PORT, GCL_CTRL), data);
  bank = data[4] ? 0 : 1;
  reg_write(WIN_GCL + WIN_DATA0, 32'h0000_00FD);
  reg_write(WIN_GCL + WIN_DATA0 + 4, WINDOW_NS);
  window_command(WIN_GCL, OP_WRITE, (PORT << 9) | (bank << 8) | 0);
  reg_write(WIN_GCL + WIN_DATA0, 32'h0000_00FE);
  reg_write(WIN_GCL + WIN_DATA0 + 4, WINDOW_NS);
  window_command(WIN_GCL, OP_WRITE, (PORT << 9) | (bank << 8) | 1);
  reg_write(gcl_reg(PORT, GCL_ADMIN_LEN), 2);
  reg_write(gcl_reg(PORT, GCL_ADMIN_BASE_NS), 0);
  reg_write(gcl_reg(PORT, GCL_ADMIN_BASE_SEC), 0);
  reg_write(gcl_reg(PORT, GCL_ADMIN_CYCLE), CYCLE_NS);
  reg_write(gcl_reg(PORT, GCL_GUARD), 0);
  reg_read(REG_TIME_NS, now_ns);
  reg_write(gcl_reg(PORT, GCL_SWAP_NS), now_ns + 20_000);
  reg_write(gcl_reg(PORT, GCL_SWAP_SEC), 0);
  reg_write(gcl_reg(PORT, GCL_CTRL), 32'h3);
  do reg_read(gcl_reg(PORT, GCL_CTRL), data); while (data[1]);

  // Both classes from the host, which holds rather than drops
  count = test_frames * 4;
  for (int n = 0; n < 2 * count; n++) begin
    tb_frame frame;
    frame = make_frame(HOST_PORT, station_mac(PORT, n % 4), rand_range(60, 300), 3'(n % 2));
    frames[n%2].push_back(frame);
    void'(send(frame));
  end
  drain();

  for (int c = 0; c < 2; c++) begin
    real first_open;
    real horizon;
    real allowed;
    real sent;
    first_open = frames[c][0].t_last - core_release + 2000.0 - c * WINDOW_NS;
    first_open = c * WINDOW_NS + CYCLE_NS * $floor(first_open / CYCLE_NS);
    ideal_window_starts(PORT, frames[c], first_open, WINDOW_NS, CYCLE_NS, ideal);

    // Up to the start of the last frame, while the class is backlogged
    horizon = ideal[$];
    allowed = 0;
    sent = 0;
    for (int k = 0; k < frames[c].size(); k++) begin
      real length_ns;
      real start;
      length_ns = projected_ns(PORT, frames[c][k].data.size());
      if (ideal[k] < horizon) allowed += length_ns;
      if (!egress_start.exists({32'(PORT), frames[c][k].id})) begin
        tb_error($sformatf("windows: class %0d frame %0d never left port %0d", c, k, PORT));
        continue;
      end
      start = egress_start[{32'(PORT), frames[c][k].id}] - core_release;
      if (start < horizon) sent += start + length_ns > horizon ? horizon - start : length_ns;
    end
    $display("windows: class %0d sent %0.1f us of %0.1f us its windows allow (%0.2f%%), %0d frames",
             c, sent / 1000.0, allowed / 1000.0, allowed > 0 ? 100.0 * sent / allowed : 0.0,
             frames[c].size());
    if (allowed == 0) tb_error($sformatf("windows: class %0d had nothing to send", c));
    else if (sent < 0.99 * allowed)
      tb_error(
          $sformatf(
          "windows: class %0d sent %0.2f%% of what its windows allow", c, 100.0 * sent / allowed));
  end
endtask

// A 3 us hold on link 2 around a class 7 window, with class 0 frames from
// the host. Gates of the class 7 window come from window_gates, and class 0
// is open in every other entry. Returns the preemptable packets the link
// aborted and its window miss and gate abort counts.
task automatic putback_hold_traffic(input logic [7:0] window_gates, input int min_length,
                                    input int cycles, output int unsigned aborts,
                                    output longint unsigned late_counts);
  localparam int LINK = 2;
  localparam int unsigned CYCLE_NS = 20_000;
  localparam int unsigned HOLD_AT_NS = 7_500;
  localparam int unsigned WINDOW_AT_NS = 8_500;
  localparam int unsigned RELEASE_AT_NS = 10_500;
  logic            [31:0] data;
  logic            [31:0] now_ns;
  int                     bank;
  real                    first_cycle;
  longint unsigned        first_counts [2];
  longint unsigned        last_counts  [2];

  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'h80, 8'h00);
  learn_stations();

  reg_read(gcl_reg(LINK, GCL_CTRL), data);
  bank = data[4] ? 0 : 1;
  gcl_entry(LINK, bank, 0, 8'h7F, 0, HOLD_AT_NS);
  gcl_entry(LINK, bank, 1, 8'h7F, 1, WINDOW_AT_NS - HOLD_AT_NS);
  gcl_entry(LINK, bank, 2, window_gates, 0, RELEASE_AT_NS - WINDOW_AT_NS);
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
  stat_read(stat_index(LINK, 17), first_counts[0]);
  stat_read(stat_index(LINK, 18), first_counts[1]);

  // Class 0 back to back from two cycles on, one class 7 frame per window
  first_cycle = CYCLE_NS * ($floor(ptp_at($realtime) / CYCLE_NS) + 2);
  g_link[LINK].u_bfm.frame_log.delete();
  g_link[LINK].u_bfm.frame_log_on = 1;
  fork
    begin
      #(first_cycle - 2_000.0 - ptp_at($realtime));
      while (ptp_at($realtime) < first_cycle + cycles * CYCLE_NS) begin
        tb_frame frame;
        frame = make_frame(HOST_PORT, station_mac(LINK, 0), rand_range(min_length, 1500), 3'd0);
        frame.directed = 1;
        frame.dest_mask = 1 << LINK;
        frame.class_valid = 1;
        frame.tclass = 0;
        void'(send(frame));
        #(4_000);
      end
    end
    begin
      for (int k = 0; k < cycles; k++) begin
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

  aborts = 0;
  foreach (g_link[LINK].u_bfm.frame_log[i]) begin
    if (!g_link[LINK].u_bfm.frame_log[i].hdr.express &&
        g_link[LINK].u_bfm.frame_log[i].term == K_ABORT)
      aborts++;
  end
  stat_read(stat_index(LINK, 17), last_counts[0]);
  stat_read(stat_index(LINK, 18), last_counts[1]);
  late_counts = (last_counts[0] - first_counts[0]) + (last_counts[1] - first_counts[1]);
  $display("putback hold: %0d preemptable packets aborted on link %0d, %0d window misses and gate aborts counted",
           aborts, LINK, late_counts);
endtask

// Class 0 closes for the class 7 window, which starts 1 us into the hold.
// A frame caught by the hold cannot end before its gate closes, so the link
// aborts it and puts it back, and the hub sends it again. Every frame must
// arrive once and in order, and at least one put-back must be seen on the
// wire.
task automatic test_putback_hold();
  int unsigned     aborts;
  longint unsigned late_counts;
  putback_hold_traffic(8'h80, 300, 10, aborts, late_counts);
  if (aborts == 0) tb_error("putback hold: no preemptable packet was put back");
endtask

// Class 0 is open in every entry, so its gate never closes within the
// walker's reach. The hold delays its 1500-byte frames but must never put
// one back, and the link counts no window miss or gate abort.
task automatic test_putback_open();
  int unsigned     aborts;
  longint unsigned late_counts;
  putback_hold_traffic(8'hFF, 1500, 6, aborts, late_counts);
  if (aborts != 0)
    tb_error($sformatf("putback open: %0d packets of an always-open class aborted", aborts));
  if (late_counts != 0)
    tb_error($sformatf("putback open: %0d window misses and gate aborts counted", late_counts));
endtask

// Link 2 goes down while the scheduler still holds a class 0 copy that the
// link put back at the hold and waits for the reports of the copies behind
// it, by a loss of its PCS or, with +link_reset, by a reset of its domain.
// Short class 0 frames keep several copies out at a time, and a burst of
// them each cycle queues a copy behind the one caught by the hold, so the
// put-back waits long enough to be caught. After a PCS loss every copy to the
// link must be sent once or counted once as a drop. A reset also loses the
// link's counts of copies still waiting for their ack, so there every class 0
// copy must arrive and no copy may be counted twice. In both cases no copy may
// be discarded after the link is up again until the link has put back another
// one.
task automatic test_putback_link_down();
  localparam int LINK = 2;
  localparam int unsigned CYCLE_NS = 20_000;
  localparam int unsigned HOLD_AT_NS = 7_500;
  localparam int unsigned WINDOW_AT_NS = 8_500;
  localparam int unsigned RELEASE_AT_NS = 10_500;
  localparam int unsigned CYCLES = 12;
  logic            [31:0] data;
  logic            [31:0] now_ns;
  int                     bank;
  real                    first_cycle;
  int unsigned            copies;
  int unsigned            skipped;
  bit                     link_back;
  bit                     fresh;
  bit                     traffic_done;
  longint unsigned        first_counts [NUM_DROP_REASONS];
  longint unsigned        last_counts  [NUM_DROP_REASONS];
  longint unsigned        value;
  longint unsigned        counted;
  bit                     by_reset;
  int unsigned            express_ids  [$];

  by_reset = $test$plusargs("link_reset");
  drop_counts_exact = 0;
  check_tx_stats = 0;
  link_expect_resync = 1;
  allowed_errors = 32'(1 << ERR_PORT_DOWN);
  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'h80, 8'h00);
  learn_stations();

  reg_read(gcl_reg(LINK, GCL_CTRL), data);
  bank = data[4] ? 0 : 1;
  gcl_entry(LINK, bank, 0, 8'h7F, 0, HOLD_AT_NS);
  gcl_entry(LINK, bank, 1, 8'h7F, 1, WINDOW_AT_NS - HOLD_AT_NS);
  gcl_entry(LINK, bank, 2, 8'h80, 0, RELEASE_AT_NS - WINDOW_AT_NS);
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

  // Every copy to the link from here on, counted as sent or by any drop reason
  stat_read(stat_index(LINK, STAT_TX_FRAMES), first_counts[0]);
  for (int r = 1; r < NUM_DROP_REASONS; r++)
    stat_read(stat_index(LINK, STAT_DROP_BASE + r), first_counts[r]);

  copies = 0;
  skipped = 0;
  link_back = 0;
  fresh = 0;
  traffic_done = 0;
  first_cycle = CYCLE_NS * ($floor(ptp_at($realtime) / CYCLE_NS) + 2);
  fork
    begin
      #(first_cycle - 2_000.0 - ptp_at($realtime));
      while (ptp_at($realtime) < first_cycle + CYCLES * CYCLE_NS) begin
        tb_frame frame;
        frame = make_frame(HOST_PORT, station_mac(LINK, 0), rand_range(60, 200), 3'd0);
        frame.directed = 1;
        frame.dest_mask = 1 << LINK;
        frame.class_valid = 1;
        frame.tclass = 0;
        void'(send(frame));
        copies++;
        #(600);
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
        express_ids.push_back(frame.id);
        copies++;
      end
    end

    // From the third cycle on, a burst of short frames queued across the
    // start of the hold, so that a copy is dispatched behind the one held
    begin
      for (int k = 2; k < CYCLES; k++) begin
        #(first_cycle + k * CYCLE_NS + HOLD_AT_NS - 2_500.0 - ptp_at($realtime));
        for (int n = 0; n < 8; n++) begin
          tb_frame frame;
          frame = make_frame(HOST_PORT, station_mac(LINK, 0), 60, 3'd0);
          frame.directed = 1;
          frame.dest_mask = 1 << LINK;
          frame.class_valid = 1;
          frame.tclass = 0;
          void'(send(frame));
          copies++;
        end
      end
    end

    // Down in the first put-back from the third cycle on that still waits
    // for reports or read-outs
    begin
      #(first_cycle + 2 * CYCLE_NS - ptp_at($realtime));
      while (!traffic_done &&
             !(u_hub.u_sched.g_putback.u_putback.putting_back[LINK] &&
               (u_hub.u_sched.g_putback.u_putback.rep_off[LINK] !=
                u_hub.u_sched.g_putback.u_putback.count[LINK] ||
                u_hub.u_sched.g_putback.u_putback.fet_off[LINK] !=
                u_hub.u_sched.g_putback.u_putback.count[LINK])))
        @(posedge core_clk);
      if (!traffic_done) begin
        $display("putback link down: link %0d %s at %0.1f ns in a put-back", LINK,
                 by_reset ? "reset" : "down", ptp_at($realtime));
        if (by_reset) begin
          foreach (express_ids[i]) board.make_optional(express_ids[i]);
          link_rst_n[LINK] = 0;
          #(2_000);
          link_rst_n[LINK] = 1;
        end else begin
          port_disturbed[LINK] = 1;
          board.make_egress_optional(LINK);
          link_pcs_up[LINK] = 0;
          #(2_000);
          link_pcs_up[LINK] = 1;
        end
        wait_ports_up();
        fresh = 1;
        link_back = 1;
        #(2_000);
        port_disturbed[LINK] = 0;
      end
    end

    // Copies discarded after the link is back, before any put-back of its own
    begin
      while (!traffic_done) begin
        @(posedge link_clk[LINK]);
        if (u_hub.g_link[LINK].u_link.u_tx.g_ctx[1].u_ctx.put_back_now) fresh = 0;
        if (fresh && u_hub.g_link[LINK].u_link.u_tx.g_ctx[1].u_ctx.pop_meta &&
            u_hub.g_link[LINK].u_link.u_tx.g_ctx[1].u_ctx.skip_copy)
          skipped++;
      end
    end
    begin
      #(first_cycle + (CYCLES + 1) * CYCLE_NS - ptp_at($realtime));
      drain();
      traffic_done = 1;
    end
  join
  #(5_000);

  stat_read(stat_index(LINK, STAT_TX_FRAMES), value);
  counted = value - first_counts[0];
  for (int r = 1; r < NUM_DROP_REASONS; r++) begin
    stat_read(stat_index(LINK, STAT_DROP_BASE + r), last_counts[r]);
    if (last_counts[r] != first_counts[r]) begin
      drop_reason_e reason;
      reason = drop_reason_e'(r);
      $display("putback link down: %0d copies dropped as %s", last_counts[r] - first_counts[r],
               reason.name());
    end
    counted += last_counts[r] - first_counts[r];
  end
  $display("putback link down: %0d copies to link %0d, %0d sent or dropped, %0d discarded after the link came back",
           copies, LINK, counted, skipped);
  if (!link_back) tb_error("putback link down: the link was never taken down in a put-back");
  if (by_reset ? counted > copies : counted != copies)
    tb_error($sformatf("putback link down: %0d copies counted as sent or dropped, %0d sent to link %0d",
                       counted, copies, LINK));
  if (skipped != 0)
    tb_error($sformatf("putback link down: %0d copies discarded after the link came back without a put-back",
                       skipped));
endtask

// Shaped class 2 on link 2, backlogged with 1500-byte host frames. A 3 us
// hold each cycle catches the frame in progress, which cannot end before its
// gate closes at the hold's release, so it is put back.
localparam int CBS_PB_LINK = 2;
localparam int unsigned CBS_PB_CYCLE_NS = 20_000;
localparam int unsigned CBS_PB_HOLD_AT_NS = 7_500;
localparam int unsigned CBS_PB_RELEASE_AT_NS = 10_500;
localparam int unsigned CBS_PB_REOPEN_AT_NS = 11_000;
localparam int unsigned CBS_PB_IDLE_SLOPE_KBPS = 1_000_000;
localparam int CBS_PB_HI_CREDIT = 26_000;
localparam int CBS_PB_LO_CREDIT = -13_000;
localparam int CBS_PB_LENGTH = 1500;

task automatic cbs_putback_traffic(output tb_frame shaped[$]);
  localparam int LINK = CBS_PB_LINK;
  localparam int unsigned CYCLE_NS = CBS_PB_CYCLE_NS;
  localparam int unsigned HOLD_AT_NS = CBS_PB_HOLD_AT_NS;
  localparam int unsigned WINDOW_AT_NS = 8_500;
  localparam int unsigned RELEASE_AT_NS = CBS_PB_RELEASE_AT_NS;
  localparam int unsigned REOPEN_AT_NS = CBS_PB_REOPEN_AT_NS;
  localparam int unsigned CYCLES = 24;
  localparam int unsigned IDLE_SLOPE_KBPS = CBS_PB_IDLE_SLOPE_KBPS;
  localparam int HI_CREDIT = CBS_PB_HI_CREDIT;
  localparam int LO_CREDIT = CBS_PB_LO_CREDIT;
  localparam int LENGTH = CBS_PB_LENGTH;
  logic        [31:0] data;
  logic        [31:0] now_ns;
  int                 bank;
  real                first_cycle;

  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'h80, 8'h04);
  learn_stations();

  reg_read(gcl_reg(LINK, GCL_CTRL), data);
  bank = data[4] ? 0 : 1;
  gcl_entry(LINK, bank, 0, 8'h7F, 0, HOLD_AT_NS);
  gcl_entry(LINK, bank, 1, 8'h7F, 1, WINDOW_AT_NS - HOLD_AT_NS);
  gcl_entry(LINK, bank, 2, 8'h84, 0, RELEASE_AT_NS - WINDOW_AT_NS);
  gcl_entry(LINK, bank, 3, 8'h7B, 2, REOPEN_AT_NS - RELEASE_AT_NS);
  gcl_entry(LINK, bank, 4, 8'h7F, 0, CYCLE_NS - REOPEN_AT_NS);
  reg_write(gcl_reg(LINK, GCL_ADMIN_LEN), 5);
  reg_write(gcl_reg(LINK, GCL_ADMIN_BASE_NS), 0);
  reg_write(gcl_reg(LINK, GCL_ADMIN_BASE_SEC), 0);
  reg_write(gcl_reg(LINK, GCL_ADMIN_CYCLE), CYCLE_NS);
  reg_write(gcl_reg(LINK, GCL_GUARD), 0);
  reg_read(REG_TIME_NS, now_ns);
  reg_write(gcl_reg(LINK, GCL_SWAP_NS), now_ns + 20_000);
  reg_write(gcl_reg(LINK, GCL_SWAP_SEC), 0);
  reg_write(gcl_reg(LINK, GCL_CTRL), 32'h3);
  do reg_read(gcl_reg(LINK, GCL_CTRL), data); while (data[1]);

  // Shaper 0 of the link on class 2
  reg_write(WIN_CBS + WIN_DATA0, 32'((2 << 1) | 1));
  reg_write(WIN_CBS + WIN_DATA0 + 4, IDLE_SLOPE_KBPS);
  reg_write(WIN_CBS + WIN_DATA0 + 8, 32'(HI_CREDIT));
  reg_write(WIN_CBS + WIN_DATA0 + 12, 32'(LO_CREDIT));
  window_command(WIN_CBS, OP_WRITE, (LINK << 1) | 0);

  // Offered at 1.2 times the slope, one class 7 frame per window
  first_cycle = CYCLE_NS * ($floor(ptp_at($realtime) / CYCLE_NS) + 2);
  g_link[LINK].u_bfm.frame_log.delete();
  g_link[LINK].u_bfm.frame_log_on = 1;
  fork
    begin
      #(first_cycle - 2_000.0 - ptp_at($realtime));
      while (ptp_at($realtime) < first_cycle + CYCLES * CYCLE_NS) begin
        tb_frame frame;
        frame = make_frame(HOST_PORT, station_mac(LINK, 0), LENGTH, 3'd2);
        frame.directed = 1;
        frame.dest_mask = 1 << LINK;
        frame.class_valid = 1;
        frame.tclass = 2;
        shaped.push_back(frame);
        void'(send(frame));
        #(10_000);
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
endtask

// The class must still send its idle slope times the time its gate is open
// and no hold is in effect, less hiCredit minus loCredit and one frame.
task automatic test_cbs_putback();
  localparam int LINK = CBS_PB_LINK;
  localparam int unsigned CYCLE_NS = CBS_PB_CYCLE_NS;
  localparam int unsigned HOLD_AT_NS = CBS_PB_HOLD_AT_NS;
  localparam int unsigned REOPEN_AT_NS = CBS_PB_REOPEN_AT_NS;
  localparam int unsigned IDLE_SLOPE_KBPS = CBS_PB_IDLE_SLOPE_KBPS;
  localparam int HI_CREDIT = CBS_PB_HI_CREDIT;
  localparam int LO_CREDIT = CBS_PB_LO_CREDIT;
  localparam int LENGTH = CBS_PB_LENGTH;
  int unsigned        aborts;
  tb_frame            shaped   [$];
  realtime            starts   [$];
  real                slope;
  real                sent_bits;
  real                open_ns;
  real                frame_bits;
  real                bound;

  cbs_putback_traffic(shaped);

  aborts = 0;
  foreach (g_link[LINK].u_bfm.frame_log[i]) begin
    if (!g_link[LINK].u_bfm.frame_log[i].hdr.express &&
        g_link[LINK].u_bfm.frame_log[i].term == K_ABORT)
      aborts++;
  end
  foreach (shaped[k]) begin
    if (!egress_start.exists({32'(LINK), shaped[k].id})) begin
      tb_error($sformatf("cbs putback: frame %0d never left link %0d", k, LINK));
      return;
    end
    starts.push_back(egress_start[{32'(LINK), shaped[k].id}]);
  end

  // Bits of every frame started before the last, over the time from the
  // first start to the last in which the gate was open and no hold in effect
  slope = real'(IDLE_SLOPE_KBPS) / 1e6;
  frame_bits = 2.5 * projected_ns(LINK, LENGTH);
  sent_bits = 0.0;
  for (int k = 0; k + 1 < starts.size(); k++) sent_bits += frame_bits;
  open_ns = 0.0;
  for (realtime at = starts[0]; at < starts[$]; at += 10.0) begin
    real phase;
    phase = ptp_at(at) - CYCLE_NS * $floor(ptp_at(at) / CYCLE_NS);
    if (phase < HOLD_AT_NS || phase >= REOPEN_AT_NS) open_ns += 10.0;
  end
  bound = slope * open_ns - real'(HI_CREDIT - LO_CREDIT) - frame_bits;
  $display("cbs putback: %0d packets put back, %0d frames sent %0.1f kbit in %0.1f us open, bound %0.1f kbit (%0.3f Gb/s of %0.3f)",
           aborts, starts.size(), sent_bits / 1000.0, open_ns / 1000.0, bound / 1000.0,
           sent_bits / open_ns, slope);
  if (aborts < 4) tb_error($sformatf("cbs putback: only %0d packets put back", aborts));
  if (sent_bits < bound)
    tb_error($sformatf("cbs putback: %0.1f kbit sent, below the bound of %0.1f kbit",
                       sent_bits / 1000.0, bound / 1000.0));
endtask


// The same traffic. Every aborted attempt is charged for the words of its
// link frames, so from the first attempt of the class to its last, the
// frames sent whole at their projected time and the aborted attempts at 16
// bits a word must stay within the idle slope times the time the gate is
// open, plus hiCredit minus loCredit and one frame.
task automatic test_cbs_abort_charge();
  localparam int LINK = CBS_PB_LINK;
  localparam int unsigned CYCLE_NS = CBS_PB_CYCLE_NS;
  localparam int unsigned RELEASE_AT_NS = CBS_PB_RELEASE_AT_NS;
  localparam int unsigned REOPEN_AT_NS = CBS_PB_REOPEN_AT_NS;
  localparam int HI_CREDIT = CBS_PB_HI_CREDIT;
  localparam int LO_CREDIT = CBS_PB_LO_CREDIT;
  tb_frame     shaped        [$];
  realtime     attempt_start [$];
  real         attempt_bits  [$];
  bit          attempt_whole [$];
  realtime     first_start;
  int unsigned words;
  int unsigned aborts;
  real         slope;
  real         frame_bits;
  real         whole_bits;
  real         aborted_bits;
  real         open_ns;
  real         bound;

  cbs_putback_traffic(shaped);

  // Attempts of class 2 as the link sent them, each from its first link frame
  words = 0;
  frame_bits = 2.5 * projected_ns(LINK, CBS_PB_LENGTH);
  foreach (g_link[LINK].u_bfm.frame_log[i]) begin
    link_hdr_t    hdr;
    byte unsigned term;
    hdr  = g_link[LINK].u_bfm.frame_log[i].hdr;
    term = g_link[LINK].u_bfm.frame_log[i].term;
    if (hdr.express || hdr.tclass != 3'd2) continue;
    if (hdr.first) first_start = g_link[LINK].u_bfm.frame_log[i].t_start;
    words += 1 + (g_link[LINK].u_bfm.frame_log[i].bytes + 10) / 2;
    if (term == K_END_LAST || term == K_ABORT) begin
      attempt_start.push_back(first_start);
      attempt_whole.push_back(term == K_END_LAST);
      attempt_bits.push_back(term == K_END_LAST ? frame_bits : 16.0 * real'(words));
      words = 0;
    end
  end
  if (attempt_start.size() < 2) begin
    tb_error("cbs abort charge: fewer than two attempts of the shaped class");
    return;
  end

  slope = real'(CBS_PB_IDLE_SLOPE_KBPS) / 1e6;
  whole_bits = 0.0;
  aborted_bits = 0.0;
  aborts = 0;
  for (int k = 0; k + 1 < attempt_start.size(); k++) begin
    if (attempt_start[k] >= attempt_start[$]) continue;
    if (attempt_whole[k]) begin
      whole_bits += attempt_bits[k];
    end else begin
      aborted_bits += attempt_bits[k];
      aborts++;
    end
  end
  open_ns = 0.0;
  for (realtime at = attempt_start[0]; at < attempt_start[$]; at += 10.0) begin
    real phase;
    phase = ptp_at(at) - CYCLE_NS * $floor(ptp_at(at) / CYCLE_NS);
    if (phase < RELEASE_AT_NS || phase >= REOPEN_AT_NS) open_ns += 10.0;
  end
  bound = slope * open_ns + real'(HI_CREDIT - LO_CREDIT) + frame_bits;
  $display("cbs abort charge: %0.1f kbit whole and %0.1f kbit in %0d aborted attempts over %0.1f us open, bound %0.1f kbit",
           whole_bits / 1000.0, aborted_bits / 1000.0, aborts, open_ns / 1000.0, bound / 1000.0);
  if (aborts < 4) tb_error($sformatf("cbs abort charge: only %0d attempts aborted", aborts));
  if (whole_bits + aborted_bits > bound)
    tb_error($sformatf("cbs abort charge: %0.1f kbit on the wire, above the bound of %0.1f kbit",
                       (whole_bits + aborted_bits) / 1000.0, bound / 1000.0));
endtask

// Gate list of two entries on one port, class gates closed and then open,
// put in operation 20 us ahead
task automatic sched_gate_pair(input int port, input logic [7:0] closed_gates,
                               input int unsigned closed_ns, input int unsigned open_ns,
                               input int unsigned guard_ns);
  logic [31:0] data;
  logic [31:0] now_ns;
  int          bank;
  reg_read(gcl_reg(port, GCL_CTRL), data);
  bank = data[4] ? 0 : 1;
  gcl_entry(port, bank, 0, closed_gates, 0, closed_ns);
  gcl_entry(port, bank, 1, 8'hFF, 0, open_ns);
  reg_write(gcl_reg(port, GCL_ADMIN_LEN), 2);
  reg_write(gcl_reg(port, GCL_ADMIN_BASE_NS), 0);
  reg_write(gcl_reg(port, GCL_ADMIN_BASE_SEC), 0);
  reg_write(gcl_reg(port, GCL_ADMIN_CYCLE), closed_ns + open_ns);
  reg_write(gcl_reg(port, GCL_GUARD), guard_ns);
  reg_read(REG_TIME_NS, now_ns);
  reg_write(gcl_reg(port, GCL_SWAP_NS), now_ns + 20_000);
  reg_write(gcl_reg(port, GCL_SWAP_SEC), 0);
  reg_write(gcl_reg(port, GCL_CTRL), 32'h3);
  do reg_read(gcl_reg(port, GCL_CTRL), data); while (data[1]);
endtask

// Class 7 of uplink 9 opens for 1 us every 10 us, and one frame from uplink
// 8 waits for each opening. From 100 ns before every opening the far end
// sends local fault ordered sets, so the waiting copy is discarded unsent.
// The fault takes the port down, so each frame must be seen in its window or
// counted as a port-down drop, even where its window passed too, and the frames
// sent counter must match what the far end received (checked at the end).
task automatic test_uplink_late_counts();
  localparam int OUT = UPLINK_PORT_BASE + 1;
  localparam int unsigned CYCLE_NS = 10_000;
  localparam int unsigned WINDOW_NS = 1_000;
  longint unsigned late_before;
  longint unsigned late_after;
  tb_frame         gated       [$];
  int unsigned     delivered;

  allowed_errors |= 32'(1 << ERR_PORT_DOWN);
  learn_stations();
  ptp_calibrate();
  stat_read(stat_index(OUT, STAT_DROP_BASE + DROP_PORT_DOWN), late_before);
  sched_gate_pair(OUT, 8'h7F, CYCLE_NS - WINDOW_NS, WINDOW_NS, 0);

  for (int n = 0; n < 8; n++) begin
    tb_frame frame;
    real     cycle_start;
    cycle_start = CYCLE_NS * ($floor(ptp_at($realtime) / CYCLE_NS) + 1);
    #(cycle_start + 200.0 - ptp_at($realtime));
    frame = make_frame(UPLINK_PORT_BASE, station_mac(OUT, n % 4), 60, 3'd7);
    void'(send(frame, 1));
    gated.push_back(frame);
    #(cycle_start + CYCLE_NS - WINDOW_NS - 100.0 - ptp_at($realtime));
    g_xgmii[1].u_bfm.send_fault(400, 0);
  end
  drain();
  #5000;

  stat_read(stat_index(OUT, STAT_DROP_BASE + DROP_PORT_DOWN), late_after);
  delivered = 0;
  foreach (gated[i]) begin
    real phase;
    if (!egress_start.exists({32'(OUT), gated[i].id})) continue;
    delivered++;
    phase = ptp_at(egress_start[{32'(OUT), gated[i].id}]);
    phase = phase - CYCLE_NS * $floor(phase / CYCLE_NS);
    if (phase < CYCLE_NS - WINDOW_NS - 20.0)
      tb_error($sformatf("uplink 9: class 7 frame %0d starts %0.1f ns into the cycle, gate opens at %0d",
                         gated[i].id, phase, CYCLE_NS - WINDOW_NS));
  end
  $display("uplink late counts: %0d of %0d gated frames sent, %0d counted as port-down drops", delivered,
           gated.size(), late_after - late_before);
  if (late_after == late_before) tb_error("uplink 9: no gated frame was counted as a port-down drop");
  if (longint'(delivered) + (late_after - late_before) != longint'(gated.size()))
    tb_error("uplink 9: gated frames sent and counted as port-down drops do not add up");
  reg_write(gcl_reg(OUT, GCL_CTRL), 0);
endtask

// Class 7 windows on link 0 and uplink 9 that are 48 ns longer than the
// projected time of a 60-byte frame, the most the gate check may ask for.
// The ports are otherwise idle, so every frame must start inside its window.
task automatic test_gate_fit_margin();
  localparam int unsigned CYCLE_NS = 10_000;
  localparam int unsigned MARGIN_NS = 48;
  localparam int FRAMES = 10;
  int          ports   [2] = '{0, UPLINK_PORT_BASE + 1};
  int unsigned window  [2];
  tb_frame     frames  [2] [$];
  int unsigned in_window [2];

  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'h80, 8'h00);
  learn_stations();
  ptp_calibrate();
  foreach (ports[i]) begin
    window[i] = int'($ceil(projected_ns(ports[i], 60))) + MARGIN_NS;
    sched_gate_pair(ports[i], 8'h7F, CYCLE_NS - window[i], window[i], 0);
  end

  // One frame per port and cycle, arriving while class 7 is closed
  for (int n = 0; n < FRAMES; n++) begin
    real cycle_start;
    cycle_start = CYCLE_NS * ($floor(ptp_at($realtime) / CYCLE_NS) + 1);
    #(cycle_start + 2000.0 - ptp_at($realtime));
    foreach (ports[i]) begin
      tb_frame frame;
      frame = make_frame(UPLINK_PORT_BASE, station_mac(ports[i], n % 4), 60, 3'd7);
      void'(send(frame, 1));
      frames[i].push_back(frame);
    end
  end
  #(2.0 * CYCLE_NS);

  // Copies still queued leave once the lists are off, outside any window
  foreach (ports[i]) begin
    in_window[i] = 0;
    foreach (frames[i][k]) begin
      real phase;
      real open;
      if (!egress_start.exists({32'(ports[i]), frames[i][k].id})) continue;
      phase = ptp_at(egress_start[{32'(ports[i]), frames[i][k].id}]);
      phase = phase - CYCLE_NS * $floor(phase / CYCLE_NS);
      open  = real'(CYCLE_NS - window[i]);
      if (phase < open - 1.0 || phase + projected_ns(ports[i], 60) > CYCLE_NS + 12.8)
        tb_error($sformatf("port %0d: class 7 frame %0d starts %0.1f ns into the cycle, window %0.1f to %0d",
                           ports[i], frames[i][k].id, phase, open, CYCLE_NS));
      else in_window[i]++;
    end
    $display("gate fit margin: port %0d sent %0d of %0d frames in %0d ns windows", ports[i],
             in_window[i], FRAMES, window[i]);
    if (in_window[i] != FRAMES)
      tb_error($sformatf("port %0d: %0d of %0d class 7 frames started in their windows", ports[i],
                         in_window[i], FRAMES));
  end
  foreach (ports[i]) reg_write(gcl_reg(ports[i], GCL_CTRL), 0);
endtask

// Copies poisoned by double-bit cell errors on two links, uplink 8 and the
// host port. A poisoned copy counts only as DROP_POISON, so the frames sent
// counters must match the good frames the far ends received exactly.
task automatic test_poison_copy_counts();
  test_cell_ecc(1);
  check_tx_counters();
endtask

// Uplink floods beside put-backs on every link. Class 2 is a hold class,
// gated open for 4 us of every 8 us on each endpoint link, and a hold from
// 1 us before its close to 500 ns after it catches the class 2 packet in
// progress, so the link aborts it at the close and puts it back with every
// copy behind it. Class 0 is open in every entry and is never put back
// itself, only discarded behind a class 2 put-back.
localparam int unsigned UPLINK_PB_CYCLE_NS = 8_000;
localparam int unsigned UPLINK_PB_HOLD_AT_NS = 3_000;
localparam int unsigned UPLINK_PB_CLOSE_AT_NS = 4_000;
localparam int unsigned UPLINK_PB_RELEASE_AT_NS = 4_500;

task automatic uplink_putback_gates(input int link);
  logic [31:0] data;
  logic [31:0] now_ns;
  int          bank;
  reg_read(gcl_reg(link, GCL_CTRL), data);
  bank = data[4] ? 0 : 1;
  gcl_entry(link, bank, 0, 8'hFF, 0, UPLINK_PB_HOLD_AT_NS);
  gcl_entry(link, bank, 1, 8'hFF, 1, UPLINK_PB_CLOSE_AT_NS - UPLINK_PB_HOLD_AT_NS);
  gcl_entry(link, bank, 2, 8'hFB, 0, UPLINK_PB_RELEASE_AT_NS - UPLINK_PB_CLOSE_AT_NS);
  gcl_entry(link, bank, 3, 8'hFB, 2, UPLINK_PB_CYCLE_NS - UPLINK_PB_RELEASE_AT_NS);
  reg_write(gcl_reg(link, GCL_ADMIN_LEN), 4);
  reg_write(gcl_reg(link, GCL_ADMIN_BASE_NS), 0);
  reg_write(gcl_reg(link, GCL_ADMIN_BASE_SEC), 0);
  reg_write(gcl_reg(link, GCL_ADMIN_CYCLE), UPLINK_PB_CYCLE_NS);
  reg_write(gcl_reg(link, GCL_GUARD), 0);
  reg_read(REG_TIME_NS, now_ns);
  reg_write(gcl_reg(link, GCL_SWAP_NS), now_ns + 20_000);
  reg_write(gcl_reg(link, GCL_SWAP_SEC), 0);
  reg_write(gcl_reg(link, GCL_CTRL), 32'h3);
endtask

// Both uplinks send 60-byte broadcasts at line rate while the host and
// every link send class 2 frames to the links, whose copies are put back
// at the holds. The class 0 egress thresholds are kept low, so the flood
// leaves the pool to the credit grants and the host. Neither uplink FIFO
// may overflow, every class 2 copy must leave its link once and in order,
// and every packet seen aborted on a link must leave that link later.
task automatic test_uplink_rate_putback();
  int unsigned     flood;
  tb_frame         none            [$];
  longint unsigned overflow_before [NUM_UPLINKS];
  longint unsigned overflow_after  [NUM_UPLINKS];
  longint unsigned misses_before   [NUM_LINKS];
  longint unsigned aborts_before   [NUM_LINKS];
  longint unsigned misses          [NUM_LINKS];
  longint unsigned aborts          [NUM_LINKS];
  longint unsigned total_misses;
  longint unsigned total_aborts;
  int unsigned     wire_aborts;
  int unsigned     wire_missing;
  int unsigned     class2_frames;
  logic     [31:0] data;
  logic     [31:0] status;

  if (!$value$plusargs("flood=%d", flood)) flood = 1500;
  uplink_lossy = 1;
  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'h80, 8'h04);
  learn_stations();
  for (int p = 0; p < NUM_PORTS; p++) thresh_write(p, 0, THRESH_IN_RESET, thresh_value(16, 0));
  for (int i = 0; i < NUM_LINKS; i++) uplink_putback_gates(i);
  for (int i = 0; i < NUM_LINKS; i++)
    do reg_read(gcl_reg(i, GCL_CTRL), data); while (data[1]);

  // Baselines
  for (int u = 0; u < NUM_UPLINKS; u++)
    drop_count(UPLINK_PORT_BASE + u, DROP_FIFO_OVERFLOW, overflow_before[u]);
  for (int i = 0; i < NUM_LINKS; i++) begin
    stat_read(stat_index(i, 17), misses_before[i]);
    stat_read(stat_index(i, 18), aborts_before[i]);
    link_aborted_ids[i].delete();
  end

  // Class 2 backlog on every link, then the flood across it
  class2_frames = 0;
  fork
    for (int n = 0; n < flood / 8; n++) begin
      void'(send(make_frame(HOST_PORT, station_mac(n % NUM_LINKS, rand_range(0, 3)),
                            rand_range(60, 600), 3'd2)));
      class2_frames++;
      #(real'(rand_range(300, 700)));
    end
    for (int i = 0; i < NUM_LINKS; i++) begin
      automatic int link = i;
      fork
        for (int n = 0; n < flood / 64; n++) begin
          void'(send(make_frame(link, station_mac((link + 1) % NUM_LINKS, rand_range(0, 3)),
                                rand_range(60, 600), 3'd2)));
          class2_frames++;
          #(real'(rand_range(3_000, 7_000)));
        end
      join_none
    end
    begin
      #(2.0 * UPLINK_PB_CYCLE_NS);
      admission_flood(flood, 60, 0, none);
    end
  join
  wait fork;
  drain();
  admission_wait_free();

  // Figures
  for (int u = 0; u < NUM_UPLINKS; u++) begin
    drop_count(UPLINK_PORT_BASE + u, DROP_FIFO_OVERFLOW, overflow_after[u]);
    $display("uplink putback: uplink %0d sent %0d broadcasts, %0d dropped at its FIFO", u, flood,
             overflow_after[u] - overflow_before[u]);
    if (overflow_after[u] != overflow_before[u])
      tb_error($sformatf("uplink putback: uplink %0d dropped %0d of %0d frames at its FIFO", u,
                         overflow_after[u] - overflow_before[u], flood));
  end
  total_misses = 0;
  total_aborts = 0;
  wire_aborts  = 0;
  wire_missing = 0;
  for (int i = 0; i < NUM_LINKS; i++) begin
    stat_read(stat_index(i, 17), misses[i]);
    stat_read(stat_index(i, 18), aborts[i]);
    misses[i] -= misses_before[i];
    aborts[i] -= aborts_before[i];
    total_misses += misses[i];
    total_aborts += aborts[i];
    foreach (link_aborted_ids[i][k]) begin
      wire_aborts++;
      if (!egress_start.exists({32'(i), link_aborted_ids[i][k]})) begin
        wire_missing++;
        tb_error($sformatf("uplink putback: frame %0d aborted on link %0d never left it",
                           link_aborted_ids[i][k], i));
      end
    end
    $display("uplink putback: link %0d, %0d window misses, %0d gate aborts, %0d packets aborted on the wire",
             i, misses[i], aborts[i], link_aborted_ids[i].size());
  end
  reg_read(REG_ERR_STATUS, status);
  $display("uplink putback: %0d class 2 frames, %0d put-backs (%0d window misses, %0d gate aborts), %0d aborted packets seen again %0d times, ERR_STATUS %08x",
           class2_frames, total_misses + total_aborts, total_misses, total_aborts, wire_aborts,
           wire_aborts - wire_missing, status);
  if (total_misses + total_aborts == 0) tb_error("uplink putback: no copy was put back");
  if (status[ERR_FIFO_OVERFLOW]) tb_error("uplink putback: ERR_FIFO_OVERFLOW set");
endtask

// Both uplinks carry the same R-tagged 60-byte frames at line rate, as the
// two directions of a ring deliver them, all of one or two streams with
// recovery. The frames go to a listener behind the host port, or with
// +broadcast to every port. Each frame of a stream waits for the update of
// the one before, and neither uplink FIFO may overflow. Which twin passes
// is free, so the frames bypass the model and the scoreboard only takes
// each of them once per port.
task automatic test_uplink_rate_frer();
  localparam int STREAM_BASE = 60;
  localparam int unsigned LENGTH = 60;
  int unsigned     flood;
  int unsigned     streams;
  bit              broadcast;
  mac_t            listener   [2];
  tb_frame         frames     [$];
  logic     [15:0] seq        [2];
  longint unsigned overflow_before [NUM_UPLINKS];
  longint unsigned overflow_after  [NUM_UPLINKS];
  longint unsigned received_before [NUM_UPLINKS];
  longint unsigned received_after  [NUM_UPLINKS];
  longint unsigned no_space_before [NUM_UPLINKS];
  longint unsigned no_space_after  [NUM_UPLINKS];
  int unsigned     delivered  [NUM_PORTS];
  logic     [31:0] status;

  if (!$value$plusargs("flood=%d", flood)) flood = 1500;
  if (!$value$plusargs("streams=%d", streams)) streams = 1;
  broadcast = $test$plusargs("broadcast");
  if (streams < 1 || streams > 2) $fatal(1, "uplink frer: %0d streams, 1 or 2 allowed", streams);
  check_tx_stats = 0;
  learn_stations();

  // One stream per VID, to the host listener or to every port
  for (int s = 0; s < int'(streams); s++) begin
    listener[s] = broadcast ? 48'hFFFF_FFFF_FFFF : 48'h0200_0000_7700 | 48'(s);
    stream_write(STREAM_BASE + s, 0, 1, 1, 8);
    fdb_insert(listener[s], 12'(1 + s),
               broadcast ? port_mask_t'('1) : port_mask_t'(1) << HOST_PORT, broadcast,
               STREAM_BASE + s);
    seq[s] = 16'(rand32());
  end
  for (int u = 0; u < NUM_UPLINKS; u++) begin
    drop_count(UPLINK_PORT_BASE + u, DROP_FIFO_OVERFLOW, overflow_before[u]);
    drop_count(UPLINK_PORT_BASE + u, DROP_NO_SPACE, no_space_before[u]);
    stat_read(stat_index(UPLINK_PORT_BASE + u, STAT_RX_FRAMES), received_before[u]);
  end

  // Twins on both uplinks
  for (int n = 0; n < int'(flood); n++) begin
    tb_frame frame;
    int      s;
    s = n % int'(streams);
    frame = new();
    frame.id = next_id++;
    frame.in_port = UPLINK_PORT_BASE;
    frame.data = insert_rtag(build_frame(listener[s], 48'h0200_0000_6600, 1, 3'd0, 12'(1 + s),
                                         LENGTH, frame.id), seq[s]);
    seq[s]++;
    board.wild[frame.id] = 1;
    frames.push_back(frame);
  end
  fork
    foreach (frames[n]) begin
      while (tx_queue[UPLINK_PORT_BASE].size() > 4) #20;
      tx_queue[UPLINK_PORT_BASE].push_back(frames[n]);
    end
    foreach (frames[n]) begin
      tb_frame twin;
      twin = frames[n].copy();
      twin.in_port = UPLINK_PORT_BASE + 1;
      while (tx_queue[UPLINK_PORT_BASE+1].size() > 4) #20;
      tx_queue[UPLINK_PORT_BASE+1].push_back(twin);
    end
  join
  drain();
  admission_wait_free();

  // Figures
  foreach (delivered[p]) begin
    delivered[p] = 0;
    foreach (frames[n]) if (egress_start.exists({32'(p), frames[n].id})) delivered[p]++;
  end
  for (int u = 0; u < NUM_UPLINKS; u++) begin
    drop_count(UPLINK_PORT_BASE + u, DROP_FIFO_OVERFLOW, overflow_after[u]);
    drop_count(UPLINK_PORT_BASE + u, DROP_NO_SPACE, no_space_after[u]);
    stat_read(stat_index(UPLINK_PORT_BASE + u, STAT_RX_FRAMES), received_after[u]);
    $display("uplink frer: uplink %0d sent %0d frames, %0d received, %0d dropped at its FIFO, %0d cut for space",
             u, flood, received_after[u] - received_before[u],
             overflow_after[u] - overflow_before[u], no_space_after[u] - no_space_before[u]);
  end
  for (int s = 0; s < int'(streams); s++) begin
    longint unsigned counts[4];
    int              index[4] = '{1, 7, 8, 9};
    foreach (index[k]) stat_read('h1000 + 16 * (STREAM_BASE + s) + index[k], counts[k]);
    $display("uplink frer: stream %0d passed %0d, duplicates %0d, rogue %0d, out of order %0d",
             s, counts[0], counts[1], counts[2], counts[3]);
  end
  for (int p = 0; p < NUM_PORTS; p++)
    if (delivered[p] != 0 || p == HOST_PORT)
      $display("uplink frer: port %0d received %0d of %0d sequence numbers", p, delivered[p], flood);
  reg_read(REG_ERR_STATUS, status);
  $display("uplink frer: %0d stream(s), %s, ERR_STATUS %08x", streams,
           broadcast ? "broadcast" : "unicast to the host", status);

  for (int u = 0; u < NUM_UPLINKS; u++)
    if (overflow_after[u] != overflow_before[u])
      tb_error($sformatf("uplink frer: uplink %0d dropped %0d of %0d frames at its FIFO", u,
                         overflow_after[u] - overflow_before[u], flood));
  if (status[ERR_FIFO_OVERFLOW]) tb_error("uplink frer: ERR_FIFO_OVERFLOW set");
  if (!broadcast && delivered[HOST_PORT] != flood)
    tb_error($sformatf("uplink frer: the host received %0d of %0d sequence numbers",
                       delivered[HOST_PORT], flood));
endtask

task automatic run_sched_test(input string name, output bit found);
  found = 1;
  case (name)
    "putback_windows": test_putback_windows();
    "putback_hold": test_putback_hold();
    "putback_open": test_putback_open();
    "putback_link_down": test_putback_link_down();
    "cbs_putback": test_cbs_putback();
    "cbs_abort_charge": test_cbs_abort_charge();
    "uplink_late_counts": test_uplink_late_counts();
    "gate_fit_margin": test_gate_fit_margin();
    "poison_copy_counts": test_poison_copy_counts();
    "uplink_rate_putback": test_uplink_rate_putback();
    "uplink_rate_frer": test_uplink_rate_frer();
    default: found = 0;
  endcase
endtask
