// Statistics counters. Drop events and counter events are queued per source
// and bank, and two banks of 64-bit counters (port and global counters, and
// per-stream counters) each take one update per cycle. Software reads a
// counter through STAT_SEL, STAT_LO and STAT_HI.
module ptl_stats
  import ptl_pkg::*;
#(
    parameter int unsigned NUM_DROP_SRC  = 3,
    parameter int unsigned NUM_COUNT_SRC = 4,
    parameter int unsigned STREAMS       = NUM_STREAMS,
    parameter int unsigned FIFO_DEPTH    = 8
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  reg_req_t                            reg_req,
    output reg_rsp_t                            reg_rsp,
    input  logic      [ NUM_DROP_SRC-1:0]       drop_valid,
    input  drop_evt_t [ NUM_DROP_SRC-1:0]       drop_evt,
    input  logic      [NUM_COUNT_SRC-1:0]       count_valid,
    input  logic      [NUM_COUNT_SRC-1:0][15:0] count_index,
    input  logic      [NUM_COUNT_SRC-1:0][15:0] count_amount,
    output logic                                stats_init_done,
    output logic                                stats_overflow
);

  localparam logic [REG_ADDR_W-1:0] STAT_SEL = 16'h1400;
  localparam logic [REG_ADDR_W-1:0] STAT_LO = 16'h1404;
  localparam logic [REG_ADDR_W-1:0] STAT_HI = 16'h1408;

  // Counter index map
  localparam int unsigned PORT_DEPTH = 1024;
  localparam int unsigned PORT_ADDR_W = 10;
  localparam int unsigned STREAM_DEPTH = 16 * STREAMS;
  localparam int unsigned STREAM_ADDR_W = $unsigned($clog2(STREAM_DEPTH));
  localparam logic [15:0] STREAM_BASE = 16'h1000;
  localparam logic [5:0] DROP_OFFSET = 6'd32;

  localparam int unsigned NUM_SRC = NUM_DROP_SRC + NUM_COUNT_SRC;
  localparam int unsigned AMOUNT_W = 16;

  typedef struct packed {
    logic [PORT_ADDR_W-1:0] addr;
    logic [AMOUNT_W-1:0]    amount;
  } port_entry_t;

  typedef struct packed {
    logic [STREAM_ADDR_W-1:0] addr;
    logic [AMOUNT_W-1:0]      amount;
  } stream_entry_t;

  // Per-stream counter of a drop reason, zero where the stream has none
  function automatic logic [3:0] stream_offset(input drop_reason_e reason);
    logic [3:0] offset;
    offset = 4'd0;
    if (reason == DROP_FILTER) offset = 4'd2;
    if (reason == DROP_GATE) offset = 4'd3;
    if (reason == DROP_SDU) offset = 4'd4;
    if (reason == DROP_METER) offset = 4'd5;
    if (reason == DROP_DUPLICATE) offset = 4'd7;
    if (reason == DROP_ROGUE) offset = 4'd8;
    if (reason == DROP_OUT_OF_ORDER) offset = 4'd9;
    return offset;
  endfunction

  // Events to bank entries
  logic          [NUM_SRC-1:0] port_push;
  port_entry_t   [NUM_SRC-1:0] port_push_entry;
  logic          [NUM_SRC-1:0] stream_push;
  stream_entry_t [NUM_SRC-1:0] stream_push_entry;

  always_comb begin
    for (int unsigned d = 0; d < NUM_DROP_SRC; d++) begin
      port_push[d] = drop_valid[d];
      port_push_entry[d].addr = {drop_evt[d].port, DROP_OFFSET} + PORT_ADDR_W'(drop_evt[d].reason);
      port_push_entry[d].amount = AMOUNT_W'(1);
      stream_push[d] = drop_valid[d] && drop_evt[d].stream_valid &&
          stream_offset(drop_evt[d].reason) != '0 && 32'(drop_evt[d].stream) < STREAMS;
      stream_push_entry[d].addr = STREAM_ADDR_W'(16'({
        drop_evt[d].stream, stream_offset(drop_evt[d].reason)
      }));
      stream_push_entry[d].amount = AMOUNT_W'(1);
    end
    for (int unsigned c = 0; c < NUM_COUNT_SRC; c++) begin
      port_push[NUM_DROP_SRC+c] = count_valid[c] && count_index[c] < 16'(PORT_DEPTH);
      port_push_entry[NUM_DROP_SRC+c].addr = count_index[c][PORT_ADDR_W-1:0];
      port_push_entry[NUM_DROP_SRC+c].amount = count_amount[c];
      stream_push[NUM_DROP_SRC+c] = count_valid[c] && count_index[c] >= STREAM_BASE &&
          32'(count_index[c] - STREAM_BASE) < STREAM_DEPTH;
      stream_push_entry[NUM_DROP_SRC+c].addr = STREAM_ADDR_W'(count_index[c] - STREAM_BASE);
      stream_push_entry[NUM_DROP_SRC+c].amount = count_amount[c];
    end
  end

  // Queues per source and bank
  logic          [NUM_SRC-1:0]                    port_full;
  logic          [NUM_SRC-1:0]                    port_empty;
  port_entry_t   [NUM_SRC-1:0]                    port_head;
  logic          [NUM_SRC-1:0]                    port_pop;
  logic          [NUM_SRC-1:0]                    stream_full;
  logic          [NUM_SRC-1:0]                    stream_empty;
  stream_entry_t [NUM_SRC-1:0]                    stream_head;
  logic          [NUM_SRC-1:0]                    stream_pop;
  logic          [NUM_SRC-1:0][  PORT_ADDR_W-1:0] port_req_addr;
  logic          [NUM_SRC-1:0][     AMOUNT_W-1:0] port_req_amount;
  logic          [NUM_SRC-1:0][STREAM_ADDR_W-1:0] stream_req_addr;
  logic          [NUM_SRC-1:0][     AMOUNT_W-1:0] stream_req_amount;

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_source
    /* verilator lint_off UNUSEDSIGNAL */
    // Fill levels are not needed, only full and empty
    wire [$clog2(FIFO_DEPTH+1)-1:0] port_count;
    wire [$clog2(FIFO_DEPTH+1)-1:0] stream_count;
    /* verilator lint_on UNUSEDSIGNAL */

    ptl_fifo #(
        .WIDTH($bits(port_entry_t)),
        .DEPTH(FIFO_DEPTH)
    ) port_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (port_push[s] && !port_full[s]),
        .push_data(port_push_entry[s]),
        .full     (port_full[s]),
        .pop      (port_pop[s]),
        .pop_data (port_head[s]),
        .empty    (port_empty[s]),
        .count    (port_count)
    );

    ptl_fifo #(
        .WIDTH($bits(stream_entry_t)),
        .DEPTH(FIFO_DEPTH)
    ) stream_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (stream_push[s] && !stream_full[s]),
        .push_data(stream_push_entry[s]),
        .full     (stream_full[s]),
        .pop      (stream_pop[s]),
        .pop_data (stream_head[s]),
        .empty    (stream_empty[s]),
        .count    (stream_count)
    );

    assign port_req_addr[s]     = port_head[s].addr;
    assign port_req_amount[s]   = port_head[s].amount;
    assign stream_req_addr[s]   = stream_head[s].addr;
    assign stream_req_amount[s] = stream_head[s].amount;
  end

  // An event that finds its queue full is lost, and the loss is remembered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_overflow <= 1'b0;
    end else if (|(port_push & port_full) || |(stream_push & stream_full)) begin
      stats_overflow <= 1'b1;
    end
  end

  // Register window
  typedef enum logic [1:0] {
    WIN_IDLE,
    WIN_READ,
    WIN_WAIT
  } window_state_e;

  window_state_e        window_state;
  logic          [15:0] select_index;
  logic                 select_auto;
  logic          [31:0] latched_high;
  logic                 in_port_bank;
  logic                 in_stream_bank;
  logic                 port_read_ready;
  logic                 stream_read_ready;
  logic                 port_result_valid;
  logic          [63:0] port_result;
  logic                 stream_result_valid;
  logic          [63:0] stream_result;
  logic                 port_bank_done;
  logic                 stream_bank_done;
  logic          [15:0] stream_select;

  assign stream_select  = select_index - STREAM_BASE;
  assign in_port_bank   = select_index < 16'(PORT_DEPTH);
  assign in_stream_bank = select_index >= STREAM_BASE && 32'(stream_select) < STREAM_DEPTH;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_state <= WIN_IDLE;
      select_index <= '0;
      select_auto  <= 1'b0;
      latched_high <= '0;
      reg_rsp      <= '0;
    end else begin
      reg_rsp <= '0;
      case (window_state)
        WIN_IDLE: begin
          if (reg_req.valid) begin
            case (reg_req.addr)
              STAT_SEL: begin
                reg_rsp.ack <= 1'b1;
                if (reg_req.write) begin
                  select_index <= reg_req.wdata[15:0];
                  select_auto  <= reg_req.wdata[31];
                end else begin
                  reg_rsp.rdata <= {select_auto, 15'b0, select_index};
                end
              end
              STAT_LO: begin
                if (reg_req.write) begin
                  reg_rsp.ack <= 1'b1;
                end else if (in_port_bank || in_stream_bank) begin
                  window_state <= WIN_READ;
                end else begin
                  reg_rsp.ack  <= 1'b1;
                  latched_high <= '0;
                end
              end
              STAT_HI: begin
                reg_rsp.ack <= 1'b1;
                if (!reg_req.write) begin
                  reg_rsp.rdata <= latched_high;
                  if (select_auto) select_index <= select_index + 1'b1;
                end
              end
              default: begin
                reg_rsp.ack <= 1'b1;
                reg_rsp.err <= 1'b1;
              end
            endcase
          end
        end
        WIN_READ: begin
          if (port_read_ready || stream_read_ready) begin
            window_state <= WIN_WAIT;
          end
        end
        WIN_WAIT: begin
          if (port_result_valid || stream_result_valid) begin
            reg_rsp.ack   <= 1'b1;
            reg_rsp.rdata <= port_result_valid ? port_result[31:0] : stream_result[31:0];
            latched_high  <= port_result_valid ? port_result[63:32] : stream_result[63:32];
            window_state  <= WIN_IDLE;
          end
        end
        default: window_state <= WIN_IDLE;
      endcase
    end
  end

  // Banks
  ptl_stats_bank #(
      .DEPTH  (PORT_DEPTH),
      .NUM_REQ(NUM_SRC)
  ) port_bank (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (~port_empty),
      .req_addr    (port_req_addr),
      .req_amount  (port_req_amount),
      .req_ready   (port_pop),
      .read_valid  (window_state == WIN_READ && in_port_bank),
      .read_addr   (select_index[PORT_ADDR_W-1:0]),
      .read_ready  (port_read_ready),
      .result_valid(port_result_valid),
      .result_value(port_result),
      .init_done   (port_bank_done)
  );

  ptl_stats_bank #(
      .DEPTH  (STREAM_DEPTH),
      .NUM_REQ(NUM_SRC)
  ) stream_bank (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (~stream_empty),
      .req_addr    (stream_req_addr),
      .req_amount  (stream_req_amount),
      .req_ready   (stream_pop),
      .read_valid  (window_state == WIN_READ && in_stream_bank),
      .read_addr   (stream_select[STREAM_ADDR_W-1:0]),
      .read_ready  (stream_read_ready),
      .result_valid(stream_result_valid),
      .result_value(stream_result),
      .init_done   (stream_bank_done)
  );

  assign stats_init_done = port_bank_done && stream_bank_done;

endmodule
