// Unit testbench for ptl_frer_count
`timescale 1ns / 1ps

module tb;
  import ptl_pkg::*;
  import ptl_stream_pkg::*;

  localparam realtime PERIOD = 3.125ns;
  localparam int unsigned RECORDS = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  logic               psfp_valid;
  psfp_count_t        psfp_record;
  logic               psfp_ready;
  logic               frer_valid;
  frer_count_t        frer_record;
  logic               frer_ready;
  logic               count_valid;
  logic        [15:0] count_index;
  logic        [15:0] count_amount;
  logic               count_ready;

  ptl_frer_count dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .psfp_count_valid         (psfp_valid),
      .psfp_count               (psfp_record),
      .count_psfp_ready         (psfp_ready),
      .frer_count_valid         (frer_valid),
      .frer_count               (frer_record),
      .count_frer_ready         (frer_ready),
      .stream_stats_count_valid (count_valid),
      .stream_stats_count_index (count_index),
      .stream_stats_count_amount(count_amount),
      .stats_stream_count_ready (count_ready)
  );

  longint unsigned expected[int];
  longint unsigned seen[int];
  int unsigned psfp_sent = 0;
  int unsigned frer_sent = 0;
  int unsigned events = 0;
  int unsigned errors = 0;
  int unsigned low_left = 0;
  int unsigned long_stretches = 0;

  function automatic void add(input int unsigned stream, input int unsigned offset,
                              input int unsigned amount);
    int index = 'h1000 + 16 * stream + offset;
    if (!expected.exists(index)) expected[index] = 0;
    expected[index] += amount;
  endfunction

  function automatic psfp_count_t random_psfp();
    psfp_count_t r;
    r.stream  = stream_t'($urandom_range(7));
    r.matched = $urandom_range(3) != 0;
    r.yellow  = $urandom_range(2) == 0;
    return r;
  endfunction

  function automatic frer_count_t random_frer();
    frer_count_t r;
    r.stream = stream_t'(1016 + $urandom_range(7));
    r.passed = $urandom_range(3) != 0;
    r.lost   = ($urandom_range(3) == 0) ? 16'($urandom_range(1, 40)) : '0;
    r.reset  = $urandom_range(9) == 0;
    r.latent = $urandom_range(9) == 0;
    return r;
  endfunction

  // Sources hold each record until it is taken
  bit psfp_taken;
  bit frer_taken;

  always @(posedge clk) begin
    psfp_taken = psfp_valid && psfp_ready;
    frer_taken = frer_valid && frer_ready;
    if (rst_n) begin
      if (count_valid && count_ready) begin
        events++;
        if (count_amount == 0) begin
          errors++;
          $error("event of amount zero at index 0x%04x", count_index);
        end
        if (!seen.exists(int'(count_index))) seen[int'(count_index)] = 0;
        seen[int'(count_index)] += count_amount;
      end
      if (psfp_valid && psfp_ready) begin
        if (psfp_record.matched) add(psfp_record.stream, 0, 1);
        if (psfp_record.yellow) add(psfp_record.stream, 6, 1);
      end
      if (frer_valid && frer_ready) begin
        if (frer_record.passed) add(frer_record.stream, 1, 1);
        if (frer_record.lost != 0) add(frer_record.stream, 10, frer_record.lost);
        if (frer_record.reset) add(frer_record.stream, 11, 1);
        if (frer_record.latent) add(frer_record.stream, 12, 1);
      end
    end
    #1;
    if (rst_n) begin
      if (psfp_taken) psfp_valid = 1'b0;
      if (frer_taken) frer_valid = 1'b0;
    end
    if (!psfp_valid && psfp_sent < RECORDS && $urandom_range(2) != 0) begin
      psfp_record = random_psfp();
      psfp_valid  = 1'b1;
      psfp_sent++;
    end
    if (!frer_valid && frer_sent < RECORDS && $urandom_range(2) != 0) begin
      frer_record = random_frer();
      frer_valid  = 1'b1;
      frer_sent++;
    end

    // The statistics hold counts back in random stretches, a few of them long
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

  initial begin
    psfp_valid  = 1'b0;
    frer_valid  = 1'b0;
    psfp_record = '0;
    frer_record = '0;
    count_ready = 1'b1;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    wait (psfp_sent == RECORDS && frer_sent == RECORDS && !psfp_valid && !frer_valid);
    repeat (10) @(posedge clk);
    wait (!count_valid);
    repeat (10) @(posedge clk);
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
    if (long_stretches == 0) begin
      errors++;
      $error("no long stretch of the count ready low");
    end
    if (errors == 0 && events > RECORDS) begin
      $display("%0d events from %0d records, %0d long holds", events, 2 * RECORDS, long_stretches);
      $display("PASS tb_frer_count");
    end else begin
      $error("tb_frer_count failed: %0d errors", errors);
    end
    $finish;
  end

endmodule
