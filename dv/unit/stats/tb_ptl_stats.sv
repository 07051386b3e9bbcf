// Statistics counters against a model: random events, many sources on one
// counter, the hub's source pattern, the window and the high-word latch
module tb;

  timeunit 1ns; timeprecision 1ps;

  import ptl_pkg::*;

  localparam int NUM_DROP_SRC = 3;
  localparam int NUM_COUNT_SRC = 8;
  localparam int STREAMS = 8;
  localparam logic [15:0] STAT_SEL = 16'h1400;
  localparam logic [15:0] STAT_LO = 16'h1404;
  localparam logic [15:0] STAT_HI = 16'h1408;

  logic                                clk;
  logic                                rst_n;
  reg_req_t                            reg_req;
  reg_rsp_t                            reg_rsp;
  logic      [ NUM_DROP_SRC-1:0]       drop_valid;
  drop_evt_t [ NUM_DROP_SRC-1:0]       drop_evt;
  logic      [NUM_COUNT_SRC-1:0]       count_valid;
  logic      [NUM_COUNT_SRC-1:0][15:0] count_index;
  logic      [NUM_COUNT_SRC-1:0][15:0] count_amount;
  logic                                stats_init_done;
  logic                                stats_overflow;

  ptl_stats #(
      .NUM_DROP_SRC (NUM_DROP_SRC),
      .NUM_COUNT_SRC(NUM_COUNT_SRC),
      .STREAMS      (STREAMS)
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
    MODE_HUB
  } mode_e;

  mode_e                            mode;
  logic         [ NUM_DROP_SRC-1:0] drop_active;
  logic         [NUM_COUNT_SRC-1:0] count_active;
  int                               hammer_index       [NUM_COUNT_SRC];
  int                               hammer_drop_port;
  drop_reason_e                     hammer_drop_reason;
  int                               commit_percent;
  int                               dispatch_percent;
  int                               flush_port;
  int                               flush_left;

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

  task automatic add(input int index, input logic [63:0] amount);
    if (!model.exists(index)) model[index] = '0;
    model[index] += amount;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int d = 0; d < NUM_DROP_SRC; d++) begin
        if (drop_valid[d]) begin
          add(64 * int'(drop_evt[d].port) + 32 + int'(drop_evt[d].reason), 1);
          if (drop_evt[d].stream_valid && stream_counter(
                  drop_evt[d].reason
              ) >= 0 && int'(drop_evt[d].stream) < STREAMS)
            add(16'h1000 + 16 * int'(drop_evt[d].stream) + stream_counter(drop_evt[d].reason), 1);
        end
      end
      for (int c = 0; c < NUM_COUNT_SRC; c++) begin
        if (count_valid[c]) add(int'(count_index[c]), 64'(count_amount[c]));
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

  task automatic drive_random();
    for (int d = 0; d < NUM_DROP_SRC; d++) begin
      drop_valid[d] <= drop_active[d] && chance(percent);
      drop_evt[d] <= '{
          reason: drop_reason_e'($urandom_range(NUM_DROP_REASONS - 1)),
          port: port_t'($urandom_range(NUM_PORTS - 1)),
          stream_valid: $urandom_range(1),
          stream: stream_t'($urandom_range(STREAMS + 1))
      };
    end
    for (int c = 0; c < NUM_COUNT_SRC; c++) begin
      count_valid[c]  <= count_active[c] && chance(percent);
      count_index[c]  <= 16'(random_index());
      count_amount[c] <= random_amount();
    end
  endtask

  // Every source on its own counter, often the same one for all
  task automatic drive_hammer();
    for (int d = 0; d < NUM_DROP_SRC; d++) begin
      drop_valid[d] <= chance(percent);
      drop_evt[d] <= '{
          reason: hammer_drop_reason,
          port: port_t'(hammer_drop_port),
          stream_valid: 1'b1,
          stream: stream_t'(1)
      };
    end
    for (int c = 0; c < NUM_COUNT_SRC; c++) begin
      count_valid[c]  <= chance(percent);
      count_index[c]  <= 16'(hammer_index[c]);
      count_amount[c] <= random_amount();
    end
  endtask

  // Sources as the hub wires them: frames and bytes at commit and at
  // dispatch, port events, three ECC counters, and admission, flush and
  // poison drops. A flush drops a run of frames of one port.
  task automatic drive_hub();
    int   commit_port;
    int   dispatch_port;
    logic commit;
    logic dispatch;
    commit_port = $urandom_range(NUM_PORTS - 1);
    dispatch_port = $urandom_range(NUM_PORTS - 1);
    commit = chance(commit_percent);
    dispatch = chance(dispatch_percent);
    count_valid[0] <= commit;
    count_index[0] <= 16'(64 * commit_port);
    count_amount[0] <= 16'd1;
    count_valid[1] <= commit;
    count_index[1] <= 16'(64 * commit_port + 1);
    count_amount[1] <= 16'($urandom_range(60, 1518));
    count_valid[2] <= dispatch;
    count_index[2] <= 16'(64 * dispatch_port + 2);
    count_amount[2] <= 16'd1;
    count_valid[3] <= dispatch;
    count_index[3] <= 16'(64 * dispatch_port + 3);
    count_amount[3] <= 16'($urandom_range(60, 1518));
    count_valid[4] <= chance(20);
    count_index[4] <= 16'(64 * $urandom_range(NUM_PORTS - 1) + $urandom_range(4, 19));
    count_amount[4] <= 16'($urandom_range(1, 3));
    count_valid[5] <= chance(5);
    count_index[5] <= 16'h02C4;
    count_amount[5] <= 16'd1;
    count_valid[6] <= chance(5);
    count_index[6] <= 16'h02CA;
    count_amount[6] <= 16'd1;
    count_valid[7] <= chance(5);
    count_index[7] <= 16'h02CB;
    count_amount[7] <= 16'd1;
    drop_valid[0] <= commit && chance(20);
    drop_evt[0] <= '{
        reason: drop_reason_e'($urandom_range(1, NUM_DROP_REASONS - 1)),
        port: port_t'(commit_port),
        stream_valid: $urandom_range(1),
        stream: stream_t'($urandom_range(STREAMS - 1))
    };
    if (flush_left == 0 && chance(1)) begin
      flush_port = $urandom_range(NUM_PORTS - 1);
      flush_left = $urandom_range(50, 600);
    end
    drop_valid[1] <= flush_left != 0;
    drop_evt[1] <= '{
        reason: DROP_PORT_DOWN,
        port: port_t'(flush_port),
        stream_valid: 1'b0,
        stream: '0
    };
    if (flush_left != 0) flush_left--;
    drop_valid[2] <= chance(2);
    drop_evt[2] <= '{
        reason: DROP_POISON,
        port: port_t'($urandom_range(NUM_PORTS - 1)),
        stream_valid: 1'b0,
        stream: '0
    };
  endtask

  always @(negedge clk) begin
    if (!rst_n || !stats_init_done) begin
      drop_valid  <= '0;
      count_valid <= '0;
    end else begin
      case (mode)
        MODE_HAMMER: drive_hammer();
        MODE_HUB: drive_hub();
        default: drive_random();
      endcase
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
    repeat (80) @(negedge clk);
  endtask

  task automatic expect_no_loss(input string phase);
    if (stats_overflow) begin
      errors++;
      $error("events lost in %s", phase);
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

  // The hub's sources at full commit and dispatch rate, then at random rates
  task automatic hub_rounds(input int rounds);
    flush_left = 0;
    for (int round = 0; round < rounds; round++) begin
      commit_percent   = (round < 2) ? 100 : $urandom_range(30, 100);
      dispatch_percent = (round < 2) ? 100 : $urandom_range(30, 100);
      mode             = MODE_HUB;
      repeat (20000) @(negedge clk);
      expect_no_loss($sformatf("hub round %0d", round));
      check_all();
    end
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
    mode = MODE_RANDOM;
    drop_active = 3'b011;
    count_active = 8'b0000_0011;
    hot_index = 5;
    reg_req = '0;
    rst_n = 1'b0;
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
      hot_index = (round % 2 == 0) ? $urandom_range(16'h2C9) : 16'h1000 + $urandom_range(127);
      percent   = 4 + 3 * round;
      repeat (3000) @(negedge clk);
      if (stats_overflow) begin
        errors++;
        $error("events lost at %0d%% per source", percent);
      end
      check_all();
    end

    // Several sources on one counter in the same and in consecutive cycles
    hammer_rounds(12);

    // Full commit and dispatch rate with every other source of the hub
    hub_rounds(5);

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

    // Flooding every source must be flagged as lost events
    if (stats_overflow) begin
      errors++;
      $error("overflow flagged under normal load");
    end
    percent = 100;
    repeat (200) @(negedge clk);
    percent = 0;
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
