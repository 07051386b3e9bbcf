// Thresholds, admission and credit

localparam drop_reason_e THRESH_DROP_REASONS[3] = '{DROP_NO_SPACE, DROP_NO_DESC, DROP_FANOUT};

localparam logic [31:0] THRESH_BAD_COMMANDS[5] = '{
    32'h0000_0058,
    32'h0000_007F,
    32'h0000_FFFF,
    32'h0002_0000,
    32'h0004_0003
};

task automatic thresh_write(input int port, input int tclass, input logic [31:0] ingress,
                            input logic [31:0] egress);
  reg_write(WIN_THRESH + WIN_DATA0, ingress);
  reg_write(WIN_THRESH + WIN_DATA0 + 4, egress);
  window_command(WIN_THRESH, OP_WRITE, thresh_index(port, tclass));
endtask

task automatic thresh_expect(input int port, input int tclass, input logic [31:0] ingress,
                             input logic [31:0] egress, input string what);
  window_command(WIN_THRESH, OP_READ, thresh_index(port, tclass));
  reg_expect(WIN_THRESH + WIN_DATA0, ingress & THRESH_FIELDS, {what, ", ingress"});
  reg_expect(WIN_THRESH + WIN_DATA0 + 4, egress & THRESH_FIELDS, {what, ", egress"});
endtask

task automatic thresh_defaults();
  for (int k = 0; k < THRESH_ENTRIES; k++)
    thresh_write(k / NUM_CLASSES, k % NUM_CLASSES, THRESH_IN_RESET, THRESH_EG_RESET);
endtask

// Drop counters of a few reasons at every port, summed per port
task automatic thresh_drop_counts(output longint unsigned drops[NUM_PORTS]);
  for (int p = 0; p < NUM_PORTS; p++) begin
    drops[p] = 0;
    foreach (THRESH_DROP_REASONS[r]) begin
      longint unsigned value;
      stat_read(stat_index(p, STAT_DROP_BASE + THRESH_DROP_REASONS[r]), value);
      drops[p] += value;
    end
  end
endtask

// Optional copies may still be queued when drain() returns, so we wait
// until every cell is free before counting what was lost
task automatic thresh_wait_empty();
  logic [31:0] cells;
  realtime     start;
  start = $realtime;
  do begin
    #1000;
    reg_read(REG_FREE_CELLS, cells);
  end while (cells[13:0] != NUM_CELLS && $realtime - start < 500_000);
  if (cells[13:0] != NUM_CELLS)
    tb_error($sformatf("thresholds: %0d cells still in use 500 us after the drain",
                       NUM_CELLS - cells[13:0]));
endtask

