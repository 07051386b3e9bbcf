// Show-ahead FIFO in flops
module ptl_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $unsigned($clog2(DEPTH)) : 1,
    localparam int unsigned COUNT_W = $unsigned($clog2(DEPTH + 1))
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    output logic               full,
    input  logic               pop,
    output logic [  WIDTH-1:0] pop_data,
    output logic               empty,
    output logic [COUNT_W-1:0] count
);

  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);
  localparam int unsigned SPAN = 2 ** PTR_W;

  logic [WIDTH-1:0] mem         [DEPTH];
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic             push_accept;
  logic             pop_accept;

  assign push_accept = push && !full;
  assign pop_accept  = pop && !empty;

  // Storage
  always_ff @(posedge clk) begin
    if (push_accept) begin
      mem[wr_ptr] <= push_data;
    end
  end

  // Pointers and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
    end else if (push_accept) begin
      wr_ptr <= (wr_ptr == LAST) ? '0 : wr_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr <= '0;
    end else if (pop_accept) begin
      rd_ptr <= (rd_ptr == LAST) ? '0 : rd_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (push_accept != pop_accept) begin
      count <= push_accept ? count + 1'b1 : count - 1'b1;
    end
  end

  // Read through a copy padded to 2^n entries with zeros, so that the read
  // pointer has no value past the end even where DEPTH is not a power of two
  logic [WIDTH-1:0] mem_padded[SPAN];

  for (genvar i = 0; i < SPAN; i++) begin : g_padded
    if (i < DEPTH) begin : g_entry
      assign mem_padded[i] = mem[i];
    end else begin : g_zero
      assign mem_padded[i] = '0;
    end
  end

  assign full     = (count == FULL_COUNT);
  assign empty    = (count == '0);
  assign pop_data = mem_padded[rd_ptr];

endmodule
