// Formal properties of ptl_fifo at a small size
module ptl_fifo_prop #(
    parameter  int unsigned WIDTH   = 4,
    parameter  int unsigned DEPTH   = 3,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic             track_start
);

  logic               full;
  logic               empty;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;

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

  logic push_accept;
  logic pop_accept;

  assign push_accept = push && !full;
  assign pop_accept  = pop && !empty;

  // Reset in the first cycle
  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Tracked word
  logic               tracking;
  logic               tracked_done;
  logic [  WIDTH-1:0] tracked_data;
  logic [COUNT_W-1:0] ahead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking     <= 1'b0;
      tracked_done <= 1'b0;
      tracked_data <= '0;
      ahead        <= '0;
    end else begin
      if (!tracking && !tracked_done && track_start && push_accept) begin
        tracking     <= 1'b1;
        tracked_data <= push_data;
        ahead        <= count - COUNT_W'(pop_accept);
      end else if (tracking && pop_accept) begin
        if (ahead == '0) begin
          tracking     <= 1'b0;
          tracked_done <= 1'b1;
        end else begin
          ahead <= ahead - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // Counter against the flags
      assert (count <= COUNT_W'(DEPTH));
      assert (full == (count == COUNT_W'(DEPTH)));
      assert (empty == (count == '0));

      // Tracked word leaves after exactly the words ahead of it
      if (tracking) assert (ahead < count);
      if (tracking && pop_accept && ahead == '0) assert (pop_data == tracked_data);
    end
  end

endmodule
