// Credit table window: receive space and drop-class window per (link, class)
module ptl_credit_window
  import ptl_pkg::*;
  import ptl_credit_pkg::*;
#(
    parameter logic [REG_ADDR_W-1:0] BASE = 16'h11C0,
    parameter credit_t SPACE_RESET = 16'd32,
    parameter logic [WINDOW_W-1:0] WINDOW_RESET = 14'd32
) (
    input logic clk,
    input logic rst_n,

    input  reg_req_t reg_req,
    output reg_rsp_t reg_rsp,

    input credit_t [NUM_PAIRS-1:0] tx_granted,
    input credit_t [NUM_PAIRS-1:0] tx_consumed,
    input credit_t [NUM_PAIRS-1:0] hub_granted,

    output credit_t [NUM_PAIRS-1:0]               cfg_space,
    output logic    [NUM_PAIRS-1:0][WINDOW_W-1:0] cfg_window
);

  localparam int unsigned OFFSET_W = 6;
  localparam logic [REG_ADDR_W-1:0] WINDOW_BYTES = 16'h0040;
  localparam logic [OFFSET_W-1:0] REG_CMD = 6'h00;
  localparam logic [OFFSET_W-1:0] REG_WSTATUS = 6'h04;
  localparam logic [OFFSET_W-1:0] REG_DATA0 = 6'h10;
  localparam logic [OFFSET_W-1:0] REG_DATA1 = 6'h14;
  localparam logic [OFFSET_W-1:0] REG_DATA2 = 6'h18;
  localparam logic [OFFSET_W-1:0] REG_DATA3 = 6'h1C;
  localparam logic [OFFSET_W-1:0] REG_DATA7 = 6'h2C;
  localparam logic [3:0] OP_READ = 4'd0;
  localparam logic [3:0] OP_WRITE = 4'd1;
  localparam int unsigned CMD_OP_LSB = 16;

  // Request decode
  logic                  hit;
  logic                  write;
  logic [  OFFSET_W-1:0] offset;
  logic [REG_DATA_W-1:0] strobe_mask;

  assign hit = reg_req.valid && (reg_req.addr >= BASE) && (reg_req.addr < BASE + WINDOW_BYTES);
  assign write = hit && reg_req.write;
  assign offset = reg_req.addr[OFFSET_W-1:0];

  always_comb begin
    for (int unsigned b = 0; b < REG_DATA_W / 8; b++) begin
      strobe_mask[8*b+:8] = {8{reg_req.wstrb[b]}};
    end
  end

  // Data registers
  logic  [REG_DATA_W-1:0] data0;
  logic  [REG_DATA_W-1:0] data1;
  logic  [REG_DATA_W-1:0] data2;
  logic  [REG_DATA_W-1:0] data3;

  // Commands complete in the cycle they are written, so busy never shows
  // Bits above the operation are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [REG_DATA_W-1:0] cmd_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [          15:0] cmd_index;
  logic  [           3:0] cmd_op;
  logic                   cmd_write;
  logic                   cmd_ok;
  pair_t                  cmd_pair;
  logic                   cmd_error;

  assign cmd_word = reg_req.wdata & strobe_mask;
  assign cmd_index = cmd_word[15:0];
  assign cmd_op = cmd_word[CMD_OP_LSB+:4];
  assign cmd_write = write && (offset == REG_CMD);
  assign cmd_ok = (32'(cmd_index) < NUM_PAIRS) && ((cmd_op == OP_READ) || (cmd_op == OP_WRITE));
  assign cmd_pair = pair_t'(cmd_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_error <= 1'b0;
    end else if (cmd_write) begin
      cmd_error <= !cmd_ok;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data0 <= '0;
      data1 <= '0;
      data2 <= '0;
      data3 <= '0;
    end else if (cmd_write && cmd_ok && (cmd_op == OP_READ)) begin
      data0 <= REG_DATA_W'(cfg_space[cmd_pair]);
      data1 <= {tx_consumed[cmd_pair], tx_granted[cmd_pair]};
      data2 <= REG_DATA_W'(hub_granted[cmd_pair]);
      data3 <= REG_DATA_W'(cfg_window[cmd_pair]);
    end else if (write) begin
      case (offset)
        REG_DATA0: data0 <= (data0 & ~strobe_mask) | (reg_req.wdata & strobe_mask);
        REG_DATA1: data1 <= (data1 & ~strobe_mask) | (reg_req.wdata & strobe_mask);
        REG_DATA2: data2 <= (data2 & ~strobe_mask) | (reg_req.wdata & strobe_mask);
        REG_DATA3: data3 <= (data3 & ~strobe_mask) | (reg_req.wdata & strobe_mask);
        default: begin
        end
      endcase
    end
  end

  // Entry configuration
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_space  <= {NUM_PAIRS{SPACE_RESET}};
      cfg_window <= {NUM_PAIRS{WINDOW_RESET}};
    end else if (cmd_write && cmd_ok && (cmd_op == OP_WRITE)) begin
      cfg_space[cmd_pair]  <= data0[CREDIT_W-1:0];
      cfg_window[cmd_pair] <= data3[WINDOW_W-1:0];
    end
  end

  // Read data and answer, one cycle after the request
  logic [REG_DATA_W-1:0] read_data;
  logic                  known;

  always_comb begin
    read_data = '0;
    known     = 1'b1;
    case (offset)
      REG_CMD:     read_data = '0;
      REG_WSTATUS: read_data[1] = cmd_error;
      REG_DATA0:   read_data[CREDIT_W-1:0] = data0[CREDIT_W-1:0];
      REG_DATA1:   read_data = data1;
      REG_DATA2:   read_data[CREDIT_W-1:0] = data2[CREDIT_W-1:0];
      REG_DATA3:   read_data[WINDOW_W-1:0] = data3[WINDOW_W-1:0];
      default:     known = (offset > REG_DATA3) && (offset <= REG_DATA7) && (offset[1:0] == 2'd0);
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
