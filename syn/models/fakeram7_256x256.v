// Behavioural model of the ASAP7 one-port macro fakeram7_256x256
module fakeram7_256x256 (
    output reg  [255:0] rd_out,
    input  wire [  7:0] addr_in,
    input  wire         we_in,
    input  wire [255:0] wd_in,
    input  wire         clk,
    input  wire         ce_in
);

  reg [255:0] mem[0:255];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  // Read data is defined only in the cycle after a read
  always @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {256{1'bx}};
    end
  end

endmodule