// Every field of every entry of the thresholds window, its reset value,
// and the commands it refuses
task automatic test_thresh_regs();
  logic [31:0] ingress[THRESH_ENTRIES];
  logic [31:0] egress [THRESH_ENTRIES];
  logic [31:0] status;

  reg_expect(WIN_THRESH + WIN_WSTATUS, 32'h0, "thresholds: WSTATUS after reset");
  for (int k = 0; k < THRESH_ENTRIES; k++)
    thresh_expect(k / NUM_CLASSES, k % NUM_CLASSES, THRESH_IN_RESET, THRESH_EG_RESET,
                  $sformatf("thresholds: entry %0d after reset", k));

  // Walking ones through both fields of both words, then random values, all
  // with the bits outside the fields set at random
  for (int k = 0; k < THRESH_ENTRIES; k++) begin
    ingress[k] = rand32();
    egress[k]  = rand32();
    if (k < 14) ingress[k][13:0] = 14'(1) << k;
    else if (k < 18) ingress[k][19:16] = 4'(1) << (k - 14);
    else if (k < 32) egress[k][13:0] = 14'(1) << (k - 18);
    else if (k < 36) egress[k][19:16] = 4'(1) << (k - 32);
  end
  ingress[THRESH_ENTRIES-2] = '1;
  egress[THRESH_ENTRIES-2]  = '1;
  ingress[THRESH_ENTRIES-1] = '0;
  egress[THRESH_ENTRIES-1]  = '0;
  for (int k = 0; k < THRESH_ENTRIES; k++)
    thresh_write(k / NUM_CLASSES, k % NUM_CLASSES, ingress[k], egress[k]);
  for (int k = THRESH_ENTRIES - 1; k >= 0; k--)
    thresh_expect(k / NUM_CLASSES, k % NUM_CLASSES, ingress[k], egress[k],
                  $sformatf("thresholds: entry %0d", k));

  // The data registers hold their fields only, and keep them across a
  // refused command
  reg_write(WIN_THRESH + WIN_DATA0, 32'hFFFF_FFFF);
  reg_write(WIN_THRESH + WIN_DATA0 + 4, 32'h5A5A_A5A5);
  reg_expect(WIN_THRESH + WIN_DATA0, THRESH_FIELDS, "thresholds: DATA0 written with ones");
  reg_expect(WIN_THRESH + WIN_DATA0 + 4, 32'h5A5A_A5A5 & THRESH_FIELDS,
             "thresholds: DATA1 written");
  for (int d = 2; d < 8; d++)
    reg_expect(WIN_THRESH + WIN_DATA0 + 16'(4 * d), 32'h0, $sformatf("thresholds: DATA%0d", d));
  foreach (THRESH_BAD_COMMANDS[i]) begin
    reg_write(WIN_THRESH + WIN_CMD, THRESH_BAD_COMMANDS[i]);
    reg_read(WIN_THRESH + WIN_WSTATUS, status);
    if (status != 32'h2)
      tb_error($sformatf(
               "thresholds: command %08x leaves WSTATUS %08x, expected an error", THRESH_BAD_COMMANDS[i],
               status));
  end
  reg_expect(WIN_THRESH + WIN_DATA0, THRESH_FIELDS, "thresholds: DATA0 after refused commands");
  reg_expect(WIN_THRESH + WIN_DATA0 + 4, 32'h5A5A_A5A5 & THRESH_FIELDS,
             "thresholds: DATA1 after refused commands");
  thresh_expect(0, 0, ingress[0], egress[0], "thresholds: entry 0 after refused commands");
  reg_expect(WIN_THRESH + WIN_WSTATUS, 32'h0, "thresholds: WSTATUS after a good command");

  // Traffic runs with the reset values again
  thresh_defaults();
  learn_stations();
  unicast_sweep(rand_range(60, 1518));
endtask

// The design review's double-promised credit case. Every endpoint holds
// back its credit returns, so the copies sent to it stay in the buffer. Each
// link then offers a hold class up to its own ingress reservation and a drop
// class whose egress queues have a small reservation and alpha, and the
// uplinks fill most of what is left. The drop class must lose copies as
// DROP_NO_SPACE, counted exactly at its egress port, while no hold-class
// frame is lost with the buffer nearly full.
task automatic test_thresh_hold_drop();
  localparam int HOLD_CLASS = 2;
  localparam int DROP_CLASS = 6;
  localparam int FRAME_BYTES = 1000;
  localparam int HOLD_FRAMES = 48;
  localparam int DROP_EVERY = 3;
  localparam int UPLINK_FRAMES = 85;
  localparam int LINK_RESERVE = 600;
  localparam int UPLINK_RESERVE = 1600;
  localparam int DROP_RESERVE = 16;
  localparam int FULL_FREE_CELLS = 1200;
  tb_frame                drop_frames [$];
  int                     drop_target [$];
  int unsigned            missing     [NUM_PORTS];
  longint unsigned        drops       [NUM_PORTS];
  longint unsigned        value;
  logic            [31:0] data;
  int unsigned            min_free;
  int unsigned            last_free;
  int                     steady;
  realtime                start;

  learn_stations();
  for (int p = 0; p < NUM_LINKS; p++) begin
    set_class_mode(p, 8'(1 << DROP_CLASS), 8'(1 << HOLD_CLASS));
    thresh_write(p, HOLD_CLASS, thresh_value(LINK_RESERVE, 0), THRESH_EG_RESET);
    thresh_write(p, DROP_CLASS, THRESH_IN_RESET, thresh_value(DROP_RESERVE, 0));
  end
  for (int u = UPLINK_PORT_BASE; u < HOST_PORT; u++)
    thresh_write(u, HOLD_CLASS, thresh_value(UPLINK_RESERVE, 0), THRESH_EG_RESET);
  for (int p = 0; p < NUM_LINKS; p++) link_credit_hold[p] = 1;

  // Offer
  for (int u = UPLINK_PORT_BASE; u < HOST_PORT; u++)
    for (int n = 0; n < UPLINK_FRAMES; n++)
    void'(send(make_frame(u, station_mac(n % NUM_LINKS, n % 4), FRAME_BYTES, 3'(HOLD_CLASS))));
  for (int s = 0; s < NUM_LINKS; s++) begin
    for (int n = 0; n < HOLD_FRAMES; n++) begin
      void'(send(make_frame(s, station_mac((s + 1) % NUM_LINKS, n % 4), FRAME_BYTES,
                            3'(HOLD_CLASS))));
      if (n % DROP_EVERY == 0) begin
        tb_frame frame;
        frame = make_frame(s, station_mac((s + 2) % NUM_LINKS, n % 4), FRAME_BYTES,
                           3'(DROP_CLASS));
        void'(send(frame, 1));
        drop_frames.push_back(frame);
        drop_target.push_back((s + 2) % NUM_LINKS);
      end
    end
  end

  // Wait until the buffer stops filling
  min_free = NUM_CELLS;
  last_free = NUM_CELLS;
  steady = 0;
  start = $realtime;
  do begin
    #5000;
    reg_read(REG_FREE_CELLS, data);
    if (data[13:0] < min_free) min_free = data[13:0];
    steady = (data[13:0] == last_free) ? steady + 1 : 0;
    last_free = data[13:0];
  end while (steady < 4 && $realtime - start < 600_000);
  thresh_drop_counts(drops);
  $display("thresholds: buffer settled at %0d free cells (least %0d) after %0.0f ns, %0d drops",
           last_free, min_free, $realtime - start, drops.sum());
  if (min_free >= FULL_FREE_CELLS)
    tb_error($sformatf(
             "thresholds: the buffer kept %0d free cells, not nearly full (under %0d)",
             min_free,
             FULL_FREE_CELLS
             ));

  // Release and drain, then every lost drop-class copy must be counted as
  // no space at its egress port, and nothing else may be lost
  for (int p = 0; p < NUM_LINKS; p++) link_credit_hold[p] = 0;
  drain();
  thresh_wait_empty();
  foreach (missing[p]) missing[p] = 0;
  foreach (drop_frames[i])
    if (!egress_start.exists({32'(drop_target[i]), drop_frames[i].id})) missing[drop_target[i]]++;
  thresh_drop_counts(drops);
  for (int p = 0; p < NUM_PORTS; p++) begin
    stat_read(stat_index(p, STAT_DROP_BASE + DROP_NO_SPACE), value);
    $display("thresholds: port %0d lost %0d drop-class copies, %0d counted as no space", p,
             missing[p], value);
    if (value != missing[p])
      tb_error($sformatf(
               "thresholds: port %0d counts %0d no-space drops for %0d lost copies",
               p,
               value,
               missing[p]
               ));
    if (drops[p] != value)
      tb_error($sformatf(
               "thresholds: port %0d counts %0d descriptor drops", p, drops[p] - value));
    if (p < NUM_LINKS && missing[p] == 0)
      tb_error($sformatf("thresholds: drop class at port %0d lost nothing", p));
  end
endtask

// Thresholds rewritten at random while every port sends unicast frames.
// Classes 0 to 3 are drop classes and 4 to 7 hold classes everywhere. Only
// drop-class copies, uplink frames and host frames may be lost (the host
// sees only the descriptors that the links' grants leave unpromised), and
// each one lost must be counted once by reason. The free lists must be full
// at the end.
task automatic test_thresh_live();
  localparam int FRAMES = 80;
  tb_frame         sent        [$];
  int              sent_target [$];
  longint unsigned drops_start      [NUM_PORTS];
  longint unsigned drops_end       [NUM_PORTS];
  int unsigned     missing;
  int unsigned     writes;
  bit              traffic_done;

  learn_stations();
  uplink_lossy = 1;
  for (int p = 0; p < NUM_PORTS; p++) begin
    set_class_mode(p, 8'h00, 8'hF0);
    for (int c = 0; c < 4; c++)
      thresh_write(p, c, THRESH_IN_RESET, thresh_value(rand_range(0, 64), rand_range(0, 2)));
  end
  thresh_drop_counts(drops_start);

  traffic_done = 0;
  writes = 0;
  fork
    begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        automatic int port = p;
        fork
          for (int n = 0; n < FRAMES; n++) begin
            tb_frame           frame;
            int                target;
            logic        [2:0] pcp;
            target = random_port(port);
            pcp = 3'(rand_range(0, 7));
            frame = make_frame(port, station_mac(target, rand_range(0, 3)), rand_range(60, 1518),
                               pcp);
            void'(send(frame, frame.tclass < 4 || port == HOST_PORT));
            sent.push_back(frame);
            sent_target.push_back(target);
            while (tx_queue[port].size() > 4) #100;
          end
        join_none
      end
      wait fork;
      traffic_done = 1;
    end
    while (!traffic_done) begin
      int k;
      k = rand_range(0, THRESH_ENTRIES - 1);
      thresh_write(k / NUM_CLASSES, k % NUM_CLASSES,
                   thresh_value(rand_range(0, 2000), rand_range(0, 10)),
                   thresh_value(rand_range(0, 200), rand_range(0, 5)));
      writes++;
      #(rand_range(100, 800));
    end
  join

  thresh_defaults();
  drain();
  thresh_wait_empty();
  thresh_drop_counts(drops_end);
  missing = 0;
  foreach (sent[i]) if (!egress_start.exists({32'(sent_target[i]), sent[i].id})) missing++;
  $display("thresholds: %0d entries rewritten under %0d frames, %0d lost, %0d counted", writes,
           sent.size(), missing, drops_end.sum() - drops_start.sum());
  if (drops_end.sum() - drops_start.sum() != missing)
    tb_error($sformatf(
             "thresholds: %0d frames lost and %0d space and descriptor drops counted",
             missing,
             drops_end.sum() - drops_start.sum()
             ));
  if (writes < 50) tb_error($sformatf("thresholds: only %0d entries rewritten", writes));
  if (missing == 0) tb_error("thresholds: no threshold was reached");

  // Reservations written at random to the hold classes can take the cell
  // floors past their limit, which raises ERR_CONFIG
  credit_config_expect("thresholds");
endtask

// The hub's receive space for one class of a link is set below what the
// endpoint grants, so every grant and sync of that class is an over-return
// and is clamped. Short outages of the link then discard copies already
// dispatched to it, and their cells come back as give-backs on top of the
// clamped credit while no grant or sync arrives. The credit window is read
// over and over during each outage, and G minus C must stay within the
// space.
task automatic test_credit_clamp_giveback();
  localparam int TCLASS = 1;
  localparam int HOLDOFF_US = 20;
  localparam int ROUNDS = 6;
  int                     link;
  int                     space;
  int unsigned            reads;
  realtime                went_down;
  realtime                drain_start;
  logic            [31:0] counts;
  longint unsigned        clamps;

  allowed_errors  = 32'(1 << ERR_CREDIT_OVER);
  required_errors = 32'(1 << ERR_PORT_DOWN);
  link_expect_resync = 1;
  link = rand_range(0, NUM_LINKS - 1);
  if (!$value$plusargs("clamp_space=%d", space)) space = 16;
  reads = 0;
  learn_stations();
  reg_write(port_reg(link, PORT_HOLDOFF), HOLDOFF_US);
  window_command(WIN_CREDIT, OP_READ, 8 * link + TCLASS);
  reg_write(WIN_CREDIT + WIN_DATA0, space);
  window_command(WIN_CREDIT, OP_WRITE, 8 * link + TCLASS);
  port_disturbed[link] = 1;

  for (int round = 0; round < ROUNDS; round++) begin
    for (int n = 0; n < 24; n++)
      void'(send(make_frame(UPLINK_PORT_BASE, station_mac(link, n % 4),
                            rand_range(1, 8) * CELL_BYTES, 3'(TCLASS))));
    #(rand_range(2000, 6000));
    link_pcs_up[link] = 0;
    went_down = $realtime;
    while ($realtime - went_down < HOLDOFF_US * 1000 / 4) begin
      window_command(WIN_CREDIT, OP_READ, 8 * link + TCLASS);
      reg_read(WIN_CREDIT + WIN_DATA0 + 4, counts);
      reads++;
      if (16'(counts[15:0] - counts[31:16]) > 16'(space))
        tb_error($sformatf(
                 "credit: link %0d class %0d holds %0d cells of credit during an outage, space %0d",
                 link,
                 TCLASS,
                 16'(counts[15:0] - counts[31:16]),
                 space
                 ));
    end
    link_pcs_up[link] = 1;
    wait_ports_up();
  end
  drain();

  // Copies to a disturbed link are optional, so drain() does not wait for
  // the link's backlog. We wait for the buffer to empty before the checks.
  drain_start = $realtime;
  do begin
    #1000;
    reg_read(REG_FREE_DESC, counts);
  end while (counts[13:0] != NUM_DESC && $realtime - drain_start < 1_000_000);

  stat_read(stat_index(link, STAT_CREDIT_CLAMPS), clamps);
  window_command(WIN_CREDIT, OP_READ, 8 * link + TCLASS);
  reg_read(WIN_CREDIT + WIN_DATA0 + 4, counts);
  $display("credit: link %0d class %0d clamped %0d times, G %0d C %0d, space %0d, %0d reads", link,
           TCLASS, clamps, counts[15:0], counts[31:16], space, reads);
  if (clamps == 0) tb_error($sformatf("credit: no clamp counted on link %0d", link));
  if (16'(counts[15:0] - counts[31:16]) > 16'(space))
    tb_error($sformatf(
             "credit: link %0d class %0d holds %0d cells of credit, space %0d",
             link,
             TCLASS,
             16'(counts[15:0] - counts[31:16]),
             space
             ));
endtask

// A link down past its hold-off is taken out of the lookup result, so
// frames to its stations are dropped as routeless at their ingress port and
// nothing more is queued to it and flushed
task automatic test_port_down_lookup();
  localparam int unsigned HOLDOFF_US = 20;
  localparam int unsigned FRAMES = 8;
  int                     link;
  int                     sender;
  longint unsigned        route_before;
  longint unsigned        route_after;
  longint unsigned        down_before;
  longint unsigned        down_after;
  logic            [31:0] status;
  realtime                went_down;
  drop_counts_exact = 0;
  allowed_errors = 32'(1 << ERR_PORT_DOWN);
  link_expect_resync = 1;
  link = rand_range(0, NUM_LINKS - 1);
  sender = random_port(link);
  learn_stations();
  reg_write(port_reg(link, PORT_HOLDOFF), HOLDOFF_US);

  // Down until the flush
  link_pcs_up[link] = 0;
  went_down = $realtime;
  do begin
    #1000;
    reg_read(port_reg(link, PORT_STATUS), status);
  end while (!status[6] && $realtime - went_down < HOLDOFF_US * 1000 + 20_000);
  if (!status[6])
    tb_error($sformatf("port down: link %0d not flushed %0.0f ns after it went down", link,
                       $realtime - went_down));

  // Frames to the link's stations while it stays down
  stat_read(stat_index(sender, STAT_DROP_BASE + DROP_NO_ROUTE), route_before);
  stat_read(stat_index(link, STAT_DROP_BASE + DROP_PORT_DOWN), down_before);
  for (int n = 0; n < FRAMES; n++)
    void'(send(make_frame(sender, station_mac(link, n % 4), rand_range(60, 1518), 3'd1)));
  board.make_egress_optional(link);

  // Eight long frames from an endpoint take up to 39 us on its link, so we
  // wait for the sender to finish before giving the lookup its 20 us
  while (!tx_idle(sender)) #1000;
  #20_000;
  stat_read(stat_index(sender, STAT_DROP_BASE + DROP_NO_ROUTE), route_after);
  stat_read(stat_index(link, STAT_DROP_BASE + DROP_PORT_DOWN), down_after);
  $display("port down: %0d frames from port %0d to link %0d, %0d routeless, %0d port-down drops",
           FRAMES, sender, link, route_after - route_before, down_after - down_before);
  if (route_after - route_before != FRAMES)
    tb_error($sformatf("port down: %0d routeless drops at port %0d for %0d frames",
                       route_after - route_before, sender, FRAMES));
  if (down_after != down_before)
    tb_error($sformatf("port down: %0d copies queued to link %0d and flushed",
                       down_after - down_before, link));

  // Up again, the link takes copies
  link_pcs_up[link] = 1;
  wait_ports_up();
  drain();
  for (int n = 0; n < 4; n++)
    void'(send(make_frame(random_port(link), station_mac(link, n), rand_range(60, 1518), 3'd1)));
  drain();
endtask

// Multicast frames from uplink 8 to links 0 and 3 in a drop class. Link 0
// holds its credit back, so its queue of the class fills to a low egress
// threshold and every later frame loses its link 0 copy for space while its
// link 3 copy is admitted. Admission steps through the destinations in port
// order, so each of these frames starts with a drop step. Every link 3 copy
// must leave in order, and every lost link 0 copy must be counted as no space.
task automatic test_admit_first_dropped();
  localparam int DROP_CLASS = 7;
  localparam int FRAMES = 40;
  localparam int FRAME_BYTES = 1000;
  localparam int QUEUE_RESERVE = 16;
  localparam int MIN_DROPPED = 16;
  localparam int NEAR_LINK = 0;
  localparam int FAR_LINK = 3;
  tb_frame         frames  [$];
  mac_t            group;
  mac_t            wide_group;
  longint unsigned counted;
  int unsigned     lost;
  int unsigned     far_seen;

  learn_stations();
  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'h00, 8'h3F);
  thresh_write(NEAR_LINK, DROP_CLASS, THRESH_IN_RESET, thresh_value(QUEUE_RESERVE, 0));
  group = group_mac(1);
  fdb_insert(group, 12'd1, port_mask_t'((1 << NEAR_LINK) | (1 << FAR_LINK)), 0);
  wide_group = group_mac(2);
  fdb_insert(wide_group, 12'd1, port_mask_t'(8'hFF & ~(1 << NEAR_LINK)), 0);
  link_credit_hold[NEAR_LINK] = 1;
  port_disturbed[NEAR_LINK]   = 1;

  // A short frame to every other link behind each one starts with an admit
  // step, and its copies fill the enqueue buffer if its first copy is held
  for (int n = 0; n < FRAMES; n++) begin
    tb_frame frame;
    frame = make_frame(UPLINK_PORT_BASE, group, FRAME_BYTES, 3'(DROP_CLASS));
    void'(send(frame));
    frames.push_back(frame);
    void'(send(make_frame(UPLINK_PORT_BASE, wide_group, 60, 3'(DROP_CLASS))));
  end

  // Link 3 must receive everything while link 0 is still held
  drain();

  link_credit_hold[NEAR_LINK] = 0;
  drain();
  thresh_wait_empty();
  port_disturbed[NEAR_LINK] = 0;

  lost = 0;
  far_seen = 0;
  foreach (frames[i]) begin
    if (!egress_start.exists({32'(NEAR_LINK), frames[i].id})) lost++;
    if (egress_start.exists({32'(FAR_LINK), frames[i].id})) far_seen++;
  end
  stat_read(stat_index(NEAR_LINK, STAT_DROP_BASE + DROP_NO_SPACE), counted);
  $display("admit: link %0d lost %0d of %0d copies, %0d counted as no space, link %0d sent %0d",
           NEAR_LINK, lost, FRAMES, counted, FAR_LINK, far_seen);
  if (lost < MIN_DROPPED)
    tb_error($sformatf("admit: only %0d frames lost their first copy, at least %0d needed", lost,
                       MIN_DROPPED));
  if (counted != lost)
    tb_error($sformatf("admit: %0d no-space drops counted for %0d lost copies", counted, lost));
  if (far_seen != FRAMES)
    tb_error($sformatf("admit: link %0d sent %0d of %0d copies", FAR_LINK, far_seen, FRAMES));
  thresh_write(NEAR_LINK, DROP_CLASS, THRESH_IN_RESET, THRESH_EG_RESET);
endtask

task automatic run_credit_test(input string name, output bit found);
  found = 1;
  case (name)
    "thresh_regs": test_thresh_regs();
    "thresh_hold_drop": test_thresh_hold_drop();
    "thresh_live": test_thresh_live();
    "credit_clamp_giveback": test_credit_clamp_giveback();
    "port_down_lookup": test_port_down_lookup();
    "admit_first_dropped": test_admit_first_dropped();
    default: found = 0;
  endcase
endtask
