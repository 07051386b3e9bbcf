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

  // ASAP7 one-port macros, largest first so that a tie keeps the larger one
  localparam int unsigned NUM_KINDS = 9;
  localparam int unsigned KIND_2048X39 = 0;
  localparam int unsigned KIND_256X256 = 1;
  localparam int unsigned KIND_64X256 = 2;
  localparam int unsigned KIND_256X34 = 3;
  localparam int unsigned KIND_256X32 = 4;
  localparam int unsigned KIND_128X64 = 5;
  localparam int unsigned KIND_64X28 = 6;
  localparam int unsigned KIND_64X25 = 7;
  localparam int unsigned KIND_64X21 = 8;

  function automatic int unsigned kind_depth(input int unsigned kind);
    case (kind)
      KIND_2048X39: return 2048;
      KIND_256X256, KIND_256X34, KIND_256X32: return 256;
      KIND_128X64: return 128;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned kind_width(input int unsigned kind);
    case (kind)
      KIND_2048X39: return 39;
      KIND_256X256, KIND_64X256: return 256;
      KIND_256X34: return 34;
      KIND_256X32: return 32;
      KIND_128X64: return 64;
      KIND_64X28: return 28;
      KIND_64X25: return 25;
      default: return 21;
    endcase
  endfunction

  // LEF outline plus the 2 um placement halo on each side, in units of 10 nm
  function automatic longint unsigned kind_area(input int unsigned kind);
    longint unsigned size_x;
    longint unsigned size_y;
    case (kind)
      KIND_2048X39: begin
        size_x = 2033;
        size_y = 16660;
      end
      KIND_256X256: begin
        size_x = 3325;
        size_y = 8400;
      end
      KIND_64X256: begin
        size_x = 3325;
        size_y = 4680;
      end
      KIND_256X34: begin
        size_x = 893;
        size_y = 4200;
      end
      KIND_256X32: begin
        size_x = 836;
        size_y = 4200;
      end
      KIND_128X64: begin
        size_x = 1672;
        size_y = 2160;
      end
      KIND_64X28: begin
        size_x = 1463;
        size_y = 600;
      end
      KIND_64X25: begin
        size_x = 1311;
        size_y = 600;
      end
      default: begin
        size_x = 551;
        size_y = 1120;
      end
    endcase
    return (size_x + 400) * (size_y + 400);
  endfunction

  function automatic longint unsigned tiles(input int unsigned kind);
    int unsigned banks;
    int unsigned columns;
    banks   = (DEPTH + kind_depth(kind) - 1) / kind_depth(kind);
    columns = (WIDTH + kind_width(kind) - 1) / kind_width(kind);
    return 64'(banks) * 64'(columns);
  endfunction

  // Kind whose tiling takes the least floor area. Within a tenth of the
  // area the one with fewer macros wins, which eases placement.
  function automatic bit better(input int unsigned kind, input int unsigned best);
    longint unsigned area_kind;
    longint unsigned area_best;
    area_kind = tiles(kind) * kind_area(kind);
    area_best = tiles(best) * kind_area(best);
    if (area_kind * 10 < area_best * 9) begin
      return 1'b1;
    end
    return (area_kind * 9 < area_best * 10) && (tiles(kind) < tiles(best));
  endfunction

  function automatic int unsigned best_kind();
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < NUM_KINDS; kind++) begin
      if (better(kind, best)) begin
        best = kind;
      end
    end
    return best;
  endfunction
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
`ifdef PTL_PDK_MACROS
      localparam int unsigned KIND = best_kind();
      localparam int unsigned MACRO_DEPTH = kind_depth(KIND);
      localparam int unsigned MACRO_WIDTH = kind_width(KIND);
      localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
      localparam int unsigned TILE_W = COLUMNS * MACRO_WIDTH;

      logic [MACRO_ADDR_W-1:0] macro_addr;
      logic [      BANK_W-1:0] bank;
      logic [      TILE_W-1:0] tile_wdata;
      logic [       BANKS-1:0] bank_en;
      logic [      TILE_W-1:0] bank_rdata  [BANKS];
      logic                    read_q;
      logic [      BANK_W-1:0] read_bank_q;
      // Pad bits of the last column are never read
      /* verilator lint_off UNUSEDSIGNAL */
      logic [      TILE_W-1:0] read_tile;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [       WIDTH-1:0] hold_q;

      // Address split
      if (ADDR_W > MACRO_ADDR_W) begin : g_banked
        assign macro_addr = addr[MACRO_ADDR_W-1:0];
        assign bank = BANK_W'(addr[ADDR_W-1:MACRO_ADDR_W]);
      end else begin : g_single
        assign macro_addr = MACRO_ADDR_W'(addr);
        assign bank = '0;
      end

      assign tile_wdata = TILE_W'(wdata);

      always_comb begin
        for (int unsigned index = 0; index < BANKS; index++) begin
          bank_en[index] = en && (bank == BANK_W'(index));
        end
      end

      // Macro array
      for (genvar row = 0; row < BANKS; row++) begin : g_bank
        for (genvar column = 0; column < COLUMNS; column++) begin : g_column
          localparam int unsigned LSB = column * MACRO_WIDTH;

          if (KIND == KIND_2048X39) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (bank_en[row]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[LSB+:MACRO_WIDTH]),
                .rd_out (bank_rdata[row][LSB+:MACRO_WIDTH])
            );
          end else if (KIND == KIND_256X256) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (bank_en[row]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[LSB+:MACRO_WIDTH]),
                .rd_out (bank_rdata[row][LSB+:MACRO_WIDTH])
            );
          end else if (KIND == KIND_64X256) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (bank_en[row]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[LSB+:MACRO_WIDTH]),
                .rd_out (bank_rdata[row][LSB+:MACRO_WIDTH])
            );
          end else if (KIND == KIND_256X34) begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (bank_en[row]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[LSB+:MACRO_WIDTH]),
                .rd_out (bank_rdata[row][LSB+:MACRO_WIDTH])
            );
          end else if (KIND == KIND_256X32) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (bank_en[row]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[LSB+:MACRO_WIDTH]),
                .rd_out (bank_rdata[row][LSB+:MACRO_WIDTH])
            );
          end else if (KIND == KIND_128X64) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (bank_en[row]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[LSB+:MACRO_WIDTH]),
                .rd_out (bank_rdata[row][LSB+:MACRO_WIDTH])
            );
          end else if (KIND == KIND_64X28) begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (bank_en[row]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[LSB+:MACRO_WIDTH]),
                .rd_out (bank_rdata[row][LSB+:MACRO_WIDTH])
            );
          end else if (KIND == KIND_64X25) begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (bank_en[row]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[LSB+:MACRO_WIDTH]),
                .rd_out (bank_rdata[row][LSB+:MACRO_WIDTH])
            );
          end else if (KIND == KIND_64X21) begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (bank_en[row]),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[LSB+:MACRO_WIDTH]),
                .rd_out (bank_rdata[row][LSB+:MACRO_WIDTH])
            );
          end
        end
      end

      // Read select
      always_ff @(posedge clk) begin
        read_q <= en && !we;
      end

      always_ff @(posedge clk) begin
        if (en && !we) begin
          read_bank_q <= bank;
        end
      end

      assign read_tile = bank_rdata[read_bank_q];

      // The macro output is only defined in the cycle after a read, so we keep
      // the word in flops to hold it until the next read as the wrapper must.
      always_ff @(posedge clk) begin
        if (read_q) begin
          hold_q <= read_tile[WIDTH-1:0];
        end
      end

      assign rdata = read_q ? read_tile[WIDTH-1:0] : hold_q;
`endif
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
