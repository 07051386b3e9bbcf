// One bank of 64-bit counters in a two-port RAM. Each cycle one request is
// taken, read, added to and written back from a register four cycles later.
// The three updates ahead of a request have not reached the RAM when it is
// read, so their results are forwarded. A window read goes through the same
// pipeline and returns the value with those updates included. After reset the
// bank clears every counter before it takes any request.
module ptl_stats_bank #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned NUM_REQ = 4,
    parameter int unsigned AMOUNT_W = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $unsigned($clog2(DEPTH)) : 1,
    localparam int unsigned COUNT_W = 64
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [NUM_REQ-1:0]               req_valid,
    input  logic [NUM_REQ-1:0][  ADDR_W-1:0] req_addr,
    input  logic [NUM_REQ-1:0][AMOUNT_W-1:0] req_amount,
    output logic [NUM_REQ-1:0]               req_ready,
    input  logic                             read_valid,
    input  logic [ ADDR_W-1:0]               read_addr,
    output logic                             read_ready,
    output logic                             result_valid,
    output logic [COUNT_W-1:0]               result_value,
    output logic                             init_done
);

  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  typedef struct packed {
    logic                valid;
    logic                read;
    logic [ADDR_W-1:0]   addr;
    logic [AMOUNT_W-1:0] amount;
  } stage_t;

  // Clear sweep
  logic              clearing;
  logic [ADDR_W-1:0] clear_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing   <= 1'b1;
      clear_addr <= '0;
    end else if (clearing) begin
      clear_addr <= clear_addr + 1'b1;
      if (clear_addr == LAST_ADDR) begin
        clearing <= 1'b0;
      end
    end
  end

  assign init_done = !clearing;

  // Selection, window reads first
  logic   [NUM_REQ-1:0] grant;
  logic                 take_update;
  stage_t               pick;

  assign read_ready  = read_valid && !clearing;
  assign take_update = !clearing && !read_valid;

  ptl_rr_arb #(
      .N(NUM_REQ)
  ) arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req_valid),
      .advance(take_update),
      .grant  (grant)
  );

  assign req_ready = take_update ? grant : '0;

  always_comb begin
    pick = '0;
    if (read_ready) begin
      pick.valid = 1'b1;
      pick.read  = 1'b1;
      pick.addr  = read_addr;
    end else begin
      for (int unsigned r = 0; r < NUM_REQ; r++) begin
        if (req_ready[r]) begin
          pick.valid  = 1'b1;
          pick.addr   = req_addr[r];
          pick.amount = req_amount[r];
        end
      end
    end
  end

  // Read, register, add and write
  stage_t               stage_1;
  stage_t               stage_2;
  logic                 written_1_valid;
  logic   [ ADDR_W-1:0] written_1_addr;
  logic   [COUNT_W-1:0] written_1_value;
  logic                 written_2_valid;
  logic   [ ADDR_W-1:0] written_2_addr;
  logic   [COUNT_W-1:0] written_2_value;
  logic   [COUNT_W-1:0] written_3_value;
  logic                 forward_1;
  logic                 forward_2;
  logic                 forward_3;
  logic   [COUNT_W-1:0] ram_rd_data;
  logic   [COUNT_W-1:0] read_q;
  logic   [COUNT_W-1:0] base;
  logic   [COUNT_W-1:0] sum;
  logic                 ram_wr_en;
  logic   [ ADDR_W-1:0] ram_wr_addr;
  logic   [COUNT_W-1:0] ram_wr_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_1 <= '0;
      stage_2 <= '0;
    end else begin
      stage_1 <= pick;
      stage_2 <= stage_1;
    end
  end

  // Forwarding choice is made a cycle early against the writes it will meet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_1 <= 1'b0;
      forward_2 <= 1'b0;
      forward_3 <= 1'b0;
    end else begin
      forward_1 <= stage_2.valid && !stage_2.read && stage_2.addr == stage_1.addr;
      forward_2 <= written_1_valid && written_1_addr == stage_1.addr;
      forward_3 <= written_2_valid && written_2_addr == stage_1.addr;
    end
  end

  always_ff @(posedge clk) begin
    read_q <= ram_rd_data;
  end

  always_comb begin
    if (forward_1) begin
      base = written_1_value;
    end else if (forward_2) begin
      base = written_2_value;
    end else if (forward_3) begin
      base = written_3_value;
    end else begin
      base = read_q;
    end
  end

  assign sum = base + COUNT_W'(stage_2.amount);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_1_valid <= 1'b0;
      written_2_valid <= 1'b0;
    end else begin
      written_1_valid <= stage_2.valid && !stage_2.read;
      written_2_valid <= written_1_valid;
    end
  end

  always_ff @(posedge clk) begin
    written_1_addr  <= stage_2.addr;
    written_1_value <= sum;
    written_2_addr  <= written_1_addr;
    written_2_value <= written_1_value;
    written_3_value <= written_2_value;
  end

  // The RAM is written from the registered sum, away from the adder
  assign ram_wr_en   = clearing || written_1_valid;
  assign ram_wr_addr = clearing ? clear_addr : written_1_addr;
  assign ram_wr_data = clearing ? '0 : written_1_value;

  ptl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(COUNT_W)
  ) counters (
      .clk    (clk),
      .rd_en  (pick.valid),
      .rd_addr(pick.addr),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  // Window read result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= stage_2.valid && stage_2.read;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_2.valid && stage_2.read) begin
      result_value <= base;
    end
  end

endmodule
