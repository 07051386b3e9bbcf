// Two-port RAM wrapper, one read port and one write port
module ptl_ram_1r1w #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $unsigned($clog2(DEPTH)) : 1
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

`ifdef PTL_PDK_MACROS
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > MACRO_MIN_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
      // PDK mapping point for the register-file macros, see ptl_ram_1rw
      $fatal(1, "ptl_ram_1r1w: no PDK macro mapped for %0d x %0d", DEPTH, WIDTH);
    end else begin : g_flops
      logic [WIDTH-1:0] mem[DEPTH];

      // A read of the address being written returns the old word
      always_ff @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_data <= mem[rd_addr];
        end
      end
    end
  endgenerate

endmodule
