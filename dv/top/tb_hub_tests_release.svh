// Hub top-level tests of credit floors and link-domain resets, included into tb_hub

localparam int FLOOR_BYTES = 1518;
localparam int FLOOR_FRAMES = 3;

// Hold classes of the endpoint links, taken class by class across the links,
// so 34 pairs are classes 0 to 3 of every link and class 4 of links 0 and 1
function automatic logic [7:0] floor_hold_mask(input int link, input int pairs);
  logic [7:0] mask;
  mask = '0;
  for (int k = 0; k < pairs; k++) if (k % NUM_LINKS == link) mask[k/NUM_LINKS] = 1'b1;
  return mask;
endfunction

task automatic floor_set_holds(input int pairs);
  for (int s = 0; s < NUM_LINKS; s++) set_class_mode(s, 8'h00, floor_hold_mask(s, pairs));
  for (int p = UPLINK_PORT_BASE; p < NUM_PORTS; p++) set_class_mode(p, 8'h00, 8'hFF);
endtask

task automatic floor_set_fanout(input int fanout);
  logic [31:0] value;
  for (int c = 0; c < NUM_CLASSES; c++) value[4*c+:4] = 4'(fanout);
  for (int s = 0; s < NUM_LINKS; s++) reg_write(port_reg(s, PORT_FANOUT), value);
endtask

// ERR_CONFIG as the model gives it for the floors just written: set while
// they are past a limit and not again after a clear while they stay there,
// and clear inside the limits
task automatic config_error_follow(input string what);
  logic [31:0] bit_config;
  bit_config = 32'(1) << ERR_CONFIG;
  $display("%s: reservations %0d of %0d cells, descriptor floors %0d of %0d", what,
           model.reserve_sum(), CREDIT_CELL_LIMIT, model.floor_sum(), CREDIT_DESC_LIMIT);
  if (model.settings_outside()) config_error_wait(1, what);
  else #(CONFIG_DETECT_NS);
  reg_write(REG_ERR_STATUS, bit_config);
  config_error_quiet(CONFIG_QUIET_NS, what);
endtask

// Every link domain is reset once the settings are written, so that no
// class holds credit granted while the hold classes were set one link after
// another, when the first of them had larger shares. The capture is then
// cleared of the port-down errors.
task automatic floor_clean_start();
  allowed_errors |= 32'(1 << ERR_PORT_DOWN);
  link_expect_resync = 1;
  link_rst_n = '0;
  #2000;
  link_rst_n = '1;
  wait_ports_up();
  #20_000;
  reg_write(REG_ERR_STATUS, 32'hFFFF_FFFE);
  reg_write(REG_ERR_FIRST, 32'h8000_0000);
endtask

// Long packets on every hold class of the links, to the uplinks, while
// ERR_CONFIG is watched. Each must get its credit and arrive.
task automatic floor_long_packets(input int pairs, input string what);
  bit      done;
  realtime start;
  done  = 0;
  start = $realtime;
  fork
    begin
      for (int n = 0; n < FLOOR_FRAMES; n++)
      for (int k = 0; k < pairs; k++) begin
        int link;
        int target;
        link   = k % NUM_LINKS;
        target = UPLINK_PORT_BASE + (k + n) % NUM_UPLINKS;
        void'(send(make_frame(link, station_mac(target, n % 4), FLOOR_BYTES, 3'(k / NUM_LINKS))));
      end
      drain(400_000);
      done = 1;
    end
    if (!model.settings_outside()) begin
      logic [31:0] status;
      while (!done) begin
        reg_read(REG_ERR_STATUS, status);
        if (status[ERR_CONFIG]) begin
          config_error_unexpected(what);
          break;
        end
        #1000;
      end
    end
  join
  $display("%s: %0d long packets on %0d hold classes through in %0.0f ns, lowest unpromised %0d cells, %0d descriptors",
           what, FLOOR_FRAMES * pairs, pairs, $realtime - start, u_hub.pool_chk.lowest_cells,
           u_hub.pool_chk.lowest_desc);
