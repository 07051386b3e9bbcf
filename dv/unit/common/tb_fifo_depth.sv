// ptl_fifo at one depth under random push and pop
module tb_fifo_depth #(
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned CYCLES = 20000
) (
    output logic done,
    output int   errors
);

  localparam int unsigned WIDTH = 16;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic               clk;
  logic               rst_n;
  logic               push;
  logic [  WIDTH-1:0] push_data;
  logic               full;
  logic               pop;
  logic [  WIDTH-1:0] pop_data;
  logic               empty;
  logic [COUNT_W-1:0] count;
  logic [  WIDTH-1:0] expected     [$];
  logic [  WIDTH-1:0] next_data;
  int                 push_percent;
  int                 pop_percent;
  int                 popped;

  ptl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .count    (count)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stimulus on the falling edge, checks on the rising edge
  always @(negedge clk) begin
    push      <= rst_n && !full && ($urandom_range(99) < push_percent);
    pop       <= rst_n && !empty && ($urandom_range(99) < pop_percent);
    push_data <= next_data;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (pop) begin
        if (expected.size() == 0 || pop_data !== expected[0]) begin
          errors++;
          $error("depth %0d: popped %h", DEPTH, pop_data);
        end
        if (expected.size() != 0) void'(expected.pop_front());
        popped++;
      end
      if (push) begin
        expected.push_back(push_data);
        next_data <= next_data + 1'b1;
      end
    end
  end

  initial begin
    done         = 1'b0;
    errors       = 0;
    popped       = 0;
    rst_n        = 1'b0;
    push         = 1'b0;
    pop          = 1'b0;
    next_data    = WIDTH'($urandom());
    push_percent = 50;
    pop_percent  = 50;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Phases of fill, drain and balance
    for (int phase = 0; phase < 8; phase++) begin
      push_percent = (phase % 3 == 0) ? 90 : (phase % 3 == 1) ? 20 : 60;
      pop_percent  = (phase % 3 == 0) ? 20 : (phase % 3 == 1) ? 90 : 60;
      repeat (CYCLES / 8) @(posedge clk);

      // Reset with words inside
      if (phase == 4) begin
        @(negedge clk);
        rst_n = 1'b0;
        expected.delete();
        @(negedge clk);
        rst_n = 1'b1;
        if (!empty || count != '0) begin
          errors++;
          $error("depth %0d: not empty after reset", DEPTH);
        end
      end
    end

    // Drain
    push_percent = 0;
    pop_percent  = 100;
    repeat (DEPTH + 4) @(posedge clk);
    if (!empty || expected.size() != 0 || popped < int'(CYCLES / 10)) begin
      errors++;
      $error("depth %0d: left %0d words, popped %0d", DEPTH, expected.size(), popped);
    end
    done = 1'b1;
  end

endmodule
