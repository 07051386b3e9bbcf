// Statistics counters. Every source has a staging register that merges
// back-to-back increments of one counter, and a queue behind it. The frame
// and byte counters of each port (64p+0 to 64p+3) sit in four lanes of their
// own, so the commit and dispatch sources never share an update slot, and a
// fifth lane holds the other port and global counters. A sixth bank holds the
// per-stream counters. Every lane is a read-modify-write pipeline that takes
// one update per cycle. Software reads a counter through STAT_SEL, STAT_LO
// and STAT_HI.
module ptl_stats
  import ptl_pkg::*;
#(
    parameter int unsigned NUM_DROP_SRC  = 3,
    parameter int unsigned NUM_COUNT_SRC = 4,
    parameter int unsigned STREAMS       = NUM_STREAMS,
    parameter int unsigned FIFO_DEPTH    = 8,
    // Count sources that hold an event while count_ready is low
    /* verilator lint_off UNUSEDPARAM */
    parameter logic [NUM_COUNT_SRC-1:0] COUNT_WAITS = '0
    /* verilator lint_on UNUSEDPARAM */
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
  localparam logic [5:0] DROP_OFFSET = 6'(STATS_DROP_BASE);

  // Lanes of the port bank: 0 to 3 hold counters 64p+0 to 64p+3, 4 the rest
  localparam int unsigned NUM_TRAFFIC_LANES = 4;
  localparam int unsigned NUM_LANES = NUM_TRAFFIC_LANES + 1;
  localparam int unsigned GENERAL_LANE = NUM_TRAFFIC_LANES;
  localparam int unsigned LANE_W = 3;
  localparam int unsigned TRAFFIC_DEPTH = 16;
  localparam int unsigned TRAFFIC_ADDR_W = 4;

  localparam int unsigned NUM_SRC = NUM_DROP_SRC + NUM_COUNT_SRC;
  localparam int unsigned AMOUNT_W = 32;
  localparam int unsigned ENTRY_ADDR_W = (STREAM_ADDR_W > PORT_ADDR_W) ? STREAM_ADDR_W : PORT_ADDR_W;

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
    if (offset[5:2] == 4'd0) begin
      return LANE_W'(offset[1:0]);
    end
    return LANE_W'(GENERAL_LANE);
  endfunction

  // Events to entries
  logic   [NUM_KINDS-1:0][NUM_SRC-1:0] in_valid;
  entry_t [NUM_KINDS-1:0][NUM_SRC-1:0] in_entry;

  always_comb begin
    in_valid = '0;
    in_entry = '0;
    for (int unsigned d = 0; d < NUM_DROP_SRC; d++) begin
      in_valid[KIND_PORT][d] = drop_valid[d];
      in_entry[KIND_PORT][d].addr = ENTRY_ADDR_W'({drop_evt[d].port, DROP_OFFSET} +
                                                   PORT_ADDR_W'(drop_evt[d].reason));
      in_entry[KIND_PORT][d].amount = AMOUNT_W'(1'b1);
      in_valid[KIND_STREAM][d] = drop_valid[d] && drop_evt[d].stream_valid &&
          stream_offset(drop_evt[d].reason) != '0 && 32'(drop_evt[d].stream) < STREAMS;
      in_entry[KIND_STREAM][d].addr = ENTRY_ADDR_W'(16'({
        drop_evt[d].stream, stream_offset(drop_evt[d].reason)
      }));
      in_entry[KIND_STREAM][d].amount = AMOUNT_W'(1'b1);
    end
    for (int unsigned c = 0; c < NUM_COUNT_SRC; c++) begin
      in_valid[KIND_PORT][NUM_DROP_SRC+c] = count_valid[c] && count_index[c] < 16'(PORT_DEPTH);
      in_entry[KIND_PORT][NUM_DROP_SRC+c].addr = ENTRY_ADDR_W'(count_index[c][PORT_ADDR_W-1:0]);
      in_entry[KIND_PORT][NUM_DROP_SRC+c].amount = AMOUNT_W'(count_amount[c]);
      in_valid[KIND_STREAM][NUM_DROP_SRC+c] = count_valid[c] && count_index[c] >= STREAM_BASE &&
          32'(count_index[c] - STREAM_BASE) < STREAM_DEPTH;
      in_entry[KIND_STREAM][NUM_DROP_SRC+c].addr = ENTRY_ADDR_W'(count_index[c] - STREAM_BASE);
      in_entry[KIND_STREAM][NUM_DROP_SRC+c].amount = AMOUNT_W'(count_amount[c]);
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

  // An event that finds its stage taken and its queue full is lost, and the
  // loss is remembered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_overflow <= 1'b0;
    end else if (event_lost != '0) begin
      stats_overflow <= 1'b1;
    end
  end

  // Register window
  typedef enum logic [1:0] {
    WIN_IDLE,
    WIN_READ,
    WIN_WAIT
  } window_state_e;

  window_state_e                       window_state;
  logic          [         15:0]       select_index;
  logic                                select_auto;
  logic          [         31:0]       latched_high;
  logic                                in_port_bank;
  logic                                in_stream_bank;
  logic          [   LANE_W-1:0]       select_lane;
  logic          [         15:0]       stream_select;
  logic          [NUM_LANES-1:0]       lane_read_valid;
  logic          [NUM_LANES-1:0]       lane_read_ready;
  logic          [NUM_LANES-1:0]       lane_result_valid;
  logic          [NUM_LANES-1:0]       lane_done;
  logic          [NUM_LANES-1:0][63:0] lane_result;
  logic                                stream_read_ready;
  logic                                stream_result_valid;
  logic          [         63:0]       stream_result;
  logic                                stream_bank_done;
  logic                                read_taken;
  logic                                result_valid;
  logic          [         63:0]       result;

  assign stream_select  = select_index - STREAM_BASE;
  assign in_port_bank   = select_index < 16'(PORT_DEPTH);
  assign in_stream_bank = select_index >= STREAM_BASE && 32'(stream_select) < STREAM_DEPTH;
  assign select_lane    = lane_of(select_index[5:0]);

  always_comb begin
    lane_read_valid = '0;
    read_taken      = stream_read_ready;
    result_valid    = stream_result_valid;
    result          = stream_result;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      lane_read_valid[lane] = window_state == WIN_READ && in_port_bank &&
          select_lane == LANE_W'($unsigned(lane));
      if (lane_read_ready[lane]) read_taken = 1'b1;
      if (lane_result_valid[lane]) begin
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

  // Port bank lanes
  logic [NUM_LANES-1:0][NUM_SRC-1:0] lane_ready;
  logic [  NUM_SRC-1:0]              port_pop;
  logic [  NUM_SRC-1:0]              stream_pop;

  always_comb begin
    port_pop = '0;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      port_pop |= lane_ready[lane];
    end
  end

  assign queue_pop[KIND_PORT]   = port_pop;
  assign queue_pop[KIND_STREAM] = stream_pop;

  for (genvar lane = 0; lane < NUM_TRAFFIC_LANES; lane++) begin : g_traffic_lane
    logic [NUM_SRC-1:0]                     request;
    logic [NUM_SRC-1:0][TRAFFIC_ADDR_W-1:0] request_addr;
    logic [NUM_SRC-1:0][      AMOUNT_W-1:0] request_amount;

    always_comb begin
      for (int unsigned s = 0; s < NUM_SRC; s++) begin
        request[s] = !queue_empty[KIND_PORT][s] &&
            lane_of(queue_head[KIND_PORT][s].addr[5:0]) == LANE_W'($unsigned(lane));
        request_addr[s] = queue_head[KIND_PORT][s].addr[PORT_ADDR_W-1:PORT_ADDR_W-TRAFFIC_ADDR_W];
        request_amount[s] = queue_head[KIND_PORT][s].amount;
      end
    end

    ptl_stats_bank #(
        .DEPTH   (TRAFFIC_DEPTH),
        .NUM_REQ (NUM_SRC),
        .AMOUNT_W(AMOUNT_W)
    ) bank (
        .clk         (clk),
        .rst_n       (rst_n),
        .req_valid   (request),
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

  logic [NUM_SRC-1:0]                  general_request;
  logic [NUM_SRC-1:0][PORT_ADDR_W-1:0] general_addr;
  logic [NUM_SRC-1:0][   AMOUNT_W-1:0] general_amount;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SRC; s++) begin
      general_request[s] = !queue_empty[KIND_PORT][s] &&
          lane_of(queue_head[KIND_PORT][s].addr[5:0]) == LANE_W'(GENERAL_LANE);
      general_addr[s] = queue_head[KIND_PORT][s].addr[PORT_ADDR_W-1:0];
      general_amount[s] = queue_head[KIND_PORT][s].amount;
    end
  end

  ptl_stats_bank #(
      .DEPTH   (PORT_DEPTH),
      .NUM_REQ (NUM_SRC),
      .AMOUNT_W(AMOUNT_W)
  ) general_bank (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (general_request),
      .req_addr    (general_addr),
      .req_amount  (general_amount),
      .req_ready   (lane_ready[GENERAL_LANE]),
      .read_valid  (lane_read_valid[GENERAL_LANE]),
      .read_addr   (select_index[PORT_ADDR_W-1:0]),
      .read_ready  (lane_read_ready[GENERAL_LANE]),
      .result_valid(lane_result_valid[GENERAL_LANE]),
      .result_value(lane_result[GENERAL_LANE]),
      .init_done   (lane_done[GENERAL_LANE])
  );

  // Stream bank
  logic [NUM_SRC-1:0][STREAM_ADDR_W-1:0] stream_addr;
  logic [NUM_SRC-1:0][     AMOUNT_W-1:0] stream_amount;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SRC; s++) begin
      stream_addr[s]   = queue_head[KIND_STREAM][s].addr[STREAM_ADDR_W-1:0];
      stream_amount[s] = queue_head[KIND_STREAM][s].amount;
    end
  end

  ptl_stats_bank #(
      .DEPTH   (STREAM_DEPTH),
      .NUM_REQ (NUM_SRC),
      .AMOUNT_W(AMOUNT_W)
  ) stream_bank (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (~queue_empty[KIND_STREAM]),
      .req_addr    (stream_addr),
      .req_amount  (stream_amount),
      .req_ready   (stream_pop),
      .read_valid  (window_state == WIN_READ && in_stream_bank),
      .read_addr   (stream_select[STREAM_ADDR_W-1:0]),
      .read_ready  (stream_read_ready),
      .result_valid(stream_result_valid),
      .result_value(stream_result),
      .init_done   (stream_bank_done)
  );

  assign stats_init_done = &lane_done && stream_bank_done;
  assign count_ready     = '1;

endmodule