endtask

// 34 hold classes at fan-out 8 have descriptor floors of 6,528, inside the
// 6,656 the grants may promise, although an equal share of the descriptors
// (104) covers only 13 cells. Reservations of 240 cells then take the cell
// floors to 8,160, past 8,064, and back. Each class holds at most its 24
// cells of credit, which its descriptor ceiling keeps below its reservation,
// so the commitments are the floors throughout. Fan-out 10 last takes the
// descriptor floors to 8,160.
task automatic test_pool_desc_fanout();
  localparam int PAIRS = 34;
  learn_stations();
  floor_set_fanout(8);
  floor_set_holds(PAIRS);
  floor_clean_start();
  config_error_follow("fan-out 8");
  floor_long_packets(PAIRS, "fan-out 8");

  for (int k = 0; k < PAIRS; k++)
    thresh_write(k % NUM_LINKS, k / NUM_LINKS, thresh_value(240, 8), THRESH_EG_RESET);
  config_error_follow("reservations of 240");
  config_error_first("reservations of 240", model.outside_index());
  for (int k = 0; k < PAIRS; k++)
    thresh_write(k % NUM_LINKS, k / NUM_LINKS, THRESH_IN_RESET, THRESH_EG_RESET);
  config_error_follow("reservations of 128");
  floor_long_packets(PAIRS, "reservations of 128");

  reg_write(REG_ERR_FIRST, 32'h8000_0000);
  floor_set_fanout(10);
  config_error_follow("fan-out 10");
  config_error_first("fan-out 10", model.outside_index());
endtask

// Reservations of the first pairs whose floors add up to the given cells:
// every third pair reserves nothing at alpha 1/256, the others share the rest
task automatic floor_reserve(input int pairs, input int unsigned cells);
  int unsigned small_pairs;
  int unsigned large_left;
  small_pairs = 0;
  for (int k = 0; k < pairs; k++) if (k % 3 == 0) small_pairs++;
  large_left = cells - small_pairs * LONG_PACKET_CELLS;
  for (int k = 0; k < pairs; k++) begin
    int unsigned reserve;
    if (k % 3 == 0) begin
      reserve = 0;
    end else begin
      reserve = large_left / (pairs - small_pairs);
      if (k == pairs - 1) reserve = large_left - reserve * (pairs - small_pairs - 1);
    end
    thresh_write(k % NUM_LINKS, k / NUM_LINKS, thresh_value(reserve, 0), THRESH_EG_RESET);
  end
endtask

// 27 hold classes at fan-out 10 (floors 6,480 of 6,656 descriptors, where an
// equal share gives 20 cells) with floors that add up to exactly 8,064 cells.
// A third of the classes reserve nothing and share the pool at alpha 1/256,
// so only their floor of 24 cells brings them credit. With the hub idle one
// cell more of reservation takes the cell floors past the limit, and one
// less brings them back. Long packets then go on every class with uplink
// traffic to the links, with the floors lowered by the 112 credited cells
// that can be between a link's report and their commit, since a class below
// its floor can be granted those cells on top of it.
task automatic test_pool_floor_inside();
  localparam int PAIRS = 27;
  localparam int IN_FLIGHT_CELLS = 112;
  learn_stations();
  uplink_lossy = 1;
  floor_reserve(PAIRS, CREDIT_CELL_LIMIT);
  floor_set_fanout(10);
  floor_set_holds(PAIRS);
  floor_clean_start();
  if (model.reserve_sum() != CREDIT_CELL_LIMIT)
    tb_error($sformatf("floor inside: floors add up to %0d cells, meant %0d", model.reserve_sum(),
                       CREDIT_CELL_LIMIT));
  config_error_follow("floor at the limit");

  thresh_write(1, 0, thresh_value(model.ingress_reserve[1][0] + 1, 0), THRESH_EG_RESET);
  config_error_follow("floor one cell over");
  config_error_first("floor one cell over", model.outside_index());
  thresh_write(1, 0, thresh_value(model.ingress_reserve[1][0] - 1, 0), THRESH_EG_RESET);
  config_error_follow("floor back at the limit");

  floor_reserve(PAIRS, CREDIT_CELL_LIMIT - IN_FLIGHT_CELLS);
  config_error_follow("floor below the limit");
  pool_flood_stop = 0;
  fork
    pool_flood(UPLINK_PORT_BASE, '1);
    pool_flood(UPLINK_PORT_BASE + 1, '1);
    begin
      #30_000;
      pool_flood_stop = 1;
    end
    floor_long_packets(PAIRS, "floor below the limit");
  join
  floor_long_packets(PAIRS, "floor below the limit, idle");
endtask

// Link-domain reset in mid-traffic
localparam int unsigned RESET_CYCLE_NS = 20_000;
localparam int unsigned RESET_HOLD_AT_NS = 7_500;
localparam int unsigned RESET_WINDOW_AT_NS = 8_500;
localparam int unsigned RESET_RELEASE_AT_NS = 10_500;
localparam int RESET_INIT_WAIT_CLOCKS = 2 * 1024;

// Every copy to a port from here on, as the counters give it: sent, every
// drop reason, and link copies with a replaced link frame
task automatic copy_counts(output longint unsigned counts[NUM_PORTS]);
  for (int p = 0; p < NUM_PORTS; p++) begin
    longint unsigned value;
    stat_read(stat_index(p, STAT_TX_FRAMES), counts[p]);
    for (int r = 1; r < NUM_DROP_REASONS; r++) begin
      stat_read(stat_index(p, STAT_DROP_BASE + r), value);
      counts[p] += value;
    end
    stat_read(stat_index(p, STATS_REPLACED_COPIES), value);
    counts[p] += value;
  end
endtask

// Every link runs the same list: preemptable classes 0 to 6 open but for a
// window of express class 7, and a hold from 1 us before the window to its
// end, so preemptable packets in progress at the hold are cut and those
// that cannot end before their gate closes are put back
task automatic reset_gate_lists();
  logic [31:0] data;
  logic [31:0] now_ns;
  for (int s = 0; s < NUM_LINKS; s++) begin
    int bank;
    reg_read(gcl_reg(s, GCL_CTRL), data);
    bank = data[4] ? 0 : 1;
    gcl_entry(s, bank, 0, 8'h7F, 0, RESET_HOLD_AT_NS);
    gcl_entry(s, bank, 1, 8'h7F, 1, RESET_WINDOW_AT_NS - RESET_HOLD_AT_NS);
    gcl_entry(s, bank, 2, 8'h80, 0, RESET_RELEASE_AT_NS - RESET_WINDOW_AT_NS);
    gcl_entry(s, bank, 3, 8'h7F, 2, RESET_CYCLE_NS - RESET_RELEASE_AT_NS);
    reg_write(gcl_reg(s, GCL_ADMIN_LEN), 4);
    reg_write(gcl_reg(s, GCL_ADMIN_BASE_NS), 0);
    reg_write(gcl_reg(s, GCL_ADMIN_BASE_SEC), 0);
    reg_write(gcl_reg(s, GCL_ADMIN_CYCLE), RESET_CYCLE_NS);
    reg_write(gcl_reg(s, GCL_GUARD), 0);
  end
  reg_read(REG_TIME_NS, now_ns);
  for (int s = 0; s < NUM_LINKS; s++) begin
    reg_write(gcl_reg(s, GCL_SWAP_NS), now_ns + 40_000);
    reg_write(gcl_reg(s, GCL_SWAP_SEC), 0);
    reg_write(gcl_reg(s, GCL_CTRL), 32'h3);
  end
  for (int s = 0; s < NUM_LINKS; s++) do reg_read(gcl_reg(s, GCL_CTRL), data); while (data[1]);
endtask

// Frames to the links from one port at about 800 Mb/s: hold classes 0 to 5,
// drop class 6 and express class 7 in short frames for its windows
bit reset_traffic_stop = 0;

task automatic reset_count_traffic(input int port);
  while (!reset_traffic_stop) begin
    int          target;
    int          pick;
    int unsigned length;
    logic  [2:0] pcp;
    do target = rand_range(0, NUM_LINKS - 1); while (target == port);
    pick = rand_range(0, 9);
    if (pick < 7) begin
      pcp = 3'(rand_range(0, 5));
      length = rand_range(300, 1500);
    end else if (pick < 8) begin
      pcp = 3'd6;
      length = rand_range(60, 1500);
    end else begin
      pcp = 3'd7;
      length = rand_range(60, 200);
    end
    void'(send(make_frame(port, station_mac(target, rand_range(0, 3)), length, pcp)));
    while (tx_queue[port].size() > 2 && !reset_traffic_stop) #100;
    #(10 * length);
  end
endtask

// Short frames from the host to one link at about 2 Gb/s, so that copies are
// always in flight there
task automatic reset_count_stream(input int link);
  while (!reset_traffic_stop) begin
    logic [2:0] pcp;
    pcp = rand_pct(80) ? 3'(rand_range(0, 5)) : 3'd7;
    void'(send(make_frame(HOST_PORT, station_mac(link, rand_range(0, 3)), rand_range(60, 200), pcp)));
    #800;
  end
endtask

// The pins and the first APB access in the first clock after the reset of
// a link domain ends: idles, then the start of a control block that is an
// init request of epoch 1 without kept state, and the port not yet up
task automatic reset_first_cycle(input int link);
  fork
    begin
      logic [31:0] status;
      bit          error;
      u_apb.access(0, port_reg(link, PORT_STATUS), 0, status, error);
      if (error) tb_error($sformatf("reset link counts: PORT_STATUS of link %0d answered pslverr", link));
      else if (status[0] || status[2:1] == 2'd2)
        tb_error($sformatf("reset link counts: link %0d PORT_STATUS %08x right after its reset", link,
                           status));
    end
    begin
      int          clocks;
      logic [15:0] words  [2];
      clocks = 0;
      forever begin
        @(negedge link_clk[link]);
        if (!(link_tx_k[link] == 2'b11 && link_tx_data[link] == {K_IDLE, K_IDLE})) break;
        clocks++;
        if (clocks > RESET_INIT_WAIT_CLOCKS) break;
      end
      if (clocks > RESET_INIT_WAIT_CLOCKS)
        tb_error($sformatf("reset link counts: link %0d sent only idles for %0d clocks after its reset",
                           link, RESET_INIT_WAIT_CLOCKS));
      else if (!(link_tx_k[link] == 2'b11 && link_tx_data[link] == {K_SCB, K_SCB}))
        tb_error($sformatf("reset link counts: link %0d sent word %04x k %b first after its reset",
                           link, link_tx_data[link], link_tx_k[link]));
      else begin
        link_cb_t body;
        for (int w = 0; w < 2; w++) begin
          @(negedge link_clk[link]);
          words[w] = link_tx_data[link];
        end
        body = link_cb_t'({words[0][7:0], words[0][15:8], words[1][7:0], words[1][15:8]});
        $display("reset link counts: link %0d first block %08x after %0d idle clocks", link, body,
                 clocks);
        if (body.cb_type != CB_INIT || body.flag || body.value[15:12] != 4'd1)
          tb_error($sformatf(
                   "reset link counts: link %0d first block %08x, expected an init of epoch 1 without kept state",
                   link, body));
      end
    end
  join
endtask

// Reset of one link domain in mid-traffic, with the checks of its first
// clock after the reset
task automatic reset_link_domain(input int link);
  realtime released;
  $display("reset link counts: link %0d reset at %0.0f ns", link, $realtime);
  port_disturbed[link] = 1;
  board.make_port_optional(link);
  link_rst_n[link] = 0;
  #(rand_range(1000, 3000));
  link_rst_n[link] = 1;
  released = $realtime;
  reset_first_cycle(link);
  wait_ports_up();
  $display("reset link counts: link %0d up %0.0f ns after its reset ended", link,
           $realtime - released);
  #5000;
  port_disturbed[link] = 0;
endtask

// Traffic to every link from every other port with put-backs, cuts, express
// windows and holds on every link. One link, which sends nothing itself, has
// its domain reset during a put-back and again at a random time. Once
// everything has drained, each port must have counted every copy the model
// sent it exactly once, as sent, as a drop or as a copy with a replaced link
// frame.
task automatic test_reset_link_counts();
  int              link;
  longint unsigned counts_start[NUM_PORTS];
  longint unsigned counts_end  [NUM_PORTS];
  int unsigned     copies_before[NUM_PORTS];
  int unsigned     aborts_before;
  int unsigned     aborts;
  int unsigned     cuts;
  longint unsigned port_down;

  drop_counts_exact = 0;
  check_tx_stats = 0;
  link_expect_resync = 1;
  allowed_errors = 32'(1 << ERR_PORT_DOWN);
  required_errors = 32'(1 << ERR_PORT_DOWN);
  link = rand_range(0, NUM_LINKS - 1);
  for (int p = 0; p < NUM_PORTS; p++) set_class_mode(p, 8'h80, 8'h3F);
  learn_stations();
  reset_gate_lists();
  #40_000;

  copy_counts(counts_start);
  copies_before = model.copies_to;
  aborts_before = link_aborts[link];
  reset_traffic_stop = 0;
  fork
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic int port = p;
      if (port == link) continue;
      fork
        reset_count_traffic(port);
      join_none
    end
    reset_count_stream(link);

    // Reset in or just after the first put-back seen on the link after two
    // gate cycles of traffic, and again at a random time once it is back
    begin
      #(2 * RESET_CYCLE_NS);
      aborts_before = link_aborts[link];
      // Polled, since Verilator evaluates the condition of a wait on a
      // local of a forked block in every time step from time zero, before
      // the block exists
      fork
        while (link_aborts[link] == aborts_before) #1;
        #(10 * RESET_CYCLE_NS);
      join_any
      disable fork;
      if (link_aborts[link] == aborts_before)
        tb_error($sformatf("reset link counts: no put-back on link %0d in ten gate cycles", link));
      #(rand_range(0, 2000));
      reset_link_domain(link);
      #(rand_range(5_000, 25_000));
      reset_link_domain(link);
      #(3 * RESET_CYCLE_NS);
      reset_traffic_stop = 1;
    end
  join
  wait fork;
  drain();
  thresh_wait_empty();
  #20_000;

  copy_counts(counts_end);
  for (int p = 0; p < NUM_PORTS; p++) begin
    int unsigned expected;
    expected = model.copies_to[p] - copies_before[p];
    $display("reset link counts: port %0d counted %0d copies, the model sent %0d", p,
             counts_end[p] - counts_start[p], expected);
    if (counts_end[p] - counts_start[p] != expected)
      tb_error($sformatf("reset link counts: port %0d counted %0d copies as sent or dropped, the model sent %0d",
                         p, counts_end[p] - counts_start[p], expected));
  end
  stat_read(stat_index(link, STAT_DROP_BASE + DROP_PORT_DOWN), port_down);
  $display("reset link counts: link %0d counts %0d port-down drops in all", link, port_down);
  aborts = 0;
  cuts = 0;
  for (int s = 0; s < NUM_LINKS; s++) begin
    aborts += link_aborts[s];
    cuts += link_cuts_seen[s];
  end
  $display("reset link counts: %0d aborted packets and %0d cut link frames seen by the endpoints",
           aborts, cuts);
  if (aborts == 0) tb_error("reset link counts: no packet was put back");
  if (cuts == 0) tb_error("reset link counts: no preemptable packet was cut");
endtask

task automatic run_release_test(input string name, output bit found);
  found = 1;
  case (name)
    "pool_desc_fanout": test_pool_desc_fanout();
    "pool_floor_inside": test_pool_floor_inside();
    "reset_link_counts": test_reset_link_counts();
    default: found = 0;
  endcase
endtask
