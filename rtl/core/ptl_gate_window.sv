// Table window registers (CMD, WSTATUS and the data words) in front of one table
module ptl_gate_window
  import ptl_pkg::*;
#(
    parameter int unsigned DATA_REGS = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic                  reg_valid,
    input  logic                  reg_write,
    input  logic [           5:0] reg_offset,
    input  logic [REG_DATA_W-1:0] reg_wdata,
    input  logic [           3:0] reg_wstrb,
    output logic [REG_DATA_W-1:0] reg_rdata,

    output logic                                 cmd_valid,
    output logic                                 cmd_write,
    output logic [         15:0]                 cmd_index,
    output logic [DATA_REGS-1:0][REG_DATA_W-1:0] cmd_data,
    input  logic                                 cmd_done,
    input  logic                                 cmd_error,
    input  logic [DATA_REGS-1:0][REG_DATA_W-1:0] cmd_rdata
);

  localparam logic [5:0] REG_CMD = 6'h00;
  localparam logic [5:0] REG_STATUS = 6'h04;
  localparam logic [5:0] REG_DATA = 6'h10;
  localparam logic [3:0] OP_READ = 4'd0;
  localparam logic [3:0] OP_WRITE = 4'd1;

  logic status_error;
  logic data_access;
  logic [2:0] data_index;

  assign data_access = (reg_offset >= REG_DATA) && (reg_offset < REG_DATA + 6'h20);
  assign data_index  = 3'((reg_offset - REG_DATA) >> 2);

  always_comb begin
    reg_rdata = '0;
    if (reg_offset == REG_STATUS) begin
      reg_rdata = {30'b0, status_error, cmd_valid};
    end else if (data_access) begin
      for (int unsigned d = 0; d < DATA_REGS; d++) begin
        if (data_index == 3'(d)) begin
          reg_rdata = cmd_data[d];
        end
      end
    end
  end

  // A command while one runs is dropped and flagged
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid    <= 1'b0;
      cmd_write    <= 1'b0;
      cmd_index    <= '0;
      status_error <= 1'b0;
    end else begin
      if (cmd_done) begin
        cmd_valid    <= 1'b0;
        status_error <= cmd_error;
      end
      if (reg_valid && reg_write && (reg_offset == REG_CMD) && (reg_wstrb == 4'hF)) begin
        if (cmd_valid) begin
          status_error <= 1'b1;
        end else if (reg_wdata[19:16] == OP_READ || reg_wdata[19:16] == OP_WRITE) begin
          cmd_valid    <= 1'b1;
          cmd_write    <= (reg_wdata[19:16] == OP_WRITE);
          cmd_index    <= reg_wdata[15:0];
          status_error <= 1'b0;
        end else begin
          status_error <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_data <= '0;
    end else begin
      for (int unsigned d = 0; d < DATA_REGS; d++) begin
        if (cmd_done && !cmd_error && !cmd_write) begin
          cmd_data[d] <= cmd_rdata[d];
        end else if (reg_valid && reg_write && data_access && (32'(data_index) == d)) begin
          for (int b = 0; b < 4; b++) begin
            if (reg_wstrb[b]) cmd_data[d][8*b+:8] <= reg_wdata[8*b+:8];
          end
        end
      end
    end
  end

endmodule
