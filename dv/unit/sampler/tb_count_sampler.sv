// Count sampler against the pulses and running counters it is given, with
// the count output held back at random
module tb;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned NUM_PULSE = 6;
  localparam int unsigned NUM_RUNNING = 4;
  localparam logic [NUM_PULSE-1:0][15:0] PULSE_INDEX = {
    16'h02CB, 16'h02CA, 16'h02C4, 16'h02CE, 16'h02CD, 16'h02CC
  };
  localparam logic [NUM_RUNNING-1:0][15:0] RUNNING_INDEX = {16'h02C9, 16'h02C8, 16'h02C1, 16'h02C0};
  localparam int unsigned CYCLES = 60000;

  logic                         clk;
  logic                         rst_n;
  logic [  NUM_PULSE-1:0]       pulse;
  logic [NUM_RUNNING-1:0][31:0] running;
  logic                         count_valid;
  logic [           15:0]       count_index;
  logic [           15:0]       count_amount;
  logic                         count_ready;

  ptl_count_sampler #(
      .NUM_PULSE    (NUM_PULSE),
      .NUM_RUNNING  (NUM_RUNNING),
      .PULSE_INDEX  (PULSE_INDEX),
      .RUNNING_INDEX(RUNNING_INDEX)
  ) dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .pulse                     (pulse),
      .running                   (running),
      .sampler_stats_count_valid (count_valid),
      .sampler_stats_count_index (count_index),
      .sampler_stats_count_amount(count_amount),
      .stats_sampler_count_ready (count_ready)
  );

  initial begin
    clk = 1'b0;
    forever #1.5625ns clk = ~clk;
  end

  longint unsigned expected       [int];
  longint unsigned seen           [int];
  int              errors;
  int              events;
  int              low_left;
  int              long_stretches;
  int              split_gains;
  bit              stimulus_on;
  int              pulse_percent  [NUM_PULSE];

  // Stimulus and ready, driven after the falling edge
  initial begin
    pulse          = '0;
    running        = '0;
    count_ready    = 1'b1;
    low_left       = 0;
    long_stretches = 0;
    split_gains    = 0;
    forever begin
      @(negedge clk);
      pulse = '0;
      if (rst_n && stimulus_on) begin
        for (int s = 0; s < NUM_PULSE; s++) begin
          if ($urandom_range(999) < 2) pulse_percent[s] = $urandom_range(100);
          if ($urandom_range(99) < pulse_percent[s]) pulse[s] = 1'b1;
        end
        for (int s = 0; s < NUM_RUNNING; s++) begin
          if ($urandom_range(9999) == 0) begin
            running[s] += $urandom_range(70000, 200000);
            split_gains++;
          end else if ($urandom_range(99) < 20) begin
            running[s] += $urandom_range(1, 300);
          end
        end
      end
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

  // Expected totals follow the inputs as the design takes them
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NUM_PULSE; s++) begin
        if (pulse[s]) expected[int'(PULSE_INDEX[s])]++;
      end
      if (count_valid && count_ready) begin
        events++;
        if (!seen.exists(int'(count_index))) seen[int'(count_index)] = 0;
        seen[int'(count_index)] += count_amount;
      end
    end
  end

  function automatic bit drained();
    if (count_valid || (dut.pulse_count != '0)) return 1'b0;
    for (int s = 0; s < NUM_RUNNING; s++) begin
      if (dut.running_sent[s] != running[s]) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    errors      = 0;
    events      = 0;
    stimulus_on = 1'b0;
    rst_n       = 1'b0;
    for (int s = 0; s < NUM_PULSE; s++) begin
      pulse_percent[s] = 10;
      expected[int'(PULSE_INDEX[s])] = 0;
    end
    repeat (4) @(negedge clk);
    rst_n       = 1'b1;
    stimulus_on = 1'b1;
    repeat (CYCLES) @(negedge clk);
    stimulus_on = 1'b0;

    for (int wait_cycles = 0; !drained(); wait_cycles++) begin
      if (wait_cycles == 2000) begin
        errors++;
        $error("counts not taken within 2000 cycles");
        break;
      end
      @(negedge clk);
    end
    repeat (4) @(negedge clk);

    for (int s = 0; s < NUM_RUNNING; s++) expected[int'(RUNNING_INDEX[s])] = running[s];
    foreach (expected[index]) begin
      if (!seen.exists(index) || seen[index] != expected[index]) begin
        errors++;
        $error("counter 0x%04x got %0d, expected %0d", index, seen.exists(index) ? seen[index] : 0,
               expected[index]);
      end
    end
    foreach (seen[index]) begin
      if (!expected.exists(index)) begin
        errors++;
        $error("counter 0x%04x counted but not expected", index);
      end
    end
    if (long_stretches == 0 || split_gains == 0) begin
      errors++;
      $error("%0d long holds and %0d gains past 16 bits, both needed", long_stretches, split_gains);
    end
    $display("%0d events, %0d long holds, %0d gains past 16 bits", events, long_stretches,
             split_gains);
    if (errors == 0) $display("PASS tb_count_sampler");
    $finish;
  end

endmodule
