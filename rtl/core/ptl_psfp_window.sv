// Table window: CMD, WSTATUS and eight data registers in front of one table
module ptl_psfp_window
  import ptl_pkg::*;
#(
    parameter logic [REG_ADDR_W-1:0] BASE = 16'h10C0,
    parameter int unsigned ENTRIES = NUM_STREAMS,
    // Bits software may write, DATA0 in the low word
    parameter logic [8*REG_DATA_W-1:0] WRITE_MASK = '1
) (
    input logic clk,
    input logic rst_n,

    input  reg_req_t reg_req,
    output reg_rsp_t reg_rsp,

    output logic                        cmd_pending,
    output logic                        cmd_write,
    output logic [15:0]                 cmd_index,
    output logic [ 7:0][REG_DATA_W-1:0] cmd_data,
    input  logic                        cmd_done,
    input  logic                        cmd_read_valid,
    input  logic [ 7:0][REG_DATA_W-1:0] cmd_read_data
);

  localparam int unsigned WINDOW_W = 6;
  localparam logic [REG_ADDR_W-1:0] WINDOW_BYTES = 16'h0040;
  localparam logic [WINDOW_W-1:0] REG_CMD = 6'h00;
  localparam logic [WINDOW_W-1:0] REG_WSTATUS = 6'h04;
  localparam logic [WINDOW_W-1:0] REG_DATA0 = 6'h10;
  localparam logic [WINDOW_W-1:0] REG_DATA7 = 6'h2C;
  localparam int unsigned CMD_OP_LSB = 16;
  localparam logic [3:0] OP_READ = 4'd0;
  localparam logic [3:0] OP_WRITE = 4'd1;

  logic                  hit;
  logic [  WINDOW_W-1:0] offset;
  logic                  data_hit;
  logic [           2:0] data_select;
  logic                  known;
  logic [REG_DATA_W-1:0] read_data;
  logic [REG_DATA_W-1:0] byte_mask;
  logic [REG_DATA_W-1:0] write_bits;
  logic [           3:0] op;
  logic                  op_ok;
  logic                  busy;
  logic                  error;

  assign hit = reg_req.valid && (reg_req.addr >= BASE) && (reg_req.addr < BASE + WINDOW_BYTES);
  assign offset = reg_req.addr[WINDOW_W-1:0];
  assign data_hit = (offset >= REG_DATA0) && (offset <= REG_DATA7) && (offset[1:0] == 2'b00);
  assign data_select = 3'((offset - REG_DATA0) >> 2);
  assign op = reg_req.wdata[CMD_OP_LSB+:4];
  assign op_ok = ((op == OP_READ) || (op == OP_WRITE)) && (32'(reg_req.wdata[15:0]) < ENTRIES);

  always_comb begin
    for (int unsigned i = 0; i < REG_DATA_W / 8; i++) begin
      byte_mask[8*i+:8] = {8{reg_req.wstrb[i]}};
    end
    write_bits = byte_mask & WRITE_MASK[REG_DATA_W*32'(data_select)+:REG_DATA_W];
  end

  always_comb begin
    known     = 1'b1;
    read_data = '0;
    if (offset == REG_CMD) begin
      read_data = '0;
    end else if (offset == REG_WSTATUS) begin
      read_data[1:0] = {error, busy};
    end else if (data_hit) begin
      read_data = cmd_data[data_select];
    end else begin
      known = 1'b0;
    end
  end

  // Response one cycle after the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp <= '0;
    end else begin
      reg_rsp.ack   <= hit;
      reg_rsp.err   <= hit && !known;
      reg_rsp.rdata <= (hit && !reg_req.write) ? read_data : '0;
    end
  end

  // Commands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy        <= 1'b0;
      error       <= 1'b0;
      cmd_pending <= 1'b0;
      cmd_write   <= 1'b0;
      cmd_index   <= '0;
    end else begin
      if (hit && reg_req.write && (offset == REG_CMD)) begin
        if (busy) begin
          error <= 1'b1;
        end else begin
          error       <= !op_ok;
          busy        <= op_ok;
          cmd_pending <= op_ok;
          cmd_write   <= (op == OP_WRITE);
          cmd_index   <= reg_req.wdata[15:0];
        end
      end
      if (cmd_done) begin
        busy        <= 1'b0;
        cmd_pending <= 1'b0;
      end
    end
  end

  // Data registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_data <= '0;
    end else if (cmd_read_valid) begin
      cmd_data <= cmd_read_data;
    end else if (hit && reg_req.write && data_hit) begin
      cmd_data[data_select] <= (cmd_data[data_select] & ~write_bits) | (reg_req.wdata & write_bits);
    end
  end

endmodule
