// Shared pool against the credit promise

localparam logic [7:0] POOL_HOLD_CLASSES = 8'h0F;
localparam int POOL_FRAME_BYTES = 1500;
localparam int POOL_BURST_FRAMES = 4;
localparam int POOL_HOST_FRAMES = 8;

// Uplink frames fill whatever the endpoints were not promised, since their
// ingress threshold is reservation 0 with alpha 128. Classes 0 to 3 are hold
// classes at every port, so no copy of them is dropped for space at egress.
localparam logic [31:0] POOL_UPLINK_THRESH = 32'h000F_0000;

// The credit manager checks the commitments every cycle. We give ERR_CONFIG
// 1.2 us from the completed write to show in ERR_STATUS, and watch for one
// that should not come for ten times that.
localparam real CONFIG_DETECT_NS = 1200.0;
localparam real CONFIG_QUIET_NS = 12_000.0;

bit pool_flood_stop = 0;
tb_frame pool_frames[$];
int pool_targets[$];

task automatic pool_setup();
  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'h00, POOL_HOLD_CLASSES);
  for (int u = UPLINK_PORT_BASE; u < HOST_PORT; u++)
    for (int c = 0; c < NUM_CLASSES; c++) thresh_write(u, c, POOL_UPLINK_THRESH, THRESH_EG_RESET);
endtask

function automatic void pool_send(input tb_frame frame, input int target, input bit optional);
  void'(send(frame, optional));
  pool_frames.push_back(frame);
  pool_targets.push_back(target);
endfunction

// ERR_CONFIG as the model gives it from the settings written so far:
// required after floors past their limits, allowed after a write that
// raised a floor while other hold classes may have held credit above theirs,
// and otherwise never
task automatic credit_config_expect(input string what);
  logic [31:0] bit_config;
  realtime     outside;
  bit_config = 32'(1) << ERR_CONFIG;
  outside = model.outside_for($realtime);
  required_errors &= ~bit_config;
  allowed_errors &= ~bit_config;
  if (outside >= CONFIG_DETECT_NS) required_errors |= bit_config;
  else if (model.outside_seen || model.raised_under_credit) allowed_errors |= bit_config;
  $display("%s: reservations %0d of %0d cells, descriptor floors %0d of %0d now, past them for %0.0f ns at most, ERR_CONFIG %s",
           what, model.reserve_sum(), CREDIT_CELL_LIMIT, model.floor_sum(), CREDIT_DESC_LIMIT,
           outside, required_errors & bit_config ? "required" :
           allowed_errors & bit_config ? "allowed" : "not allowed");
endtask

// ERR_CONFIG set or clear within the detection time
task automatic config_error_wait(input bit expected, input string what);
  logic    [31:0] status;
  realtime        start;
  start = $realtime;
  do reg_read(REG_ERR_STATUS, status);
  while (status[ERR_CONFIG] != expected && $realtime - start < CONFIG_DETECT_NS);
  if (status[ERR_CONFIG] != expected)
    tb_error($sformatf("%s: ERR_CONFIG %s %0.0f ns after the write", what,
                       expected ? "still clear" : "set", CONFIG_DETECT_NS));
endtask

// An ERR_CONFIG that the settings do not call for, with its capture
task automatic config_error_unexpected(input string what);
  logic [31:0] first;
  logic [31:0] first_index;
  reg_read(REG_ERR_FIRST, first);
  reg_read(REG_ERR_FIRST_INDEX, first_index);
  tb_error($sformatf(
           "%s: ERR_CONFIG set inside the guaranteed settings (reservations %0d, descriptor floors %0d), ERR_FIRST %08x, ERR_FIRST_INDEX %08x",
           what, model.reserve_sum(), model.floor_sum(), first, first_index));
endtask

// ERR_CONFIG stays clear for the given time
task automatic config_error_quiet(input realtime span_ns, input string what);
  logic    [31:0] status;
  realtime        start;
  start = $realtime;
  do begin
    reg_read(REG_ERR_STATUS, status);
    if (status[ERR_CONFIG]) begin
      config_error_unexpected(what);
      break;
    end
    #200;
  end while ($realtime - start < span_ns);
