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

  // ASAP7 register-file macros, largest first
  localparam int unsigned NUM_KINDS = 3;
  localparam int unsigned KIND_128X64 = 0;
  localparam int unsigned KIND_64X64 = 1;
  localparam int unsigned KIND_32X46 = 2;
  localparam int unsigned MAX_PACK = 8;

  function automatic int unsigned kind_depth(input int unsigned kind);
    case (kind)
      KIND_128X64: return 128;
      KIND_64X64: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned kind_width(input int unsigned kind);
    case (kind)
      KIND_128X64, KIND_64X64: return 64;
      default: return 46;
    endcase
  endfunction

  // LEF outline plus the 2 um placement halo on each side, in units of 10 nm
  function automatic longint unsigned kind_area(input int unsigned kind);
    case (kind)
      KIND_128X64: return 64'(836 + 400) * 64'(3360 + 400);
      KIND_64X64: return 64'(836 + 400) * 64'(2800 + 400);
      default: return 64'(608 + 400) * 64'(1680 + 400);
    endcase
  endfunction

  // Narrow words are packed several to a macro row and written under the
  // bit mask, which halves the macro count of the 8,192-entry state RAMs.
  function automatic int unsigned pack_fit(input int unsigned kind, input int unsigned pack);
    return (pack == 1 || pack * WIDTH <= kind_width(kind)) ? 1 : 0;
  endfunction

  function automatic longint unsigned tiles(input int unsigned kind, input int unsigned pack);
    int unsigned rows;
    int unsigned banks;
    int unsigned columns;
    rows    = (DEPTH + pack - 1) / pack;
    banks   = (rows + kind_depth(kind) - 1) / kind_depth(kind);
    columns = (pack * WIDTH + kind_width(kind) - 1) / kind_width(kind);
    return 64'(banks) * 64'(columns);
  endfunction

  // Kind and packing with the least floor area, as kind * 16 + pack. Within a
  // tenth of the area the choice with fewer macros wins.
  function automatic bit better(input int unsigned kind, input int unsigned pack,
                                input int unsigned best_kind, input int unsigned best_pack);
    longint unsigned area_new;
    longint unsigned area_best;
    area_new  = tiles(kind, pack) * kind_area(kind);
    area_best = tiles(best_kind, best_pack) * kind_area(best_kind);
    if (area_new * 10 < area_best * 9) begin
      return 1'b1;
    end
    return (area_new * 9 < area_best * 10) && (tiles(kind, pack) < tiles(best_kind, best_pack));
  endfunction

  function automatic int unsigned best_choice();
    int unsigned best_kind;
    int unsigned best_pack;
    best_kind = 0;
    best_pack = 1;
    for (int unsigned kind = 0; kind < NUM_KINDS; kind++) begin
      for (int unsigned pack = 1; pack <= MAX_PACK; pack *= 2) begin
        if (pack_fit(kind, pack) != 0 && better(kind, pack, best_kind, best_pack)) begin
          best_kind = kind;
          best_pack = pack;
        end
      end
    end
    return best_kind * 16 + best_pack;
  endfunction
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
`ifdef PTL_PDK_MACROS
      localparam int unsigned CHOICE = best_choice();
      localparam int unsigned KIND = CHOICE / 16;
      localparam int unsigned PACK = CHOICE % 16;
      localparam int unsigned PACK_W = (PACK > 1) ? $clog2(PACK) : 1;
      localparam int unsigned SLOT_W = (PACK > 1) ? $clog2(PACK) : 0;
      localparam int unsigned MACRO_DEPTH = kind_depth(KIND);
      localparam int unsigned MACRO_WIDTH = kind_width(KIND);
      localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam int unsigned ROWS = (DEPTH + PACK - 1) / PACK;
      localparam int unsigned ROW_ADDR_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam int unsigned BANKS = (ROWS + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam int unsigned COLUMNS = (PACK * WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
      localparam int unsigned TILE_W = COLUMNS * MACRO_WIDTH;

      logic [  ROW_ADDR_W-1:0] rd_row;
      logic [  ROW_ADDR_W-1:0] wr_row;
      logic [      PACK_W-1:0] rd_slot;
      logic [      PACK_W-1:0] wr_slot;
      logic [MACRO_ADDR_W-1:0] rd_macro_addr;
      logic [MACRO_ADDR_W-1:0] wr_macro_addr;
      logic [      BANK_W-1:0] rd_bank;
      logic [      BANK_W-1:0] wr_bank;
      logic [      TILE_W-1:0] tile_wdata;
      logic [      TILE_W-1:0] tile_wmask;
      logic [       BANKS-1:0] bank_rd_en;
      logic [       BANKS-1:0] bank_wr_en;
      logic [      TILE_W-1:0] bank_rdata    [BANKS];
      logic                    read_q;
      logic [      BANK_W-1:0] read_bank_q;
      logic [      PACK_W-1:0] read_slot_q;
      // Pad bits of the last column are never read
      /* verilator lint_off UNUSEDSIGNAL */
      logic [      TILE_W-1:0] read_tile;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [       WIDTH-1:0] read_word;
      logic [       WIDTH-1:0] hold_q;

      // Slot within a packed row
      if (PACK > 1) begin : g_packed
        assign rd_slot = rd_addr[SLOT_W-1:0];
        assign wr_slot = wr_addr[SLOT_W-1:0];
        assign rd_row  = ROW_ADDR_W'(rd_addr >> SLOT_W);
        assign wr_row  = ROW_ADDR_W'(wr_addr >> SLOT_W);
      end else begin : g_unpacked
        assign rd_slot = '0;
        assign wr_slot = '0;
        assign rd_row  = ROW_ADDR_W'(rd_addr);
        assign wr_row  = ROW_ADDR_W'(wr_addr);
      end

      // Row split into bank and macro address
      if (ROW_ADDR_W > MACRO_ADDR_W) begin : g_banked
        assign rd_macro_addr = rd_row[MACRO_ADDR_W-1:0];
        assign wr_macro_addr = wr_row[MACRO_ADDR_W-1:0];
        assign rd_bank = BANK_W'(rd_row[ROW_ADDR_W-1:MACRO_ADDR_W]);
        assign wr_bank = BANK_W'(wr_row[ROW_ADDR_W-1:MACRO_ADDR_W]);
      end else begin : g_single
        assign rd_macro_addr = MACRO_ADDR_W'(rd_row);
        assign wr_macro_addr = MACRO_ADDR_W'(wr_row);
        assign rd_bank = '0;
        assign wr_bank = '0;
      end

      // Word copied to every slot and written under the slot's mask
      always_comb begin
        tile_wdata = '0;
        tile_wmask = '0;
        for (int unsigned slot = 0; slot < PACK; slot++) begin
          tile_wdata[slot*WIDTH+:WIDTH] = wr_data;
          tile_wmask[slot*WIDTH+:WIDTH] = (PACK == 1 || wr_slot == PACK_W'(slot)) ? '1 : '0;
        end
      end

      always_comb begin
        for (int unsigned index = 0; index < BANKS; index++) begin
          bank_rd_en[index] = rd_en && (rd_bank == BANK_W'(index));
          bank_wr_en[index] = wr_en && (wr_bank == BANK_W'(index));
        end
      end

      // Macro array. A row that is read and written in the same cycle is
      // taken to return its old word, as a register file with separate read
      // and write clocks does when both clocks are one.
      for (genvar row = 0; row < BANKS; row++) begin : g_bank
        for (genvar column = 0; column < COLUMNS; column++) begin : g_column
          localparam int unsigned LSB = column * MACRO_WIDTH;

          if (KIND == KIND_128X64) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (bank_rd_en[row]),
                .raddr_in (rd_macro_addr),
                .rdata_out(bank_rdata[row][LSB+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (bank_wr_en[row]),
                .waddr_in (wr_macro_addr),
                .wdata_in (tile_wdata[LSB+:MACRO_WIDTH]),
                .wmask_in (tile_wmask[LSB+:MACRO_WIDTH])
            );
          end else if (KIND == KIND_64X64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (bank_rd_en[row]),
                .raddr_in (rd_macro_addr),
                .rdata_out(bank_rdata[row][LSB+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (bank_wr_en[row]),
                .waddr_in (wr_macro_addr),
                .wdata_in (tile_wdata[LSB+:MACRO_WIDTH]),
                .wmask_in (tile_wmask[LSB+:MACRO_WIDTH])
            );
          end else if (KIND == KIND_32X46) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (bank_rd_en[row]),
                .raddr_in (rd_macro_addr),
                .rdata_out(bank_rdata[row][LSB+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (bank_wr_en[row]),
                .waddr_in (wr_macro_addr),
                .wdata_in (tile_wdata[LSB+:MACRO_WIDTH]),
                .wmask_in (tile_wmask[LSB+:MACRO_WIDTH])
            );
          end
        end
      end

      // Read select
      always_ff @(posedge clk) begin
        read_q <= rd_en;
      end

      always_ff @(posedge clk) begin
        if (rd_en) begin
          read_bank_q <= rd_bank;
          read_slot_q <= rd_slot;
        end
      end

      assign read_tile = bank_rdata[read_bank_q];

      always_comb begin
        read_word = read_tile[WIDTH-1:0];
        for (int unsigned slot = 1; slot < PACK; slot++) begin
          if (read_slot_q == PACK_W'(slot)) begin
            read_word = read_tile[slot*WIDTH+:WIDTH];
          end
        end
      end

      // Held in flops until the next read, see ptl_ram_1rw
      always_ff @(posedge clk) begin
        if (read_q) begin
          hold_q <= read_word;
        end
      end

      assign rd_data = read_q ? read_word : hold_q;
`endif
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
