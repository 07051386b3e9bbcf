// Single-port RAM wrapper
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

`ifdef PTL_PDK_MACROS
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > MACRO_MIN_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
      // PDK mapping point. A build with PTL_PDK_MACROS stops here until the
      // one-port macro for this shape is added, so an unmapped array is
      // never taken to layout as flops by mistake.
      $fatal(1, "ptl_ram_1rw: no PDK macro mapped for %0d x %0d", DEPTH, WIDTH);
    end else begin : g_flops
      logic [WIDTH-1:0] mem[DEPTH];

      always_ff @(posedge clk) begin
        if (en && we) begin
          mem[addr] <= wdata;
        end
      end

      always_ff @(posedge clk) begin
        if (en && !we) begin
          rdata <= mem[addr];
        end
      end
    end
  endgenerate

endmodule
