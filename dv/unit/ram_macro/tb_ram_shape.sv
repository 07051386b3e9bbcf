// One RAM shape, both wrappers, checked every cycle against an array model
module tb_ram_shape #(
    parameter int unsigned DEPTH     = 8192,
    parameter int unsigned WIDTH     = 19,
    parameter bit          TEST_1RW  = 1'b1,
    parameter bit          TEST_1R1W = 1'b1,
    parameter int unsigned OPS       = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;

  logic [ WIDTH-1:0] model_1rw    [DEPTH];
  logic [ WIDTH-1:0] model_1r1w   [DEPTH];
  logic [ WIDTH-1:0] expect_1rw;
  logic [ WIDTH-1:0] expect_1r1w;
  logic              check_1rw;
  logic              check_1r1w;
  int                same_address;
  int                same_row;

  if (TEST_1RW) begin : g_1rw
    ptl_ram_1rw #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) ram_1rw (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_no_1rw
    assign rdata = '0;
  end

  if (TEST_1R1W) begin : g_1r1w
    ptl_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) ram_1r1w (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );
  end else begin : g_no_1r1w
    assign rd_data = '0;
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Half of the addresses fall in a window across a bank boundary
  function automatic logic [ADDR_W-1:0] random_address();
    int unsigned base;
    base = (DEPTH > 64) ? DEPTH / 2 - 32 : 0;
    if ($urandom_range(1) == 0) begin
      return ADDR_W'(base + $urandom_range((DEPTH > 64) ? 63 : DEPTH - 1));
    end
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  // With +trace every cycle's read data is printed, so that the macro and
  // flop builds can be compared line by line
  bit trace;

  task automatic check_reads();
    if (trace) begin
      $display("trace %0dx%0d %0t %h %h", DEPTH, WIDTH, $time, rdata, rd_data);
    end
    if (TEST_1RW && check_1rw && rdata !== expect_1rw) begin
      errors++;
      $error("%0dx%0d 1rw read %h, expected %h", DEPTH, WIDTH, rdata, expect_1rw);
    end
    if (TEST_1R1W && check_1r1w && rd_data !== expect_1r1w) begin
      errors++;
      $error("%0dx%0d 1r1w read %h, expected %h", DEPTH, WIDTH, rd_data, expect_1r1w);
    end
  endtask

  initial begin
    trace = $test$plusargs("trace");
    done = 1'b0;
    errors = 0;
    same_address = 0;
    same_row = 0;
    check_1rw = 1'b0;
    check_1r1w = 1'b0;
    en = 1'b0;
    we = 1'b0;
    rd_en = 1'b0;
    wr_en = 1'b0;
    addr = '0;
    rd_addr = '0;
    wr_addr = '0;
    wdata = '0;
    wr_data = '0;

    // Fill both so that every read is defined
    for (int unsigned index = 0; index < DEPTH; index++) begin
      @(negedge clk);
      en = 1'b1;
      we = 1'b1;
      addr = ADDR_W'(index);
      wdata = random_word();
      model_1rw[index] = wdata;
      wr_en = 1'b1;
      wr_addr = ADDR_W'(index);
      wr_data = random_word();
      model_1r1w[index] = wr_data;
    end

    for (int unsigned op = 0; op < OPS; op++) begin
      @(negedge clk);
      check_reads();
      en = ($urandom_range(3) != 0);
      we = 1'($urandom_range(1));
      addr = random_address();
      wdata = random_word();
      if (en && !we) begin
        expect_1rw = model_1rw[addr];
        check_1rw  = 1'b1;
      end
      if (en && we) model_1rw[addr] = wdata;

      rd_en   = 1'($urandom_range(1));
      wr_en   = 1'($urandom_range(1));
      rd_addr = random_address();
      case ($urandom_range(
          7
      ))
        0, 1: wr_addr = rd_addr;
        2: wr_addr = rd_addr ^ ADDR_W'(1);
        default: wr_addr = random_address();
      endcase
      wr_data = random_word();
      if (rd_en) begin
        expect_1r1w = model_1r1w[rd_addr];
        check_1r1w  = 1'b1;
        if (wr_en && wr_addr == rd_addr) same_address++;
        if (wr_en && (wr_addr >> 3) == (rd_addr >> 3) && wr_addr != rd_addr) same_row++;
      end
      if (wr_en) model_1r1w[wr_addr] = wr_data;
    end

    // Idle cycles hold the last read
    @(negedge clk);
    check_reads();
    en = 1'b0;
    rd_en = 1'b0;
    wr_en = 1'b0;
    repeat (3) begin
      @(negedge clk);
      check_reads();
    end

    if (TEST_1R1W && (same_address < OPS / 20 || same_row < OPS / 40)) begin
      errors++;
      $error("%0dx%0d: only %0d same-address and %0d same-row collisions", DEPTH, WIDTH,
             same_address, same_row);
    end
    done = 1'b1;
  end

endmodule