endtask

// The first error captured is ERR_CONFIG of port 0, whose index has bit 0
// for the cell commitments, bit 1 for the descriptor commitments and bit 2
// for a hold class at fan-out 0. The index must be one of the given bits.
task automatic config_error_first(input string what, input logic [15:0] index_bits);
  logic [31:0] first;
  logic [31:0] first_index;
  reg_read(REG_ERR_FIRST, first);
  reg_read(REG_ERR_FIRST_INDEX, first_index);
  if (!first[31] || first[4:0] != ERR_CONFIG || first[11:8] != 4'd0 ||
      first_index[15:0] == 16'h0 || (first_index[15:0] & ~index_bits) != 16'h0)
    tb_error($sformatf(
             "%s: ERR_FIRST reads %08x and ERR_FIRST_INDEX %08x, expected the credit configuration error of port 0 with index within %0x",
             what, first, first_index, index_bits));
endtask

// Every drop counted so far, over all ports and reasons. The counts of the
// last call stay in pool_drop_counts.
longint unsigned pool_drop_counts[NUM_PORTS][NUM_DROP_REASONS];

task automatic pool_drop_total(output longint unsigned total);
  total = 0;
  for (int p = 0; p < NUM_PORTS; p++)
    for (int r = 1; r < NUM_DROP_REASONS; r++) begin
      stat_read(stat_index(p, STAT_DROP_BASE + r), pool_drop_counts[p][r]);
      total += pool_drop_counts[p][r];
    end
endtask

task automatic pool_uplink_space_drops(output longint unsigned total);
  total = 0;
  for (int u = UPLINK_PORT_BASE; u < HOST_PORT; u++) begin
    longint unsigned value;
    stat_read(stat_index(u, STAT_DROP_BASE + DROP_NO_SPACE), value);
    total += value;
  end
endtask

