// Statistics counters. The frame and byte counters of each port (64p+0 to
// 64p+3) sit in four lanes, the drop counters (64p+32 onward) in a drop bank,
// the other port and global counters in a general bank and the per-stream
// counters in a stream bank, each a read-modify-write pipeline taking one
// update a cycle. Drop events are summed per port and reason and flushed into
// the drop bank, and every count source has a staging register and a queue.
// Each bank serves the sources that cannot wait first, then a window read,
// then the waiting sources round robin, and count_ready holds a waiting source
// off while its stage and queue are full.
module ptl_stats
  import ptl_pkg::*;
#(
    parameter int unsigned                     NUM_DROP_SRC  = 4,
    parameter int unsigned                     NUM_COUNT_SRC = 7,
    parameter int unsigned                     STREAMS       = NUM_STREAMS,
    parameter int unsigned                     FIFO_DEPTH    = 8,
    // Count sources that hold an event while count_ready is low
    parameter logic        [NUM_COUNT_SRC-1:0] COUNT_WAITS   = 7'b111_1100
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
    output logic      [NUM_COUNT_SRC-1:0]       count_ready,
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

  // Lanes of the port counters: 0 to 3 hold 64p+0 to 64p+3, then the general
  // and the drop bank, each of 16 ports by 32 counters
  localparam int unsigned NUM_TRAFFIC_LANES = 4;
  localparam int unsigned GENERAL_LANE = NUM_TRAFFIC_LANES;
  localparam int unsigned DROP_LANE = NUM_TRAFFIC_LANES + 1;
  localparam int unsigned NUM_LANES = NUM_TRAFFIC_LANES + 2;
  localparam int unsigned LANE_W = 3;
  localparam int unsigned TRAFFIC_DEPTH = 16;
  localparam int unsigned TRAFFIC_ADDR_W = 4;
  localparam int unsigned HALF_DEPTH = 512;
  localparam int unsigned HALF_ADDR_W = 9;

  localparam int unsigned NUM_SRC = NUM_DROP_SRC + NUM_COUNT_SRC;
  localparam int unsigned AMOUNT_W = 32;
  localparam int unsigned ACC_W = 14;
  localparam int unsigned ENTRY_ADDR_W = (STREAM_ADDR_W > PORT_ADDR_W) ? STREAM_ADDR_W : PORT_ADDR_W;
  localparam logic [NUM_SRC-1:0] SOURCE_WAITS = {COUNT_WAITS, {NUM_DROP_SRC{1'b0}}};

  // Kinds of entry
  localparam int unsigned NUM_KINDS = 2;
  localparam int unsigned KIND_PORT = 0;
  localparam int unsigned KIND_STREAM = 1;

  typedef struct packed {
    logic [ENTRY_ADDR_W-1:0] addr;
    logic [AMOUNT_W-1:0]     amount;
  } entry_t;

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

  function automatic logic [LANE_W-1:0] lane_of(input logic [5:0] offset);
    if (offset[5]) begin
      return LANE_W'(DROP_LANE);
    end
    if (offset[4:2] == 3'd0) begin
      return LANE_W'(offset[1:0]);
    end
    return LANE_W'(GENERAL_LANE);
  endfunction

  // Events to entries. Port counters of the drop sources go to the
  // accumulators instead.
  logic   [NUM_KINDS-1:0][NUM_SRC-1:0] in_valid;
  entry_t [NUM_KINDS-1:0][NUM_SRC-1:0] in_entry;
  logic   [NUM_KINDS-1:0][NUM_SRC-1:0] has_space;

  always_comb begin
    in_valid = '0;
    in_entry = '0;
    for (int unsigned d = 0; d < NUM_DROP_SRC; d++) begin
      in_valid[KIND_STREAM][d] = drop_valid[d] && drop_evt[d].stream_valid &&
          stream_offset(drop_evt[d].reason) != '0 && 32'(drop_evt[d].stream) < STREAMS;
      in_entry[KIND_STREAM][d].addr = ENTRY_ADDR_W'(16'({
        drop_evt[d].stream, stream_offset(drop_evt[d].reason)
      }));
      in_entry[KIND_STREAM][d].amount = AMOUNT_W'(1'b1);
    end
    for (int unsigned c = 0; c < NUM_COUNT_SRC; c++) begin
      in_valid[KIND_PORT][NUM_DROP_SRC+c] = count_valid[c] && count_ready[c] &&
          count_index[c] < 16'(PORT_DEPTH);
      in_entry[KIND_PORT][NUM_DROP_SRC+c].addr = ENTRY_ADDR_W'(count_index[c][PORT_ADDR_W-1:0]);
      in_entry[KIND_PORT][NUM_DROP_SRC+c].amount = AMOUNT_W'(count_amount[c]);
      in_valid[KIND_STREAM][NUM_DROP_SRC+c] = count_valid[c] && count_ready[c] &&
          count_index[c] >= STREAM_BASE && 32'(count_index[c] - STREAM_BASE) < STREAM_DEPTH;
      in_entry[KIND_STREAM][NUM_DROP_SRC+c].addr = ENTRY_ADDR_W'(count_index[c] - STREAM_BASE);
      in_entry[KIND_STREAM][NUM_DROP_SRC+c].amount = AMOUNT_W'(count_amount[c]);
    end
  end

  // A waiting source is taken while both of its stages can load, which only
  // registers decide
  always_comb begin
    for (int unsigned c = 0; c < NUM_COUNT_SRC; c++) begin
      count_ready[c] = !COUNT_WAITS[c] ||
          (has_space[KIND_PORT][NUM_DROP_SRC+c] && has_space[KIND_STREAM][NUM_DROP_SRC+c]);
    end
  end

  // Staging and queue per source and kind
  logic   [NUM_KINDS-1:0][NUM_SRC-1:0] queue_full;
  logic   [NUM_KINDS-1:0][NUM_SRC-1:0] queue_empty;
  logic   [NUM_KINDS-1:0][NUM_SRC-1:0] queue_pop;
  entry_t [NUM_KINDS-1:0][NUM_SRC-1:0] queue_head;
  logic   [NUM_KINDS-1:0][NUM_SRC-1:0] event_lost;

  for (genvar k = 0; k < NUM_KINDS; k++) begin : g_kind
    for (genvar s = 0; s < NUM_SRC; s++) begin : g_source
      if (k == KIND_PORT && s < NUM_DROP_SRC) begin : g_accumulated
        assign has_space[k][s]   = 1'b1;
        assign queue_full[k][s]  = 1'b0;
        assign queue_empty[k][s] = 1'b1;
        assign queue_head[k][s]  = '0;
        assign event_lost[k][s]  = 1'b0;
      end else begin : g_staged
        logic   stage_valid;
        entry_t stage;
        logic   merge;
        logic   push;
        logic   load;

        // A staged entry waits while its queue holds work, so that it can keep
        // merging. It is pushed once the queue is empty or a new counter comes.
        // The merge stops at half the amount range to avoid a carry out.
        assign merge = in_valid[k][s] && stage_valid && stage.addr == in_entry[k][s].addr &&
            !stage.amount[AMOUNT_W-1];
        assign push = stage_valid && !merge && !queue_full[k][s] &&
            (in_valid[k][s] || queue_empty[k][s]);
        assign load = in_valid[k][s] && !merge && (!stage_valid || push);
        assign event_lost[k][s] = in_valid[k][s] && !merge && !load;
        assign has_space[k][s] = !stage_valid || !queue_full[k][s];

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            stage_valid <= 1'b0;
          end else if (load) begin
            stage_valid <= 1'b1;
          end else if (push) begin
            stage_valid <= 1'b0;
          end
        end

        always_ff @(posedge clk) begin
          if (merge) begin
            stage.amount <= stage.amount + in_entry[k][s].amount;
          end else if (load) begin
            stage <= in_entry[k][s];
          end
        end

        /* verilator lint_off UNUSEDSIGNAL */
        // Fill level is not needed, only full and empty
        logic [$clog2(FIFO_DEPTH+1)-1:0] count;
        /* verilator lint_on UNUSEDSIGNAL */

        ptl_fifo #(
            .WIDTH($bits(entry_t)),
            .DEPTH(FIFO_DEPTH)
        ) queue (
            .clk      (clk),
            .rst_n    (rst_n),
            .push     (push),
            .push_data(stage),
            .full     (queue_full[k][s]),
            .pop      (queue_pop[k][s]),
            .pop_data (queue_head[k][s]),
            .empty    (queue_empty[k][s]),
            .count    (count)
        );
      end
    end
  end

  // Register window
  typedef enum logic [1:0] {
    WIN_IDLE,
    WIN_READ,
    WIN_WAIT
  } window_state_e;

  window_state_e                         window_state;
  logic          [           15:0]       select_index;
  logic                                  select_auto;
  logic          [           31:0]       latched_high;
  logic                                  in_port_bank;
  logic                                  in_stream_bank;
  logic          [     LANE_W-1:0]       select_lane;
  logic          [HALF_ADDR_W-1:0]       select_half;
  logic          [           15:0]       stream_select;
  logic          [  NUM_LANES-1:0]       lane_urgent;
  logic          [  NUM_LANES-1:0]       lane_read_valid;
  logic          [  NUM_LANES-1:0]       lane_read_ready;
  logic          [  NUM_LANES-1:0]       lane_result_valid;
  logic          [  NUM_LANES-1:0]       lane_done;
  logic          [  NUM_LANES-1:0][63:0] lane_result;
  logic                                  stream_urgent;
  logic                                  stream_read_valid;
  logic                                  stream_read_ready;
  logic                                  stream_result_valid;
  logic          [           63:0]       stream_result;
  logic                                  stream_bank_done;
  logic          [        ACC_W:0]       peek_held;
  logic                                  drop_sum_valid;
  logic          [           63:0]       drop_sum;
  logic                                  read_taken;
  logic                                  result_valid;
  logic          [           63:0]       result;

  assign stream_select  = select_index - STREAM_BASE;
  assign in_port_bank   = select_index < 16'(PORT_DEPTH);
  assign in_stream_bank = select_index >= STREAM_BASE && 32'(stream_select) < STREAM_DEPTH;
  assign select_lane    = lane_of(select_index[5:0]);
  assign select_half    = {select_index[9:6], select_index[4:0]};

  always_comb begin
    lane_read_valid   = '0;
    stream_read_valid = window_state == WIN_READ && in_stream_bank && !stream_urgent;
    read_taken        = stream_read_ready;
    result_valid      = stream_result_valid || drop_sum_valid;
    result            = drop_sum_valid ? drop_sum : stream_result;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      lane_read_valid[lane] = window_state == WIN_READ && in_port_bank &&
          select_lane == LANE_W'($unsigned(lane)) && !lane_urgent[lane];
      if (lane_read_ready[lane]) read_taken = 1'b1;
      if (lane_result_valid[lane] && lane != DROP_LANE) begin
        result_valid = 1'b1;
        result       = lane_result[lane];
      end
    end
  end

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
                  if (reg_req.wstrb[0]) select_index[7:0] <= reg_req.wdata[7:0];
                  if (reg_req.wstrb[1]) select_index[15:8] <= reg_req.wdata[15:8];
                  if (reg_req.wstrb[3]) select_auto <= reg_req.wdata[31];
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
          if (read_taken) begin
            window_state <= WIN_WAIT;
          end
        end
        WIN_WAIT: begin
          if (result_valid) begin
            reg_rsp.ack   <= 1'b1;
            reg_rsp.rdata <= result[31:0];
            latched_high  <= result[63:32];
            window_state  <= WIN_IDLE;
          end
        end
        default: window_state <= WIN_IDLE;
      endcase
    end
  end

  // Drop accumulators
  logic                   flush_valid;
  logic [HALF_ADDR_W-1:0] flush_addr;
  logic [      ACC_W-1:0] flush_amount;
  logic                   flush_ready;
  logic [        ACC_W:0] peek_amount;
  logic                   drops_overflow;

  ptl_stats_drops #(
      .NUM_SRC(NUM_DROP_SRC),
      .ACC_W  (ACC_W)
  ) drops (
      .clk         (clk),
      .rst_n       (rst_n),
      .drop_valid  (drop_valid),
      .drop_evt    (drop_evt),
      .flush_valid (flush_valid),
      .flush_addr  (flush_addr),
      .flush_amount(flush_amount),
      .flush_ready (flush_ready),
      .peek_addr   (select_half),
      .peek_amount (peek_amount),
      .overflow    (drops_overflow)
  );

  // A lost event or a wrapped accumulator is remembered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_overflow <= 1'b0;
    end else if (event_lost != '0 || drops_overflow) begin
      stats_overflow <= 1'b1;
    end
  end

  // A read of a drop counter adds what the accumulator and the flush register
  // held in the cycle the read took its bank slot. The sum is registered, so
  // these reads answer one cycle after those of the other banks.
  always_ff @(posedge clk) begin
    if (lane_read_ready[DROP_LANE]) begin
      peek_held <= peek_amount;
    end
    if (lane_result_valid[DROP_LANE]) begin
      drop_sum <= lane_result[DROP_LANE] + 64'(peek_held);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_sum_valid <= 1'b0;
    end else begin
      drop_sum_valid <= lane_result_valid[DROP_LANE];
    end
  end

  // Requests of the port lanes. While a source that cannot wait asks for a
  // lane, only those sources are offered to it and the window read is held.
  logic   [    NUM_LANES-1:0][NUM_COUNT_SRC-1:0] lane_request;
  logic   [    NUM_LANES-1:0][NUM_COUNT_SRC-1:0] lane_offer;
  logic   [    NUM_LANES-1:0][NUM_COUNT_SRC-1:0] lane_ready;
  logic   [NUM_COUNT_SRC-1:0]                    port_pop;
  entry_t [NUM_COUNT_SRC-1:0]                    port_head;

  always_comb begin
    port_pop = '0;
    for (int unsigned c = 0; c < NUM_COUNT_SRC; c++) begin
      port_head[c] = queue_head[KIND_PORT][NUM_DROP_SRC+c];
    end
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      for (int unsigned c = 0; c < NUM_COUNT_SRC; c++) begin
        lane_request[lane][c] = !queue_empty[KIND_PORT][NUM_DROP_SRC+c] &&
            lane_of(port_head[c].addr[5:0]) == LANE_W'($unsigned(lane));
      end
      lane_urgent[lane] = (lane_request[lane] & ~COUNT_WAITS) != '0;
      lane_offer[lane] = lane_urgent[lane] ? lane_request[lane] & ~COUNT_WAITS : lane_request[lane];
      port_pop |= lane_ready[lane];
    end
  end

  assign queue_pop[KIND_PORT] = {port_pop, {NUM_DROP_SRC{1'b0}}};

  for (genvar lane = 0; lane < NUM_TRAFFIC_LANES; lane++) begin : g_traffic_lane
    logic [NUM_COUNT_SRC-1:0][TRAFFIC_ADDR_W-1:0] request_addr;
    logic [NUM_COUNT_SRC-1:0][      AMOUNT_W-1:0] request_amount;

    always_comb begin
      for (int unsigned c = 0; c < NUM_COUNT_SRC; c++) begin
        request_addr[c]   = port_head[c].addr[PORT_ADDR_W-1:PORT_ADDR_W-TRAFFIC_ADDR_W];
        request_amount[c] = port_head[c].amount;
      end
    end

    ptl_stats_bank #(
        .DEPTH   (TRAFFIC_DEPTH),
        .NUM_REQ (NUM_COUNT_SRC),
        .AMOUNT_W(AMOUNT_W)
    ) bank (
        .clk         (clk),
        .rst_n       (rst_n),
        .req_valid   (lane_offer[lane]),
        .req_addr    (request_addr),
        .req_amount  (request_amount),
        .req_ready   (lane_ready[lane]),
        .read_valid  (lane_read_valid[lane]),
        .read_addr   (select_index[PORT_ADDR_W-1:PORT_ADDR_W-TRAFFIC_ADDR_W]),
        .read_ready  (lane_read_ready[lane]),
        .result_valid(lane_result_valid[lane]),
        .result_value(lane_result[lane]),
        .init_done   (lane_done[lane])
    );
  end

  // General bank
  logic [NUM_COUNT_SRC-1:0][HALF_ADDR_W-1:0] half_request_addr;
  logic [NUM_COUNT_SRC-1:0][   AMOUNT_W-1:0] half_request_amount;

  always_comb begin
    for (int unsigned c = 0; c < NUM_COUNT_SRC; c++) begin
      half_request_addr[c]   = {port_head[c].addr[9:6], port_head[c].addr[4:0]};
      half_request_amount[c] = port_head[c].amount;
    end
  end

  ptl_stats_bank #(
      .DEPTH   (HALF_DEPTH),
      .NUM_REQ (NUM_COUNT_SRC),
      .AMOUNT_W(AMOUNT_W)
  ) general_bank (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (lane_offer[GENERAL_LANE]),
      .req_addr    (half_request_addr),
      .req_amount  (half_request_amount),
      .req_ready   (lane_ready[GENERAL_LANE]),
      .read_valid  (lane_read_valid[GENERAL_LANE]),
      .read_addr   (select_half),
      .read_ready  (lane_read_ready[GENERAL_LANE]),
      .result_valid(lane_result_valid[GENERAL_LANE]),
      .result_value(lane_result[GENERAL_LANE]),
      .init_done   (lane_done[GENERAL_LANE])
  );

  // Drop bank, with the flusher as one more waiting requester
  logic                   flush_offer;
  logic [NUM_COUNT_SRC:0] drop_bank_ready;

  assign flush_offer = flush_valid && !lane_urgent[DROP_LANE];

  ptl_stats_bank #(
      .DEPTH   (HALF_DEPTH),
      .NUM_REQ (NUM_COUNT_SRC + 1),
      .AMOUNT_W(AMOUNT_W)
  ) drop_bank (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   ({flush_offer, lane_offer[DROP_LANE]}),
      .req_addr    ({flush_addr, half_request_addr}),
      .req_amount  ({AMOUNT_W'(flush_amount), half_request_amount}),
      .req_ready   (drop_bank_ready),
      .read_valid  (lane_read_valid[DROP_LANE]),
      .read_addr   (select_half),
      .read_ready  (lane_read_ready[DROP_LANE]),
      .result_valid(lane_result_valid[DROP_LANE]),
      .result_value(lane_result[DROP_LANE]),
      .init_done   (lane_done[DROP_LANE])
  );

  assign lane_ready[DROP_LANE] = drop_bank_ready[NUM_COUNT_SRC-1:0];
  assign flush_ready           = drop_bank_ready[NUM_COUNT_SRC];

  // Stream bank
  logic [NUM_SRC-1:0]                    stream_request;
  logic [NUM_SRC-1:0]                    stream_offer;
  logic [NUM_SRC-1:0][STREAM_ADDR_W-1:0] stream_addr;
  logic [NUM_SRC-1:0][     AMOUNT_W-1:0] stream_amount;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SRC; s++) begin
      stream_addr[s]   = queue_head[KIND_STREAM][s].addr[STREAM_ADDR_W-1:0];
      stream_amount[s] = queue_head[KIND_STREAM][s].amount;
    end
    stream_request = ~queue_empty[KIND_STREAM];
    stream_urgent  = (stream_request & ~SOURCE_WAITS) != '0;
    stream_offer   = stream_urgent ? stream_request & ~SOURCE_WAITS : stream_request;
  end

  ptl_stats_bank #(
      .DEPTH   (STREAM_DEPTH),
      .NUM_REQ (NUM_SRC),
      .AMOUNT_W(AMOUNT_W)
  ) stream_bank (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (stream_offer),
      .req_addr    (stream_addr),
      .req_amount  (stream_amount),
      .req_ready   (queue_pop[KIND_STREAM]),
      .read_valid  (stream_read_valid),
      .read_addr   (stream_select[STREAM_ADDR_W-1:0]),
      .read_ready  (stream_read_ready),
      .result_valid(stream_result_valid),
      .result_value(stream_result),
      .init_done   (stream_bank_done)
  );

  assign stats_init_done = &lane_done && stream_bank_done;

endmodule
