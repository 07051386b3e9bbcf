// Formal harness of ptl_stats_drops at two sources, two ports and two reasons
module ptl_stats_drops_prop
  import ptl_pkg::*;
#(
    parameter  int unsigned NUM_SRC    = 2,
    parameter  int unsigned PORTS      = 2,
    parameter  int unsigned REASONS    = 3,
    parameter  int unsigned ACC_W      = 4,
    parameter  int unsigned READY_WAIT = 0,
    localparam int unsigned ADDR_W     = 9
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic      [NUM_SRC-1:0] drop_valid,
    input drop_evt_t [NUM_SRC-1:0] drop_evt,
    input logic                    flush_ready,
    input logic      [ ADDR_W-1:0] peek_addr
);

  logic              flush_valid;
  logic [ADDR_W-1:0] flush_addr;
  logic [ ACC_W-1:0] flush_amount;
  logic [   ACC_W:0] peek_amount;
  logic              overflow;

  ptl_stats_drops #(
      .NUM_SRC(NUM_SRC),
      .PORTS  (PORTS),
      .REASONS(REASONS),
      .ACC_W  (ACC_W)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .drop_valid  (drop_valid),
      .drop_evt    (drop_evt),
      .flush_valid (flush_valid),
      .flush_addr  (flush_addr),
      .flush_amount(flush_amount),
      .flush_ready (flush_ready),
      .peek_addr   (peek_addr),
      .peek_amount (peek_amount),
      .overflow    (overflow)
  );

  ptl_stats_drops_chk #(
      .NUM_SRC   (NUM_SRC),
      .PORTS     (PORTS),
      .REASONS   (REASONS),
      .ACC_W     (ACC_W),
      .READY_WAIT(READY_WAIT)
  ) chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .drop_valid  (drop_valid),
      .drop_evt    (drop_evt),
      .flush_valid (flush_valid),
      .flush_addr  (flush_addr),
      .flush_amount(flush_amount),
      .flush_ready (flush_ready),
      .peek_addr   (peek_addr),
      .peek_amount (peek_amount),
      .overflow    (overflow)
  );

  // Reset in the first cycle
  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

endmodule