// Full-size uplink frames to the stations of the given links
task automatic pool_flood(input int port, input logic [NUM_LINKS-1:0] targets);
  int n;
  n = 0;
  while (!pool_flood_stop && !traffic_stop) begin
    int target;
    do target = rand_range(0, NUM_LINKS - 1); while (!targets[target]);
    pool_send(make_frame(port, station_mac(target, n % 4), POOL_FRAME_BYTES, 3'd0), target, 1);
    n++;
    while (tx_queue[port].size() > 2 && !pool_flood_stop && !traffic_stop) #100;
  end
endtask

// Wait until the uplinks are dropped for space and the free cells have
// stopped falling
task automatic pool_wait_floor(input longint unsigned drops_before);
  logic            [31:0] cells;
  longint unsigned        drops;
  int unsigned            last;
  int                     steady;
  realtime                start;
  last   = NUM_CELLS;
  steady = 0;
  drops  = drops_before;
  start  = $realtime;
  do begin
    #2000;
    reg_read(REG_FREE_CELLS, cells);
    steady = (cells[13:0] >= last - 24) ? steady + 1 : 0;
    last   = cells[13:0];
    if (steady >= 3) pool_uplink_space_drops(drops);
  end while ((steady < 3 || drops == drops_before) && $realtime - start < 500_000);
  $display("pool: %0d free cells, %0d uplink frames dropped for space after %0.0f ns", last,
           drops - drops_before, $realtime - start);
  if (drops == drops_before) tb_error("pool: the uplinks were never dropped for space");
endtask

// Every endpoint sends its hold classes, the uplinks and the host send too,
// all in the same instant. The link frames go to other held links, so each
// takes its promised cells and keeps them.
task automatic pool_burst(input bit optional);
  for (int s = 0; s < NUM_LINKS; s++)
    for (int n = 0; n < POOL_BURST_FRAMES; n++)
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int target;
        if (!POOL_HOLD_CLASSES[c]) continue;
        target = (s + 1 + n) % NUM_LINKS;
        pool_send(make_frame(s, station_mac(target, c), POOL_FRAME_BYTES, 3'(c)), target, optional);
      end
  for (int u = UPLINK_PORT_BASE; u < HOST_PORT; u++) begin
    int target;
    target = rand_range(0, NUM_LINKS - 1);
    pool_send(make_frame(u, station_mac(target, 0), POOL_FRAME_BYTES, 3'd0), target, 1);
  end
  for (int n = 0; n < POOL_HOST_FRAMES; n++) begin
    int target;
    target = n % NUM_LINKS;
    pool_send(make_frame(HOST_PORT, station_mac(target, 1), POOL_FRAME_BYTES, 3'd1), target, 1);
  end
endtask

task automatic pool_wait_links_sent(input realtime give_up_ns);
  realtime start;
  bit      busy;
  start = $realtime;
  do begin
    #1000;
    busy = 0;
    for (int s = 0; s < NUM_LINKS; s++) if (tx_queue[s].size() != 0) busy = 1;
  end while (busy && $realtime - start < give_up_ns);
  if (busy) tb_error("pool: the endpoints still hold frames they could not send");
endtask

// A lost frame must be counted as a drop, once. Every frame here is unicast
// to a learned station, so one copy is one frame.
task automatic pool_check_losses(input longint unsigned drops_before);
  longint unsigned drops_after;
  int unsigned     missing;
  int unsigned     missing_links;
  int unsigned     missing_by_port[NUM_PORTS];
  longint unsigned counts_before  [NUM_PORTS] [NUM_DROP_REASONS];
  thresh_wait_empty();
  counts_before = pool_drop_counts;
  pool_drop_total(drops_after);
  for (int p = 0; p < NUM_PORTS; p++)
    for (int r = 1; r < NUM_DROP_REASONS; r++) begin
      drop_reason_e reason;
      reason = drop_reason_e'(r);
      if (pool_drop_counts[p][r] != counts_before[p][r])
        $display(
            "pool: port %0d counted %0d drops as %s",
            p,
            pool_drop_counts[p][r] - counts_before[p][r],
            reason.name()
        );
    end
  missing = 0;
  foreach (missing_by_port[p]) missing_by_port[p] = 0;
  foreach (pool_frames[i]) begin
    if (!egress_start.exists({32'(pool_targets[i]), pool_frames[i].id})) begin
      missing++;
      missing_by_port[pool_frames[i].in_port]++;
    end
  end
  // Summed by hand, because Verilator takes no method call on an array slice
  missing_links = 0;
  for (int p = 0; p < NUM_LINKS; p++) missing_links += missing_by_port[p];
  $display("pool: %0d frames, %0d lost (links %0d, uplinks %0d, host %0d), %0d drops counted",
           pool_frames.size(), missing, missing_links,
           missing_by_port[UPLINK_PORT_BASE] + missing_by_port[UPLINK_PORT_BASE+1],
           missing_by_port[HOST_PORT], drops_after - drops_before);
  if (drops_after - drops_before != missing)
    tb_error($sformatf(
             "pool: %0d frames lost and %0d drops counted", missing, drops_after - drops_before));
endtask

// Pool filled by the uplinks, then every port at once
task automatic pool_fill_and_burst(input bit optional);
  longint unsigned space_drops;
  pool_uplink_space_drops(space_drops);
  for (int s = 0; s < NUM_LINKS; s++) link_credit_hold[s] = 1;
  pool_flood_stop = 0;
  fork
    pool_flood(UPLINK_PORT_BASE, '1);
    pool_flood(UPLINK_PORT_BASE + 1, '1);
    begin
      pool_wait_floor(space_drops);
      pool_burst(optional);
      pool_wait_links_sent(400_000);
      #20_000;
      pool_flood_stop = 1;
    end
  join
endtask

task automatic pool_release();
  for (int s = 0; s < NUM_LINKS; s++) link_credit_hold[s] = 0;
  drain();
endtask

// Every port starts a reception in the same instant while the unpromised
// pool is empty. The credited frames must find their cells, and the others
// must be held or dropped and counted.
task automatic test_pool_burst();
  longint unsigned drops_before;
  uplink_lossy = 1;
  pool_setup();
  learn_stations();
  pool_drop_total(drops_before);
  pool_fill_and_burst(0);
  pool_release();
  pool_check_losses(drops_before);
endtask

// Endpoints send their hold classes to the uplinks, which free cells and so
// bring new grants all the time, while the uplinks take cells at the margin
// for copies to four held links. Grants, takes and frees then meet in the
// same cycles in every combination.
task automatic pool_churn(input int unsigned frames);
  for (int s = 0; s < NUM_LINKS; s++) begin
    automatic int sender = s;
    fork
      for (int n = 0; n < frames; n++) begin
        int target;
        int tclass;
        target = UPLINK_PORT_BASE + rand_range(0, NUM_UPLINKS - 1);
        do tclass = rand_range(0, NUM_CLASSES - 1); while (!POOL_HOLD_CLASSES[tclass]);
        pool_send(make_frame(
                  sender, station_mac(target, rand_range(0, 3)), rand_range(60, 1518), 3'(tclass)),
                  target, 0);
        while (tx_queue[sender].size() > 4) #100;
      end
    join_none
  end
  wait fork;
endtask

task automatic pool_churn_with_flood(input int unsigned frames);
  longint unsigned space_drops;
  pool_uplink_space_drops(space_drops);
  for (int s = 0; s < NUM_LINKS / 2; s++) link_credit_hold[s] = 1;
  pool_flood_stop = 0;
  fork
    pool_flood(UPLINK_PORT_BASE, 8'h0F);
    pool_flood(UPLINK_PORT_BASE + 1, 8'h0F);
    begin
      pool_wait_floor(space_drops);
      pool_churn(frames);
      pool_flood_stop = 1;
    end
  join
endtask

task automatic test_pool_grant_pop();
  longint unsigned drops_before;
  uplink_lossy = 1;
  pool_setup();
  learn_stations();
  pool_drop_total(drops_before);
  pool_churn_with_flood(test_frames);
  pool_release();
  pool_check_losses(drops_before);
endtask

// The same churn while the ingress pairs of the hold classes and of the
// uplinks are rewritten at random
task automatic test_pool_thresh_live();
  longint unsigned drops_before;
  int unsigned     writes;
  bit              churn_done;
  uplink_lossy = 1;
  pool_setup();
  learn_stations();
  pool_drop_total(drops_before);
  churn_done = 0;
  writes = 0;
  fork
    begin
      pool_churn_with_flood(test_frames);
      churn_done = 1;
    end
    while (!churn_done) begin
      int port;
      int tclass;
      port = rand_range(0, HOST_PORT - 1);
      do begin
        tclass = rand_range(0, NUM_CLASSES - 1);
      end while (port < NUM_LINKS && !POOL_HOLD_CLASSES[tclass]);
      thresh_write(port, tclass, thresh_value(rand_range(0, 2000), rand_range(0, 15)),
                   THRESH_EG_RESET);
      writes++;
      #(rand_range(200, 2000));
    end
  join
  $display("pool: %0d ingress pairs rewritten", writes);
  if (writes < 20) tb_error($sformatf("pool: only %0d ingress pairs rewritten", writes));
  pool_release();
  pool_check_losses(drops_before);

  // Nothing else raises an error here, so a required ERR_CONFIG is the
  // first. The reservations take the cell commitments past their limit, and
  // the hold classes set one link after another may have taken the
  // descriptor commitments past theirs before.
  credit_config_expect("pool");
  if (required_errors[ERR_CONFIG]) config_error_first("pool", 16'h3);
endtask

// A core reset in the middle of a burst at an empty pool, then the same
// again from the state after the init sweep
task automatic test_pool_reset_core();
  longint unsigned drops_before;
  longint unsigned space_drops;
  drop_counts_exact = 0;
  check_tx_stats = 0;
  link_expect_resync = 1;
  allowed_errors = 32'(1 << ERR_PORT_DOWN);
  uplink_lossy = 1;
  pool_setup();
  learn_stations();
  pool_uplink_space_drops(space_drops);
  for (int s = 0; s < NUM_LINKS; s++) link_credit_hold[s] = 1;
  pool_flood_stop = 0;
  fork
    pool_flood(UPLINK_PORT_BASE, '1);
    pool_flood(UPLINK_PORT_BASE + 1, '1);
    begin
      pool_wait_floor(space_drops);
      pool_burst(1);
      #(rand_range(1000, 8000));
      for (int s = 0; s < NUM_LINKS; s++) link_credit_hold[s] = 0;
      reset_one(RESET_CORE, 0);
    end
  join

  // Learned entries are gone, so copies still in flight may flood
  drain();
  board.make_all_optional();
  for (int p = 0; p < NUM_PORTS; p++) port_disturbed[p] = 0;
  traffic_stop = 0;
  thresh_wait_empty();

  // Registers are back at their reset values
  pool_frames.delete();
  pool_targets.delete();
  pool_setup();
  learn_stations();
  pool_drop_total(drops_before);
  pool_fill_and_burst(0);
  pool_release();
  pool_check_losses(drops_before);
endtask

// Credit window of one (link, class), keeping the receive space
task automatic pool_credit_window(input int link, input int tclass, input int cells);
  window_command(WIN_CREDIT, OP_READ, 8 * link + tclass);
  reg_write(WIN_CREDIT + WIN_DATA0 + 12, 32'(cells));
  window_command(WIN_CREDIT, OP_WRITE, 8 * link + tclass);
endtask

// Every link's hold classes have taken their credit. Their fan-out is then
// doubled under traffic, which must not promise more descriptors than are
// free.
task automatic test_pool_fanout_write();
  learn_stations();
  pool_setup();
  #20_000;
  for (int s = 0; s < NUM_LINKS; s++) reg_write(port_reg(s, PORT_FANOUT), 32'h4444_4444);
  pool_churn(test_frames);
  drain();
  for (int s = 0; s < NUM_LINKS; s++) reg_write(port_reg(s, PORT_FANOUT), 32'h2222_2222);
  unicast_sweep(rand_range(60, 1518));
endtask

// A drop class whose endpoint sits on a credit window of 200 cells is made a
// hold class on every link while the uplinks hold the pool at its floor
task automatic test_pool_mode_write();
  localparam int DROP_CLASS = 6;
  longint unsigned drops_before;
  longint unsigned space_drops;
  uplink_lossy = 1;
  // The window credit still outstanding at the mode write becomes part of the
  // new hold classes' commitments, which with the idle credit of the other
  // hold classes passes the cell limit, so ERR_CONFIG may rise
  allowed_errors |= 32'(1) << ERR_CONFIG;
  pool_setup();
  for (int s = 0; s < NUM_LINKS; s++) pool_credit_window(s, DROP_CLASS, 200);
  learn_stations();
  pool_drop_total(drops_before);
  pool_uplink_space_drops(space_drops);
  for (int s = 0; s < NUM_LINKS; s++) link_credit_hold[s] = 1;
  pool_flood_stop = 0;
  fork
    pool_flood(UPLINK_PORT_BASE, '1);
    pool_flood(UPLINK_PORT_BASE + 1, '1);
    begin
      pool_wait_floor(space_drops);
      for (int s = 0; s < NUM_LINKS; s++)
      set_class_mode(s, 8'h00, POOL_HOLD_CLASSES | 8'(1 << DROP_CLASS));
      #20_000;
      pool_burst(0);
      pool_wait_links_sent(400_000);
      pool_flood_stop = 1;
    end
  join
  pool_release();
  pool_check_losses(drops_before);
endtask

// Links 1 to 7 keep their returns back and send their whole credit as
// 60-byte frames to a group of all links, 7 copies each against a promise of
// 2. Link 0 then sends single copies within its own promise, and none of
// them may be lost.
task automatic test_pool_overfanout();
  localparam int GROUP = 3;
  localparam int GROUP_FRAMES = 300;
  localparam int OWN_FRAMES = 40;
  int unsigned senders_done;
  realtime     start;
  learn_stations();
  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'h00, 8'h3F);
  fdb_insert(group_mac(GROUP), 12'd1, port_mask_t'(8'hFF), 1);
  for (int s = 1; s < NUM_LINKS; s++) link_credit_hold[s] = 1;
  senders_done = 0;
  #20_000;

  for (int s = 1; s < NUM_LINKS; s++) begin
    automatic int sender = s;
    fork
      begin
        for (int n = 0; n < GROUP_FRAMES; n++) begin
          void'(send(make_frame(sender, group_mac(GROUP), 60, 3'(n % 6)), 1));
          while (tx_queue[sender].size() > 4) #100;
        end
        senders_done++;
      end
    join_none
  end
  #60_000;
  for (int n = 0; n < OWN_FRAMES; n++)
    void'(send(make_frame(0, station_mac(UPLINK_PORT_BASE, n % 4), 60, 3'(n % 6))));
  start = $realtime;
  while (senders_done < NUM_LINKS - 1 && $realtime - start < 300_000) #1000;
  #20_000;
  for (int s = 1; s < NUM_LINKS; s++) link_credit_hold[s] = 0;
  drain();
  thresh_wait_empty();
endtask

// With the pool at its floor and nothing freed, each link sends a frame of
// a drop class and then one of a hold class, both to the uplinks. The
// credited frame must get through while the floor lasts, whatever happens
// to the one ahead of it.
task automatic test_pool_drop_head();
  localparam int DROP_CLASS = 6;
  localparam int HOLD_CLASS = 0;
  longint unsigned drops_before;
  longint unsigned space_drops;
  tb_frame         credited     [$];
  realtime         start;
  int unsigned     arrived;
  uplink_lossy = 1;
  pool_setup();
  learn_stations();
  pool_drop_total(drops_before);
  pool_uplink_space_drops(space_drops);
  for (int s = 0; s < NUM_LINKS; s++) link_credit_hold[s] = 1;
  pool_flood_stop = 0;
  fork
    pool_flood(UPLINK_PORT_BASE, '1);
    pool_flood(UPLINK_PORT_BASE + 1, '1);
    begin
      pool_wait_floor(space_drops);
      for (int s = 0; s < NUM_LINKS; s++) begin
        tb_frame frame;
        pool_send(make_frame(s, station_mac(UPLINK_PORT_BASE, 0), POOL_FRAME_BYTES, 3'(DROP_CLASS)),
                  UPLINK_PORT_BASE, 1);
        frame =
            make_frame(s, station_mac(UPLINK_PORT_BASE + 1, 0), POOL_FRAME_BYTES, 3'(HOLD_CLASS));
        pool_send(frame, UPLINK_PORT_BASE + 1, 0);
        credited.push_back(frame);
      end
      start = $realtime;
      do begin
        #1000;
        arrived = 0;
        foreach (credited[i])
        if (egress_start.exists({32'(UPLINK_PORT_BASE + 1), credited[i].id})) arrived++;
      end while (arrived < credited.size() && $realtime - start < 50_000);
      $display("pool: %0d of %0d credited frames through in %0.0f ns at the floor", arrived,
               credited.size(), $realtime - start);
      if (arrived < credited.size())
        tb_error($sformatf(
                 "pool: %0d credited frames still waiting 50 us after they were sent",
                 credited.size() - arrived
                 ));
      pool_flood_stop = 1;
    end
  join
  pool_release();
  pool_check_losses(drops_before);
endtask

task automatic run_pool_test(input string name, output bit found);
  found = 1;
  case (name)
    "pool_burst": test_pool_burst();
    "pool_grant_pop": test_pool_grant_pop();
    "pool_thresh_live": test_pool_thresh_live();
    "pool_reset_core": test_pool_reset_core();
    "pool_fanout_write": test_pool_fanout_write();
    "pool_mode_write": test_pool_mode_write();
    "pool_overfanout": test_pool_overfanout();
    "pool_drop_head": test_pool_drop_head();
    default: found = 0;
  endcase
endtask
