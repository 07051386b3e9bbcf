// Port-down count of copies lost in a reset of a port domain, against a model
// that follows every copy: directed cases from the specification's example
// and its edge table, then random traffic with resets on every port
module tb;

  timeunit 1ns; timeprecision 1ps;

  import ptl_pkg::*;

  localparam int unsigned NUM = NUM_PORTS;

  localparam logic [7:0] CODE_SENT = 8'(STATS_TX_FRAMES);
  localparam logic [7:0] CODE_BYTES = 8'(STATS_TX_BYTES);
  localparam logic [7:0] CODE_NAKS = 8'(STATS_NAKS_SENT);
  localparam logic [7:0] CODE_REPLACED = 8'(STATS_REPLACED_COPIES);
  localparam logic [7:0] CODE_PORT_DOWN = 8'(STATS_DROP_BASE + DROP_PORT_DOWN);
  localparam logic [7:0] CODE_LATE = 8'(STATS_DROP_BASE + DROP_LATE);

  logic                  clk;
  logic                  rst_n;
  logic      [  NUM-1:0] port_down;
  logic      [  NUM-1:0] putback_kept;
  logic      [  NUM-1:0] stat_valid;
  port_evt_t [  NUM-1:0] stat_evt;
  logic      [  NUM-1:0] report_valid;
  port_evt_t [  NUM-1:0] report_evt;
  logic      [2*NUM-1:0] egress_handed;
  logic      [2*NUM-1:0] egress_poisoned;
  logic      [2*NUM-1:0] egress_dropped;
  logic      [2*NUM-1:0] egress_poison_open;
  logic      [2*NUM-1:0] egress_poison_dropped;
  logic                  count_valid;
  logic      [     15:0] count_index;
  logic      [     15:0] count_amount;
  logic                  count_ready;

  ptl_link_loss #(
      .NUM(NUM)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .port_down              (port_down),
      .putback_kept           (putback_kept),
      .stat_valid             (stat_valid),
      .stat_evt               (stat_evt),
      .report_valid           (report_valid),
      .report_evt             (report_evt),
      .egress_handed          (egress_handed),
      .egress_poisoned        (egress_poisoned),
      .egress_dropped         (egress_dropped),
      .egress_poison_open     (egress_poison_open),
      .egress_poison_dropped  (egress_poison_dropped),
      .loss_stats_count_valid (count_valid),
      .loss_stats_count_index (count_index),
      .loss_stats_count_amount(count_amount),
      .loss_stats_count_ready (count_ready)
  );

  initial begin
    clk = 1'b0;
    forever #1.5625ns clk = ~clk;
  end

  // Model of one link. Express copies wait for the link's count, preemptable
  // ones first for their report. The link adds counted copies to a lane and
  // sends the lane as one count event.
  int     errors;
  int     express_open   [NUM];
  int     pre_unreported [NUM];
  int     uncounted      [NUM];
  int     lane           [NUM];
  bit     episode        [NUM];
  longint expected       [NUM];
  longint counted        [NUM];
  longint poison_expected[NUM];
  longint poison_counted [NUM];

  // The statistics hold counts back in random stretches, a few of them long
  int     low_left;
  int     long_stretches;

  initial begin
    low_left       = 0;
    long_stretches = 0;
    count_ready    = 1'b1;
    forever begin
      @(negedge clk);
      if (low_left != 0) begin
        low_left--;
      end else if ($urandom_range(99) < 4) begin
        if ($urandom_range(9) == 0) begin
          low_left = $urandom_range(150, 250);
          long_stretches++;
        end else begin
          low_left = $urandom_range(1, 16);
        end
      end
      count_ready = (low_left == 0);
    end
  end

  // Port-down counts taken at the output
  always @(posedge clk) begin
    if (rst_n && count_valid && count_ready) begin
      if (count_index[5:0] == 6'(STATS_DROP_BASE + DROP_POISON)) begin
        poison_counted[count_index[15:6]] += count_amount;
      end else begin
        counted[count_index[15:6]] += count_amount;
      end
    end
  end

  task automatic idle();
    stat_valid            = '0;
    report_valid          = '0;
    egress_handed         = '0;
    egress_poisoned       = '0;
    egress_dropped        = '0;
    egress_poison_dropped = '0;
    for (int l = 0; l < NUM; l++) begin
      stat_evt[l]   = '0;
      report_evt[l] = '0;
    end
  endtask

  // Every model change is one clock of stimulus
  task automatic step();
    @(negedge clk);
    idle();
  endtask

  task automatic hand(input int l, input bit express);
    if (express) begin
      egress_handed[2*l] = 1'b1;
      express_open[l]++;
    end else begin
      egress_handed[2*l+1] = 1'b1;
      pre_unreported[l]++;
    end
  endtask

  // The link counts one of its copies into its lane
  task automatic link_counts(input int l);
    if (express_open[l] > 0) begin
      express_open[l]--;
      lane[l]++;
    end else if (uncounted[l] > 0) begin
      uncounted[l]--;
      lane[l]++;
    end
  endtask

  task automatic send_lane(input int l, input logic [7:0] code);
    stat_valid[l]     = 1'b1;
    stat_evt[l].kind  = EVT_STAT;
    stat_evt[l].code  = code;
    stat_evt[l].value = 32'(lane[l]);
    lane[l]           = 0;
  endtask

  task automatic report(input int l, input bit putback);
    report_valid[l]     = 1'b1;
    report_evt[l].kind  = putback ? EVT_PUTBACK : EVT_DONE;
    report_evt[l].value = putback ? 32'd40 : 32'd0;
    if (port_down[l]) return;
    pre_unreported[l]--;
    if (putback) begin
      episode[l] = 1'b1;
    end else begin
      uncounted[l]++;
    end
  endtask

  // Reset of the link domain: what the link holds, and its lane, is lost
  task automatic reset_start(input int l);
    putback_kept[l] = episode[l];
    port_down[l]    = 1'b1;
    expected[l] += express_open[l] + uncounted[l] + lane[l] + (episode[l] ? 0 : pre_unreported[l]);
    express_open[l]   = 0;
    uncounted[l]      = 0;
    lane[l]           = 0;
    pre_unreported[l] = 0;
    episode[l]        = 1'b0;
  endtask

  task automatic reset_end(input int l);
    port_down[l]    = 1'b0;
    putback_kept[l] = 1'b0;
  endtask

  // The egress reader hands nothing in the first cycle after the reset
  task automatic reset_link(input int l, input int cycles);
    reset_start(l);
    repeat (cycles) step();
    reset_end(l);
    step();
  endtask

  task automatic settle();
    repeat (40) step();
    for (int wait_cycles = 0; count_valid || (dut.waiting_valid != '0); wait_cycles++) begin
      if (wait_cycles == 1000) begin
        errors++;
        $error("counts not taken within 1000 cycles");
        break;
      end
      step();
    end
  endtask

  task automatic compare(input string label);
    settle();
    for (int l = 0; l < NUM; l++) begin
      if (counted[l] != expected[l]) begin
        errors++;
        $error("%s: link %0d counted %0d port-down drops, expected %0d", label, l, counted[l],
               expected[l]);
      end
      if (poison_counted[l] != poison_expected[l]) begin
        errors++;
        $error("%s: link %0d counted %0d poisoned copies, expected %0d", label, l,
               poison_counted[l], poison_expected[l]);
      end
    end
  endtask

  int choice;
  int resets;
  int down_left[NUM];

  initial begin
    errors             = 0;
    resets             = 0;
    rst_n              = 1'b0;
    port_down          = '0;
    putback_kept       = '0;
    egress_poison_open = '0;
    idle();
    for (int l = 0; l < NUM; l++) begin
      express_open[l]    = 0;
      pre_unreported[l]  = 0;
      uncounted[l]       = 0;
      lane[l]            = 0;
      episode[l]         = 1'b0;
      expected[l]        = 0;
      counted[l]         = 0;
      poison_expected[l] = 0;
      poison_counted[l]  = 0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    step();

    // Example: A acknowledged with its count still in the crossing, B in
    // progress, C handed. Three port-down drops and no sent count.
    hand(0, 1'b1);
    step();
    hand(0, 1'b1);
    step();
    hand(0, 1'b0);
    step();
    link_counts(0);
    step();
    reset_link(0, 6);
    compare("example");

    // The same with D put back before C and the report taken: C and D go
    // back to their queues, A and B are counted
    hand(0, 1'b1);
    hand(0, 1'b0);
    step();
    hand(0, 1'b1);
    hand(0, 1'b0);
    step();
    repeat (3) step();
    report(0, 1'b1);
    step();
    reset_link(0, 6);
    compare("put-back taken");

    // A put-back report that arrives with the crossing already in reset is
    // ignored, so both preemptable copies count
    hand(1, 1'b0);
    step();
    hand(1, 1'b0);
    step();
    reset_start(1);
    report(1, 1'b1);
    repeat (6) step();
    reset_end(1);
    compare("put-back lost in the crossing");

    // A count taken in the last cycle before the reset is seen, and a copy
    // handed in the cycle the reset is seen is still lost
    hand(2, 1'b1);
    hand(2, 1'b0);
    step();
    link_counts(2);
    send_lane(2, CODE_SENT);
    step();
    hand(2, 1'b1);
    reset_link(2, 6);
    compare("count before the reset");

    // Counts of other kinds, byte counts and poisoned ends
    hand(3, 1'b1);
    hand(3, 1'b0);
    step();
    hand(3, 1'b1);
    step();
    stat_valid[3]     = 1'b1;
    stat_evt[3].kind  = EVT_STAT;
    stat_evt[3].code  = CODE_NAKS;
    stat_evt[3].value = 32'd5;
    step();
    stat_valid[3]      = 1'b1;
    stat_evt[3].kind   = EVT_STAT;
    stat_evt[3].code   = CODE_BYTES;
    stat_evt[3].value  = 32'd1500;
    egress_poisoned[6] = 1'b1;
    express_open[3]--;
    step();
    report(3, 1'b0);
    step();
    reset_link(3, 6);
    compare("other counts and poison");

    // A handed copy in progress already counted as poisoned is left out,
    // also beside a put-back carried across the reset
    hand(6, 1'b1);
    step();
    hand(6, 1'b0);
    step();
    hand(6, 1'b0);
    step();
    repeat (3) step();
    report(6, 1'b1);
    step();
    egress_poison_open[12] = 1'b1;
    egress_poison_open[13] = 1'b1;
    express_open[6]--;
    reset_link(6, 6);
    egress_poison_open = '0;
    compare("poisoned in progress");

    // A poisoned preemptable copy put back is not counted, and is counted
    // once as poisoned when it ends after its next dispatch. A copy of one
    // word is handed with its poisoned end.
    hand(7, 1'b0);
    step();
    egress_poisoned[15] = 1'b1;
    step();
    repeat (3) step();
    report(7, 1'b1);
    step();
    episode[7] = 1'b0;
    hand(7, 1'b0);
    egress_poisoned[15] = 1'b1;
    step();
    repeat (3) step();
    report(7, 1'b0);
    uncounted[7]--;
    poison_expected[7]++;
    step();
    hand(7, 1'b0);
    step();
    reset_link(7, 6);
    compare("poisoned copy put back");

    // A poisoned preemptable copy lost with the link is counted by the link
    // as port-down, and one dropped whole during a reset as poisoned
    hand(5, 1'b0);
    step();
    egress_poisoned[11] = 1'b1;
    step();
    hand(5, 1'b0);
    step();
    repeat (3) step();
    report(5, 1'b0);
    report_evt[5].code = DONE_LOST;
    step();
    report(5, 1'b0);
    step();
    link_counts(5);
    link_counts(5);
    send_lane(5, CODE_PORT_DOWN);
    step();
    reset_start(5);
    step();
    egress_poison_dropped[11] = 1'b1;
    poison_expected[5]++;
    repeat (6) step();
    reset_end(5);
    step();
    compare("poisoned copy lost with the link");

    // Reader drops count at once, on several links in one cycle
    egress_dropped[8]  = 1'b1;
    egress_dropped[9]  = 1'b1;
    egress_dropped[11] = 1'b1;
    expected[4] += 2;
    expected[5] += 1;
    step();
    compare("reader drops");

    // Uplink: A sent with its count still in the crossing, B in progress,
    // C handed, D poisoned and E discarded for its window with its count
    // taken. A, B and C are lost.
    for (int k = 0; k < 5; k++) begin
      hand(NUM_LINKS, 1'b1);
      step();
    end
    link_counts(NUM_LINKS);
    send_lane(NUM_LINKS, CODE_LATE);
    step();
    egress_poisoned[2*NUM_LINKS] = 1'b1;
    express_open[NUM_LINKS]--;
    step();
    link_counts(NUM_LINKS);
    step();
    reset_link(NUM_LINKS, 6);
    compare("uplink");

    // Host port: one copy counted as sent, one in progress, and one dropped
    // by the reader while the crossing is in reset
    hand(HOST_PORT, 1'b1);
    step();
    hand(HOST_PORT, 1'b1);
    step();
    link_counts(HOST_PORT);
    send_lane(HOST_PORT, CODE_SENT);
    step();
    reset_start(HOST_PORT);
    step();
    egress_dropped[2*HOST_PORT] = 1'b1;
    expected[HOST_PORT]++;
    repeat (6) step();
    reset_end(HOST_PORT);
    step();
    compare("host port");

    // Random traffic
    for (int l = 0; l < NUM; l++) down_left[l] = 0;
    for (int cycle = 0; cycle < 40000; cycle++) begin
      for (int l = 0; l < NUM; l++) begin
        choice = $urandom_range(999);
        if (down_left[l] > 1) begin
          down_left[l]--;
          continue;
        end else if (down_left[l] == 1) begin
          down_left[l]--;
          if (port_down[l]) begin
            reset_end(l);
            down_left[l] = 1;
          end
          continue;
        end
        if (episode[l] && (pre_unreported[l] == 0)) begin
          episode[l] = 1'b0;
        end
        if (choice < 60) begin
          hand(l, 1'b1);
        end else if (choice < 110 && l < NUM_LINKS && pre_unreported[l] < 16
                     && (!episode[l] || choice < 65)) begin
          hand(l, 1'b0);
        end else if (choice < 200) begin
          link_counts(l);
        end else if (choice < 260 && lane[l] > 0) begin
          // An uplink or the host port sends no replaced-copy count
          case ($urandom_range(
              (l < NUM_LINKS) ? 3 : 2
          ))
            0: send_lane(l, CODE_SENT);
            1: send_lane(l, CODE_PORT_DOWN);
            2: send_lane(l, CODE_LATE);
            default: send_lane(l, CODE_REPLACED);
          endcase
        end else if (choice < 320 && pre_unreported[l] > 0) begin
          report(l, episode[l] || ($urandom_range(9) == 0));
        end else if (choice < 325 && express_open[l] > 0) begin
          egress_poisoned[2*l] = 1'b1;
          express_open[l]--;
        end else if (choice < 335) begin
          egress_dropped[2*l+((l<NUM_LINKS)?$urandom_range(1) : 0)] = 1'b1;
          expected[l]++;
        end else if (choice < 338) begin
          // A report may arrive in the cycle the reset is seen, and is ignored
          reset_start(l);
          if ($urandom_range(1) == 0) report(l, 1'b1);
          down_left[l] = $urandom_range(2, 30);
          resets++;
        end
      end
      step();
    end
    for (int l = 0; l < NUM; l++) begin
      if (port_down[l]) reset_end(l);
    end
    // Copies still held are not counted without a reset
    compare("random");
    $display("random: %0d resets, %0d long holds of the count output", resets, long_stretches);
    if (long_stretches == 0) begin
      errors++;
      $error("no long stretch of the count ready low");
    end

    if (errors == 0) begin
      $display("PASS tb_link_loss");
    end
    $finish;
  end

endmodule
