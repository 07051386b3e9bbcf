// Thresholds window: ingress and egress reservation and alpha per (port, class)
module ptl_thresholds
  import ptl_pkg::*;
#(
    parameter logic [REG_ADDR_W-1:0] BASE = 16'h1200
) (
    input logic clk,
    input logic rst_n,

    input  reg_req_t reg_req,
    output reg_rsp_t reg_rsp,

    output threshold_t [             NUM_QUEUES-1:0] thresholds_eg,
    output threshold_t [  NUM_LINKS*NUM_CLASSES-1:0] thresholds_link_in,
    output threshold_t [NUM_UPLINKS*NUM_CLASSES-1:0] thresholds_uplink_in
);

  localparam int unsigned OFFSET_W = 6;
  localparam int unsigned RESERVE_W = CELL_W + 1;
  localparam int unsigned ALPHA_LSB = 16;
  localparam logic [REG_ADDR_W-1:0] WINDOW_BYTES = 16'h0040;
  localparam logic [OFFSET_W-1:0] REG_CMD = 6'h00;
  localparam logic [OFFSET_W-1:0] REG_WSTATUS = 6'h04;
  localparam logic [OFFSET_W-1:0] REG_DATA0 = 6'h10;
  localparam logic [OFFSET_W-1:0] REG_DATA1 = 6'h14;
  localparam logic [OFFSET_W-1:0] REG_DATA7 = 6'h2C;
  localparam logic [3:0] OP_READ = 4'd0;
  localparam logic [3:0] OP_WRITE = 4'd1;
  localparam int unsigned CMD_OP_LSB = 16;
  localparam int unsigned LINK_PAIRS = NUM_LINKS * NUM_CLASSES;
  localparam int unsigned UPLINK_PAIRS = NUM_UPLINKS * NUM_CLASSES;

  function automatic logic [REG_DATA_W-1:0] to_data(input threshold_t entry);
    logic [REG_DATA_W-1:0] data;
    data = '0;
    data[RESERVE_W-1:0] = entry.reserve;
    data[ALPHA_LSB+:4] = entry.alpha;
    return data;
  endfunction

  // Bits outside the two fields are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic threshold_t from_data(input logic [REG_DATA_W-1:0] data);
    return '{reserve: data[RESERVE_W-1:0], alpha: data[ALPHA_LSB+:4]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Request decode
  logic                hit;
  logic                write;
  logic [OFFSET_W-1:0] offset;

  assign hit = reg_req.valid && (reg_req.addr >= BASE) && (reg_req.addr < BASE + WINDOW_BYTES);
  assign write = hit && reg_req.write;
  assign offset = reg_req.addr[OFFSET_W-1:0];

  // Command
  // Bits above the operation are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [REG_DATA_W-1:0] cmd_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [          15:0] cmd_index;
  logic   [           3:0] cmd_op;
  logic                    cmd_write;
  logic                    cmd_ok;
  queue_t                  cmd_queue;
  logic                    cmd_error;

  assign cmd_word = reg_wbits(reg_req);
  assign cmd_index = cmd_word[15:0];
  assign cmd_op = cmd_word[CMD_OP_LSB+:4];
  assign cmd_write = write && (offset == REG_CMD);
  assign cmd_ok = (32'(cmd_index) < NUM_QUEUES) && ((cmd_op == OP_READ) || (cmd_op == OP_WRITE));
  assign cmd_queue = queue_t'(cmd_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_error <= 1'b0;
    end else if (cmd_write) begin
      cmd_error <= !cmd_ok;
    end
  end

  // Entries. DATA0 and DATA1 of a write land in the same cycle, so no
  // reader ever sees half of an entry.
  threshold_t [NUM_QUEUES-1:0] entry_in;
  threshold_t [NUM_QUEUES-1:0] entry_eg;
  threshold_t                  data0;
  threshold_t                  data1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_in <= {NUM_QUEUES{IN_THRESHOLD_RESET}};
      entry_eg <= {NUM_QUEUES{EG_THRESHOLD_RESET}};
    end else if (cmd_write && cmd_ok && (cmd_op == OP_WRITE)) begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        if (cmd_queue == queue_t'(q)) begin
          entry_in[q] <= data0;
          entry_eg[q] <= data1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data0 <= '0;
      data1 <= '0;
    end else if (cmd_write && cmd_ok && (cmd_op == OP_READ)) begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        if (cmd_queue == queue_t'(q)) begin
          data0 <= entry_in[q];
          data1 <= entry_eg[q];
        end
      end
    end else if (write && (offset == REG_DATA0)) begin
      data0 <= from_data(reg_merge(to_data(data0), reg_req));
    end else if (write && (offset == REG_DATA1)) begin
      data1 <= from_data(reg_merge(to_data(data1), reg_req));
    end
  end

  assign thresholds_eg        = entry_eg;
  assign thresholds_link_in   = entry_in[LINK_PAIRS-1:0];
  assign thresholds_uplink_in = entry_in[LINK_PAIRS+:UPLINK_PAIRS];

  // Read data and answer, one cycle after the request
  logic [REG_DATA_W-1:0] read_data;
  logic                  known;

  always_comb begin
    read_data = '0;
    known     = 1'b1;
    case (offset)
      REG_CMD:     read_data = '0;
      REG_WSTATUS: read_data[1] = cmd_error;
      REG_DATA0:   read_data = to_data(data0);
      REG_DATA1:   read_data = to_data(data1);
      default:     known = (offset > REG_DATA1) && (offset <= REG_DATA7) && (offset[1:0] == 2'd0);
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp <= '0;
    end else begin
      reg_rsp.ack   <= reg_req.valid;
      reg_rsp.err   <= reg_req.valid && !(hit && known);
      reg_rsp.rdata <= (hit && !reg_req.write) ? read_data : '0;
    end
  end

endmodule
