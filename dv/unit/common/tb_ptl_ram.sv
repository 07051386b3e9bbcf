// RAM wrappers against an array model
module tb;

  localparam int unsigned DEPTH = 40;
  localparam int unsigned WIDTH = 24;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned OPS = 20000;

  logic              clk;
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
  int                errors;
  int                same_address;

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

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Read data appears after the edge that took the read and holds until the next read
  task automatic check_reads();
    if (check_1rw && rdata !== expect_1rw) begin
      errors++;
      $error("1rw read %h, expected %h", rdata, expect_1rw);
    end
    if (check_1r1w && rd_data !== expect_1r1w) begin
      errors++;
      $error("1r1w read %h, expected %h", rd_data, expect_1r1w);
    end
  endtask

  initial begin
    errors = 0;
    same_address = 0;
    check_1rw = 1'b0;
    check_1r1w = 1'b0;
    en = 1'b0;
    we = 1'b0;
    rd_en = 1'b0;
    wr_en = 1'b0;

    // Fill both so that every read is defined
    for (int i = 0; i < DEPTH; i++) begin
      @(negedge clk);
      en = 1'b1;
      we = 1'b1;
      addr = ADDR_W'(i);
      wdata = WIDTH'($urandom());
      model_1rw[i] = wdata;
      wr_en = 1'b1;
      wr_addr = ADDR_W'(i);
      wr_data = WIDTH'($urandom());
      model_1r1w[i] = wr_data;
    end

    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      check_reads();
      en = ($urandom_range(3) != 0);
      we = $urandom_range(1);
      addr = ADDR_W'($urandom_range(DEPTH - 1));
      wdata = WIDTH'($urandom());
      if (en && !we) begin
        expect_1rw = model_1rw[addr];
        check_1rw  = 1'b1;
      end
      if (en && we) model_1rw[addr] = wdata;

      rd_en   = $urandom_range(1);
      wr_en   = $urandom_range(1);
      rd_addr = ADDR_W'($urandom_range(DEPTH - 1));
      wr_addr = ($urandom_range(3) == 0) ? rd_addr : ADDR_W'($urandom_range(DEPTH - 1));
      wr_data = WIDTH'($urandom());
      if (rd_en) begin
        expect_1r1w = model_1r1w[rd_addr];
        check_1r1w  = 1'b1;
        if (wr_en && wr_addr == rd_addr) same_address++;
      end
      if (wr_en) model_1r1w[wr_addr] = wr_data;
    end
    @(negedge clk);
    check_reads();
    en = 1'b0;
    rd_en = 1'b0;
    wr_en = 1'b0;
    repeat (2) begin
      @(negedge clk);
      check_reads();
    end

    if (same_address < 100) begin
      $error("only %0d reads met a write of the same address", same_address);
    end else if (errors == 0) begin
      $display("PASS tb_ptl_ram");
    end
    $finish;
  end

endmodule
