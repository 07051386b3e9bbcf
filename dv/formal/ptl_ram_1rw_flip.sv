// One-port RAM of the fault proofs, with a flip mask on its read data
module ptl_ram_1rw #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $unsigned($clog2(DEPTH)) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // The property module drives the mask by a hierarchical assign, so every
  // instance needs one
  wire  [WIDTH-1:0] flip;
  logic [WIDTH-1:0] mem     [DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk) begin
    if (en && we) begin
      mem[addr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (en && !we) begin
      rdata_q <= mem[addr];
    end
  end

  assign rdata = rdata_q ^ flip;

endmodule
