// Statistics counters against a model: random events, many sources on one
// counter, the hub's source pattern, a drop storm, exact reads of drop
// counters, the window and the high-word latch
module tb;

  timeunit 1ns; timeprecision 1ps;

  import ptl_pkg::*;

  localparam int NUM_DROP_SRC = 4;
  localparam int NUM_COUNT_SRC = 7;
  localparam logic [NUM_COUNT_SRC-1:0] COUNT_WAITS = 7'b111_1100;
  localparam int STREAMS = 8;
  localparam logic [15:0] STAT_SEL = 16'h1400;
  localparam logic [15:0] STAT_LO = 16'h1404;
  localparam logic [15:0] STAT_HI = 16'h1408;

  // Drop sources in the order of the hub
  localparam int DROP_ADMIT = 0;
  localparam int DROP_QUEUES = 1;
  localparam int DROP_EGRESS = 2;
  localparam int DROP_SCHED = 3;

  // A waiting source whose stage and queue are full needs one pop, which the
  // round robin of its bank grants within a few slots away from lanes 0 and 1
  localparam int WAIT_LIMIT = 32;

  logic                                clk;
  logic                                rst_n;
  reg_req_t                            reg_req;
  reg_rsp_t                            reg_rsp;
  logic      [ NUM_DROP_SRC-1:0]       drop_valid;
  drop_evt_t [ NUM_DROP_SRC-1:0]       drop_evt;
  logic      [NUM_COUNT_SRC-1:0]       count_valid;
  logic      [NUM_COUNT_SRC-1:0][15:0] count_index;
  logic      [NUM_COUNT_SRC-1:0][15:0] count_amount;
  logic      [NUM_COUNT_SRC-1:0]       count_ready;
  logic                                stats_init_done;
  logic                                stats_overflow;

  ptl_stats #(
      .NUM_DROP_SRC (NUM_DROP_SRC),
      .NUM_COUNT_SRC(NUM_COUNT_SRC),
      .STREAMS      (STREAMS),
      .COUNT_WAITS  (COUNT_WAITS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_req        (reg_req),
      .reg_rsp        (reg_rsp),
      .drop_valid     (drop_valid),
      .drop_evt       (drop_evt),
      .count_valid    (count_valid),
      .count_index    (count_index),
      .count_amount   (count_amount),
      .count_ready    (count_ready),
      .stats_init_done(stats_init_done),
      .stats_overflow (stats_overflow)
  );

  initial begin
    clk = 1'b0;
    forever #1.5625ns clk = ~clk;
  end

  // Model of every counter, written from the specification's index map
  logic [63:0] model     [int];
  int          errors;
  int          hot_index;
  int          percent;

  // Stimulus modes and the sources each drives
  typedef enum int {
    MODE_RANDOM,
    MODE_HAMMER,
    MODE_HUB,
    MODE_STORM,
    MODE_EXACT,
    MODE_FLOOD
  } mode_e;

  mode_e                                  mode;
  logic         [ NUM_DROP_SRC-1:0]       drop_active;
  logic         [NUM_COUNT_SRC-1:0]       count_active;
  int                                     hammer_index       [NUM_COUNT_SRC];
  int                                     hammer_drop_port;
  drop_reason_e                           hammer_drop_reason;
  int                                     commit_percent;
  int                                     event_percent;
  int                                     stall_percent;
  int                                     flush_port;
  int                                     flush_left;
  int                                     storm_step;
  int                                     exact_port;

  // Next events of every source, before the waiting sources hold theirs
  logic         [ NUM_DROP_SRC-1:0]       next_drop_valid;
  drop_evt_t    [ NUM_DROP_SRC-1:0]       next_drop_evt;
  logic         [NUM_COUNT_SRC-1:0]       next_count_valid;
  logic         [NUM_COUNT_SRC-1:0][15:0] next_count_index;
  logic         [NUM_COUNT_SRC-1:0][15:0] next_count_amount;
  logic         [NUM_COUNT_SRC-1:0]       count_taken;

  // Longest time a waiting source was held, and what a read saw when it took
  // its bank slot
  int                                     wait_run           [NUM_COUNT_SRC];
  int                                     wait_max           [NUM_COUNT_SRC];
  logic         [             63:0]       picked_value;
  logic                                   picked_both;
  int                                     flush_max;

  function automatic int stream_counter(input drop_reason_e reason);
    case (reason)
      DROP_FILTER: return 2;
      DROP_GATE: return 3;
      DROP_SDU: return 4;
      DROP_METER: return 5;
      DROP_DUPLICATE: return 6 + 1;
      DROP_ROGUE: return 8;
      DROP_OUT_OF_ORDER: return 9;
      default: return -1;
    endcase
  endfunction

  function automatic int drop_index(input int port, input drop_reason_e reason);
    return 64 * port + 32 + int'(reason);
  endfunction

  task automatic add(input int index, input logic [63:0] amount);
    if (!model.exists(index)) model[index] = '0;
    model[index] += amount;
  endtask

  // Events are counted at the clock edge that takes them. A window read
  // covers every event before the cycle it takes its bank slot.
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.read_taken) begin
        picked_value = model.exists(int'(dut.select_index)) ? model[int'(dut.select_index)] : '0;
        picked_both = dut.drops.flush_valid && dut.drops.flush_addr == dut.select_half &&
            dut.drops.peek_amount > 15'(dut.drops.flush_amount);
      end
      if (dut.drops.flush_valid && int'(dut.drops.flush_amount) > flush_max)
        flush_max = int'(dut.drops.flush_amount);
      for (int d = 0; d < NUM_DROP_SRC; d++) begin
        if (drop_valid[d]) begin
          add(drop_index(int'(drop_evt[d].port), drop_evt[d].reason), 1);
          if (drop_evt[d].stream_valid && stream_counter(
                  drop_evt[d].reason
              ) >= 0 && int'(drop_evt[d].stream) < STREAMS)
            add(16'h1000 + 16 * int'(drop_evt[d].stream) + stream_counter(drop_evt[d].reason), 1);
        end
      end
      for (int c = 0; c < NUM_COUNT_SRC; c++) begin
        count_taken[c] = count_valid[c] && count_ready[c];
        if (count_taken[c]) add(int'(count_index[c]), 64'(count_amount[c]));
        if (count_valid[c] && !count_ready[c]) begin
          wait_run[c]++;
          if (wait_run[c] > wait_max[c]) wait_max[c] = wait_run[c];
        end else begin
          wait_run[c] = 0;
        end
      end
    end
  end

  // Random events at the current rate, some on one hot counter
  function automatic int random_index();
    int pick;
    pick = $urandom_range(9);
    if (pick < 3) return hot_index;
    if (pick < 7) return $urandom_range(16'h2C9);
    return 16'h1000 + $urandom_range(16 * STREAMS - 1);
  endfunction

  function automatic logic [15:0] random_amount();
    return ($urandom_range(3) == 0) ? 16'hFFFF : 16'($urandom_range(1600));
  endfunction

  function automatic logic chance(input int percent_value);
    return $urandom_range(99) < percent_value;
  endfunction

  function automatic drop_evt_t drop_event(input int port, input drop_reason_e reason,
                                           input logic stream_valid, input int stream);
    drop_evt_t value;
    value.reason       = reason;
    value.port         = port_t'(port);
    value.stream_valid = stream_valid;
    value.stream       = stream_t'(stream);
    return value;
  endfunction

  // Reasons of admission, copy drops most often
  function automatic drop_reason_e admit_reason();
    drop_reason_e reason;
    int pick;
    pick = $urandom_range(2);
    if (chance(80)) begin
      case (pick)
        0: return DROP_NO_DESC;
        1: return DROP_NO_SPACE;
        default: return DROP_FANOUT;
      endcase
    end
    do begin
      reason = drop_reason_e'($urandom_range(1, NUM_DROP_REASONS - 1));
    end while (reason inside {DROP_LATE, DROP_PORT_DOWN, DROP_POISON});
    return reason;
  endfunction

  task automatic drive_random();
    for (int d = 0; d < NUM_DROP_SRC; d++) begin
      int port;
      int reason;
      int stream;
      port = $urandom_range(NUM_PORTS - 1);
      reason = $urandom_range(1, NUM_DROP_REASONS - 1);
      stream = $urandom_range(STREAMS + 1);
      next_drop_valid[d] = drop_active[d] && chance(percent);
      next_drop_evt[d] = drop_event(port, drop_reason_e'(reason), chance(50), stream);
    end
    for (int c = 0; c < NUM_COUNT_SRC; c++) begin
      next_count_valid[c]  = count_active[c] && chance(percent);
      next_count_index[c]  = 16'(random_index());
      next_count_amount[c] = random_amount();
    end
  endtask

  // Every source on its own counter, often the same one for all
  task automatic drive_hammer();
    for (int d = 0; d < NUM_DROP_SRC; d++) begin
      next_drop_valid[d] = chance(percent);
      next_drop_evt[d]   = drop_event(hammer_drop_port, hammer_drop_reason, 1'b1, 1);
    end
    for (int c = 0; c < NUM_COUNT_SRC; c++) begin
      next_count_valid[c]  = chance(percent);
      next_count_index[c]  = 16'(hammer_index[c]);
      next_count_amount[c] = random_amount();
    end
  endtask

  // Counts that the ports send: sent frames and bytes, errors and link
  // counters, and the host's truncated frames
  function automatic int port_event_index();
    int port;
    int pick;
    int counter;
    port = $urandom_range(NUM_PORTS - 1);
    pick = $urandom_range(3);
    counter = $urandom_range(4, 20);
    case (pick)
      0: return 64 * port + 2;
      1: return 64 * port + 3;
      2: return 64 * port + counter;
      default: return drop_index(port, DROP_TRUNCATED);
    endcase
  endfunction

  function automatic int sampler_index();
    int indices[9] = '{'h2C4, 'h2C8, 'h2C9, 'h2CA, 'h2CB, 'h2CC, 'h2CD, 'h2CE, 'h2C4};
    return indices[$urandom_range(8)];
  endfunction

  function automatic int stream_count_index();
    int offsets[6] = '{0, 1, 6, 10, 11, 12};
    return 16'h1000 + 16 * $urandom_range(STREAMS - 1) + offsets[$urandom_range(5)];
  endfunction

  task automatic drive_waiting(input int rate);
    next_count_valid[2] = chance(rate);
    next_count_index[2] = 16'(port_event_index());
    next_count_amount[2] = 16'($urandom_range(1, 1600));
    next_count_valid[3] = chance(rate);
    next_count_index[3] = 16'(stream_count_index());
    next_count_amount[3] = 16'($urandom_range(1, 3));
    next_count_valid[4] = chance(rate);
    next_count_index[4] = 16'(sampler_index());
    next_count_amount[4] = 16'($urandom_range(1, 20));
    next_count_valid[5] = chance(rate);
    next_count_index[5] = 16'(64 * $urandom_range(NUM_LINKS - 1) + STATS_CREDIT_CLAMPS);
    next_count_amount[5] = 16'd1;
    next_count_valid[6] = chance(rate);
    next_count_index[6] = 16'(drop_index($urandom_range(NUM_PORTS - 1),
                                         $urandom_range(1) ? DROP_PORT_DOWN : DROP_POISON));
    next_count_amount[6] = 16'($urandom_range(1, 16'hFFFF));
  endtask

  // Sources as the hub wires them. A flush drops a run of frames of one port.
  task automatic drive_hub();
    int   commit_port;
    logic commit;
    commit_port = $urandom_range(NUM_PORTS - 1);
    commit = chance(commit_percent);
    next_count_valid[0] = commit;
    next_count_index[0] = 16'(64 * commit_port);
    next_count_amount[0] = 16'd1;
    next_count_valid[1] = commit;
    next_count_index[1] = 16'(64 * commit_port + 1);
    next_count_amount[1] = 16'($urandom_range(60, 1518));
    drive_waiting(event_percent);
    next_count_valid[4] = chance(5);
    next_count_index[4] = 16'(chance(50) ? 16'h2C0 + $urandom_range(1) : sampler_index());
    next_drop_valid[DROP_ADMIT] = commit && chance(20);
    next_drop_evt[DROP_ADMIT] =
        drop_event(commit_port, admit_reason(), $urandom_range(1), $urandom_range(STREAMS - 1));
    if (flush_left == 0 && chance(1)) begin
      flush_port = $urandom_range(NUM_PORTS - 1);
      flush_left = $urandom_range(50, 600);
    end
    next_drop_valid[DROP_QUEUES] = flush_left != 0;
    next_drop_evt[DROP_QUEUES]   = drop_event(flush_port, DROP_PORT_DOWN, 1'b0, 0);
    if (flush_left != 0) flush_left--;
    next_drop_valid[DROP_EGRESS] = chance(2);
    next_drop_evt[DROP_EGRESS] = drop_event($urandom_range(NUM_PORTS - 1), DROP_POISON, 1'b0, 0);
    next_drop_valid[DROP_SCHED] = chance(2);
    next_drop_evt[DROP_SCHED] = drop_event($urandom_range(NUM_PORTS - 1), DROP_LATE, 1'b0, 0);
  endtask

  // Every drop source every cycle, admission cycling over ten ports, commits
  // every cycle on alternating ports and the waiting sources at full rate
  task automatic drive_storm();
    storm_step++;
    next_count_valid[0]  = 1'b1;
    next_count_index[0]  = 16'(64 * (storm_step % 2));
    next_count_amount[0] = 16'd1;
    next_count_valid[1]  = 1'b1;
    next_count_index[1]  = 16'(64 * (storm_step % 2) + 1);
    next_count_amount[1] = 16'($urandom_range(60, 1518));
    drive_waiting(100);
    next_drop_valid = '1;
    next_drop_evt[DROP_ADMIT] =
        drop_event(storm_step % 10, admit_reason(), chance(20), $urandom_range(STREAMS - 1));
    next_drop_evt[DROP_QUEUES] = drop_event($urandom_range(NUM_PORTS - 1), DROP_PORT_DOWN, 1'b0, 0);
    next_drop_evt[DROP_EGRESS] = drop_event($urandom_range(NUM_PORTS - 1), DROP_POISON, 1'b0, 0);
    next_drop_evt[DROP_SCHED] = drop_event($urandom_range(NUM_PORTS - 1), DROP_LATE, 1'b0, 0);
  endtask

  // One late-drop counter every cycle and a second counter of its port half
  // the time, so that the flush register often holds the first, while copy
  // losses and port events crowd the drop bank
  task automatic drive_exact();
    drive_waiting(100);
    next_drop_valid[DROP_SCHED] = 1'b1;
    next_drop_evt[DROP_SCHED]   = drop_event(exact_port, DROP_LATE, 1'b0, 0);
    next_drop_valid[DROP_ADMIT] = chance(50);
    next_drop_evt[DROP_ADMIT]   = drop_event(exact_port, DROP_NO_DESC, 1'b0, 0);
  endtask

  // Stream drops from every drop source every cycle, each to a stream of its
  // own, overrun the stream bank
  task automatic drive_flood();
    for (int d = 0; d < NUM_DROP_SRC; d++) begin
      next_drop_valid[d] = 1'b1;
      next_drop_evt[d]   = drop_event(d, DROP_METER, 1'b1, (storm_step + d) % STREAMS);
    end
    storm_step++;
  endtask

  always @(negedge clk) begin
    if (!rst_n || !stats_init_done) begin
      drop_valid  <= '0;
      count_valid <= '0;
    end else begin
      next_drop_valid  = '0;
      next_count_valid = '0;
      case (mode)
        MODE_HAMMER: drive_hammer();
        MODE_HUB: drive_hub();
        MODE_STORM: drive_storm();
        MODE_EXACT: drive_exact();
        MODE_FLOOD: drive_flood();
        default: drive_random();
      endcase
      drop_valid <= next_drop_valid;
      drop_evt   <= next_drop_evt;
      for (int c = 0; c < NUM_COUNT_SRC; c++) begin
        if (!COUNT_WAITS[c] || !count_valid[c] || count_taken[c]) begin
          if (COUNT_WAITS[c] && chance(stall_percent)) begin
            count_valid[c] <= 1'b0;
          end else begin
            count_valid[c]  <= next_count_valid[c];
            count_index[c]  <= next_count_index[c];
            count_amount[c] <= next_count_amount[c];
          end
        end
      end
    end
  end

  task automatic access (input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                         output logic [31:0] rdata);
    @(negedge clk);
    reg_req = '{valid: 1'b1, write: write, addr: addr, wdata: wdata, wstrb: 4'hF};
    @(negedge clk);
    reg_req = '0;
    for (int wait_cycles = 0; !reg_rsp.ack; wait_cycles++) begin
      if (wait_cycles > 40000) $fatal(1, "no response at %h", addr);
      @(negedge clk);
    end
    if (reg_rsp.err) begin
      errors++;
      $error("access to %h answered with an error", addr);
    end
    rdata = reg_rsp.rdata;
  endtask

  task automatic access_unlisted(input logic [15:0] addr);
    @(negedge clk);
    reg_req = '{valid: 1'b1, write: 1'b0, addr: addr, wdata: '0, wstrb: 4'hF};
    @(negedge clk);
    reg_req = '0;
    while (!reg_rsp.ack) @(negedge clk);
    if (!reg_rsp.err) begin
      errors++;
      $error("unlisted address %h answered without error", addr);
    end
  endtask

  task automatic read_counter(input int index, output logic [63:0] value);
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] unused;
    access (1'b1, STAT_SEL, 32'(index), unused);
    access (1'b0, STAT_LO, '0, low);
    access (1'b0, STAT_HI, '0, high);
    value = {high, low};
  endtask

  task automatic quiesce();
    percent = 0;
    mode = MODE_RANDOM;
    repeat (400) @(negedge clk);
  endtask

  task automatic expect_no_loss(input string phase);
    if (stats_overflow) begin
      errors++;
      $error("events lost in %s", phase);
    end
  endtask

  task automatic clear_waits();
    foreach (wait_max[c]) wait_max[c] = 0;
  endtask

  task automatic report_waits(input string phase, input logic bounded);
    for (int c = 0; c < NUM_COUNT_SRC; c++) begin
      if (COUNT_WAITS[c]) begin
        $display("%s: source %0d waited at most %0d cycles", phase, c, wait_max[c]);
        if (bounded && wait_max[c] > WAIT_LIMIT) begin
          errors++;
          $error("source %0d waited %0d cycles in %s, over %0d", c, wait_max[c], phase, WAIT_LIMIT);
        end
      end
    end
  endtask

  // All count sources on one counter, then split over two, in every lane
  task automatic hammer_rounds(input int rounds);
    for (int round = 0; round < rounds; round++) begin
      int first;
      int second;
      first = (round % 3 == 0) ? 64 * $urandom_range(NUM_PORTS - 1) + $urandom_range(3) :
          $urandom_range(16'h2C9);
      second = (round % 2 == 0) ? first + 1 : 16'h1000 + $urandom_range(16 * STREAMS - 1);
      for (int c = 0; c < NUM_COUNT_SRC; c++) begin
        hammer_index[c] = (round % 4 == 3 && c % 2 == 1) ? second : first;
      end
      hammer_drop_port   = $urandom_range(NUM_PORTS - 1);
      hammer_drop_reason = drop_reason_e'($urandom_range(1, NUM_DROP_REASONS - 1));
      percent            = (round % 2 == 0) ? 100 : $urandom_range(20, 90);
      mode               = MODE_HAMMER;
      repeat (4000) @(negedge clk);
      expect_no_loss($sformatf("hammer round %0d", round));
      check_all();
    end
  endtask

  // The hub's sources at full commit rate, then at random rates
  task automatic hub_rounds(input int rounds);
    flush_left = 0;
    for (int round = 0; round < rounds; round++) begin
      commit_percent = (round < 2) ? 100 : $urandom_range(30, 100);
      event_percent  = (round < 2) ? 50 : $urandom_range(5, 100);
      mode           = MODE_HUB;
      clear_waits();
      repeat (20000) @(negedge clk);
      report_waits($sformatf("hub round %0d", round), 1'b0);
      expect_no_loss($sformatf("hub round %0d", round));
      check_all();
    end
  endtask

  // Reads of drop counters that only the drop sources count are exact at the
  // cycle the read takes its slot. Other counters may still have counts in
  // staging, so they read at most the model.
  task automatic storm_reads(input int cycles);
    int reads;
    int stop;
    logic [63:0] value;
    stop  = storm_step + cycles;
    reads = 0;
    while (storm_step < stop) begin
      int index;
      drop_reason_e reason;
      if (chance(75)) begin
        do begin
          reason = drop_reason_e'($urandom_range(1, NUM_DROP_REASONS - 1));
        end while (reason inside {DROP_TRUNCATED, DROP_PORT_DOWN, DROP_POISON});
        index = drop_index($urandom_range(NUM_PORTS - 1), reason);
      end else begin
        index = 64 * $urandom_range(NUM_PORTS - 1) + $urandom_range(2, 31);
      end
      read_counter(index, value);
      reads++;
      if (index % 64 >= 32 ? value !== picked_value : value > picked_value) begin
        errors++;
        if (errors < 10)
          $error(
              "counter %h read %h during the storm, %h when the read was taken",
              index,
              value,
              picked_value
          );
      end
    end
    $display("drop storm: %0d reads in %0d cycles", reads, cycles);
  endtask

  task automatic storm_round(input int cycles);
    storm_step    = 0;
    stall_percent = 10;
    mode          = MODE_STORM;
    flush_max     = 0;
    clear_waits();
    storm_reads(cycles);
    $display("drop storm: largest flush %0d", flush_max);
    report_waits("drop storm", 1'b1);
    expect_no_loss("drop storm");
    stall_percent = 0;
    check_all();
  endtask

  // A read of one drop counter while its accumulator holds counts and its
  // flush register waits for the drop bank
  task automatic exact_reads(input int wanted);
    logic [63:0] value;
    int seen;
    int reads;
    exact_port = $urandom_range(NUM_PORTS - 1);
    mode       = MODE_EXACT;
    seen       = 0;
    for (reads = 0; reads < 4 * wanted && seen < wanted; reads++) begin
      read_counter(drop_index(exact_port, DROP_LATE), value);
      if (picked_both) seen++;
      if (value !== picked_value) begin
        errors++;
        if (errors < 10)
          $error(
              "late drops of port %0d read %h, %h when the read was taken",
              exact_port,
              value,
              picked_value
          );
      end
    end
    $display("exact reads: %0d of %0d met both the accumulator and the flush register", seen,
             reads);
    if (seen < wanted) begin
      errors++;
      $error("only %0d reads met both the accumulator and the flush register", seen);
    end
    expect_no_loss("exact reads");
    check_all();
  endtask

  // Every touched counter and a few untouched ones, read with auto-increment
  task automatic check_all();
    logic [31:0] unused;
    logic [31:0] low;
    logic [31:0] high;
    logic [63:0] want;
    quiesce();
    foreach (model[index]) begin
      read_counter(index, {high, low});
      if ({high, low} !== model[index]) begin
        errors++;
        if (errors < 10)
          $error("counter %h reads %h, expected %h", index, {high, low}, model[index]);
      end
    end
    access (1'b1, STAT_SEL, 32'h8000_0100, unused);
    for (int index = 16'h100; index < 16'h140; index++) begin
      access (1'b0, STAT_LO, '0, low);
      access (1'b0, STAT_HI, '0, high);
      want = model.exists(index) ? model[index] : '0;
      if ({high, low} !== want) begin
        errors++;
        if (errors < 10)
          $error("auto-increment read of %h: %h, expected %h", index, {high, low}, want);
      end
    end
  endtask

  initial begin
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] unused;
    logic [63:0] value;
    errors = 0;
    percent = 0;
    stall_percent = 0;
    mode = MODE_RANDOM;
    drop_active = '1;
    count_active = '1;
    hot_index = 5;
    count_taken = '0;
    flush_max = 0;
    foreach (wait_run[c]) wait_run[c] = 0;
    clear_waits();
    reg_req = '0;
    rst_n   = 1'b0;
    #10ns;
    @(negedge clk) rst_n = 1'b1;

    // An access in the first cycle after reset waits for the clear sweep
    access (1'b1, STAT_SEL, 32'h0000_0007, unused);
    access (1'b0, STAT_LO, '0, low);
    if (low !== '0 || !stats_init_done) begin
      errors++;
      $error("counter not clear after reset");
    end
    access_unlisted(16'h140C);

    // Traffic rounds at rising rates with a different hot counter each
    for (int round = 0; round < 6; round++) begin
      hot_index     = (round % 2 == 0) ? $urandom_range(16'h2C9) : 16'h1000 + $urandom_range(127);
      percent       = 4 + 3 * round;
      stall_percent = 10 * (round % 3);
      repeat (3000) @(negedge clk);
      expect_no_loss($sformatf("random round at %0d%% per source", percent));
      check_all();
    end
    stall_percent = 0;

    // Several sources on one counter in the same and in consecutive cycles
    hammer_rounds(12);

    // Full commit rate with every other source of the hub
    hub_rounds(5);

    // Drop storm, then exact reads of a counter with counts on its way
    storm_round(24000);
    exact_reads(200);

    // The high word read after a carry still matches the low word read before it
    hot_index = 16'h2C3;
    model.delete();
    rst_n = 1'b0;
    @(negedge clk) rst_n = 1'b1;
    wait (stats_init_done);
    force count_index[0] = 16'h2C3;
    force count_amount[0] = 16'hFFFF;
    force count_valid[0] = 1'b1;
    repeat (65536) @(negedge clk);
    release count_valid[0];
    release count_index[0];
    release count_amount[0];
    quiesce();
    access (1'b1, STAT_SEL, 32'h0000_02C3, unused);
    access (1'b0, STAT_LO, '0, low);
    value = model[16'h2C3];
    force count_index[0] = 16'h2C3;
    force count_amount[0] = 16'hFFFF;
    force count_valid[0] = 1'b1;
    repeat (4) @(negedge clk);
    release count_valid[0];
    release count_index[0];
    release count_amount[0];
    quiesce();
    access (1'b0, STAT_HI, '0, high);
    if ({high, low} !== value || model[16'h2C3][63:32] == value[63:32]) begin
      errors++;
      $error("latched read %h, expected %h before the carry to %h", {high, low}, value,
             model[16'h2C3]);
    end

    // Flooding the sources that cannot wait must be flagged as lost events.
    // The checker's own assertion is turned off for this step alone.
    expect_no_loss("the carry test");
    $assertoff(0, dut.stats_chk.no_loss);
    storm_step = 0;
    mode = MODE_FLOOD;
    repeat (200) @(negedge clk);
    mode = MODE_RANDOM;
    if (!stats_overflow) begin
      errors++;
      $error("overflow not flagged");
    end

    if (errors == 0) begin
      $display("PASS tb_ptl_stats");
    end
    $finish;
  end

endmodule
