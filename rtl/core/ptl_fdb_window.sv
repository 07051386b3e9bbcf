// FDB and VLAN table windows: data registers, commands and status
module ptl_fdb_window
  import ptl_pkg::*;
  import ptl_fdb_pkg::*;
#(
    parameter logic [REG_ADDR_W-1:0] FDB_BASE = 16'h1000,
    parameter logic [REG_ADDR_W-1:0] VLAN_BASE = 16'h1040,
    parameter int unsigned SETS = FDB_SETS,
    parameter int unsigned VLANS = NUM_VLANS,
    localparam int unsigned SET_W = $unsigned($clog2(SETS)),
    localparam int unsigned WAY_W = $unsigned($clog2(FDB_WAYS)),
    localparam int unsigned VLAN_W = $unsigned($clog2(VLANS))
) (
    input logic clk,
    input logic rst_n,

    input  reg_req_t reg_req,
    output reg_rsp_t reg_rsp,

    // FDB commands to the engine
    output logic                   cmd_pending,
    output fdb_cmd_e               cmd_op,
    output logic       [SET_W-1:0] cmd_set,
    output logic       [WAY_W-1:0] cmd_way,
    output fdb_entry_t             cmd_data,

    input logic                   cmd_start,
    input logic                   cmd_result,
    input logic                   cmd_error,
    input logic                   cmd_ecc,
    input logic       [WAY_W-1:0] cmd_result_way,
    input fdb_entry_t             cmd_entry,
    input logic                   cmd_done,

    // VLAN table port, taken only when vlan_port_free
    input  logic                     vlan_port_free,
    output logic                     vlan_en,
    output logic                     vlan_we,
    output logic        [VLAN_W-1:0] vlan_addr,
    output vlan_entry_t              vlan_wdata,
    input  vlan_entry_t              vlan_rdata
);

  localparam int unsigned WINDOW_W = 6;
  localparam logic [REG_ADDR_W-1:0] WINDOW_BYTES = 16'h0040;
  localparam logic [WINDOW_W-1:0] REG_CMD = 6'h00;
  localparam logic [WINDOW_W-1:0] REG_WSTATUS = 6'h04;
  localparam logic [WINDOW_W-1:0] REG_DATA0 = 6'h10;
  localparam logic [WINDOW_W-1:0] REG_DATA1 = 6'h14;
  localparam logic [WINDOW_W-1:0] REG_DATA2 = 6'h18;
  localparam logic [WINDOW_W-1:0] REG_DATA3 = 6'h1C;
  localparam logic [WINDOW_W-1:0] REG_DATA7 = 6'h2C;

  // Field positions
  localparam int unsigned CMD_OP_LSB = 16;
  localparam int unsigned KEY_VID_LSB = 16;
  localparam int unsigned ENTRY_STREAM_LSB = 16;
  localparam int unsigned ENTRY_STREAM_VALID = 26;
  localparam int unsigned ENTRY_VALID = 28;
  localparam int unsigned ENTRY_STATIC = 29;
  localparam int unsigned ENTRY_MULTICAST = 30;
  localparam int unsigned STATUS_WAY_LSB = 16;
  localparam int unsigned FDB_INDEX_LIMIT = SETS * FDB_WAYS;

  // Request decode
  logic fdb_hit;
  logic vlan_hit;
  logic [WINDOW_W-1:0] offset;
  logic write;
  logic cmd_write;
  logic [15:0] cmd_index;
  logic [3:0] cmd_code;
  logic [REG_DATA_W-1:0] read_data;
  logic known;

  assign fdb_hit = reg_req.valid && (reg_req.addr >= FDB_BASE) &&
      (reg_req.addr < FDB_BASE + WINDOW_BYTES);
  assign vlan_hit = reg_req.valid && (reg_req.addr >= VLAN_BASE) &&
      (reg_req.addr < VLAN_BASE + WINDOW_BYTES);
  assign offset = reg_req.addr[WINDOW_W-1:0];
  assign write = reg_req.write;
  assign cmd_write = write && (offset == REG_CMD);
  assign cmd_index = reg_req.wdata[15:0];
  assign cmd_code = reg_req.wdata[CMD_OP_LSB+:4];

  // Data registers take byte strobes, merged into the value they hold. A
  // command is taken whole whatever its strobes.
  logic [REG_DATA_W-1:0] byte_mask;
  logic [REG_DATA_W-1:0] merged;

  always_comb begin
    for (int unsigned i = 0; i < REG_DATA_W / 8; i++) begin
      byte_mask[8*i+:8] = {8{reg_req.wstrb[i]}};
    end
  end

  assign merged = (read_data & ~byte_mask) | (reg_req.wdata & byte_mask);

  // FDB window state
  logic fdb_busy;
  logic fdb_error;
  logic fdb_ecc;
  logic [WAY_W-1:0] fdb_way;
  logic [7:0] fdb_age;
  logic fdb_cmd_ok;

  assign fdb_cmd_ok = (cmd_code <= 4'(CMD_FLUSH)) &&
      ((cmd_code == 4'(CMD_FLUSH)) || (32'(cmd_index) < FDB_INDEX_LIMIT));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdb_busy <= 1'b0;
      fdb_error <= 1'b0;
      fdb_ecc <= 1'b0;
      fdb_way <= '0;
      cmd_pending <= 1'b0;
      cmd_op <= CMD_READ;
      cmd_set <= '0;
      cmd_way <= '0;
    end else begin
      if (fdb_hit && cmd_write) begin
        if (fdb_busy) begin
          fdb_error <= 1'b1;
        end else begin
          fdb_error <= !fdb_cmd_ok;
          fdb_ecc <= 1'b0;
          fdb_busy <= fdb_cmd_ok;
          cmd_pending <= fdb_cmd_ok;
          cmd_op <= fdb_cmd_e'(cmd_code);
          cmd_set <= SET_W'(cmd_index >> WAY_W);
          cmd_way <= cmd_index[WAY_W-1:0];
        end
      end
      if (cmd_start) begin
        cmd_pending <= 1'b0;
      end
      // A refused command in the same cycle still leaves its error behind
      if (cmd_result) begin
        fdb_error <= cmd_error || (fdb_hit && cmd_write && fdb_busy);
        fdb_ecc   <= cmd_ecc;
        fdb_way   <= cmd_result_way;
      end
      if (cmd_done) begin
        fdb_busy <= 1'b0;
      end
    end
  end

  // FDB data registers, filled by a read when it completes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_data <= '0;
      fdb_age  <= '0;
    end else if (cmd_result && (cmd_op == CMD_READ)) begin
      cmd_data <= cmd_entry;
      fdb_age  <= 8'(cmd_entry.age);
    end else if (fdb_hit && write) begin
      case (offset)
        REG_DATA0: cmd_data.mac[31:0] <= merged;
        REG_DATA1: begin
          cmd_data.mac[47:32] <= merged[15:0];
          cmd_data.vid <= merged[KEY_VID_LSB+:VID_W];
        end
        REG_DATA2: begin
          cmd_data.mask <= merged[NUM_PORTS-1:0];
          cmd_data.stream <= merged[ENTRY_STREAM_LSB+:STREAM_W];
          cmd_data.stream_valid <= merged[ENTRY_STREAM_VALID];
          cmd_data.valid <= merged[ENTRY_VALID];
          cmd_data.is_static <= merged[ENTRY_STATIC];
          cmd_data.multicast <= merged[ENTRY_MULTICAST];
        end
        default: begin
        end
      endcase
    end
  end

  // VLAN window state
  logic vlan_busy;
  logic vlan_error;
  logic vlan_ecc;
  logic vlan_op_write;
  logic [VLAN_W-1:0] vlan_index;
  port_mask_t vlan_data;
  logic vlan_read_back;
  logic vlan_cmd_ok;

  assign vlan_cmd_ok = ((cmd_code == 4'(CMD_READ)) || (cmd_code == 4'(CMD_WRITE))) &&
      (32'(cmd_index) < VLANS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vlan_busy <= 1'b0;
      vlan_error <= 1'b0;
      vlan_ecc <= 1'b0;
      vlan_op_write <= 1'b0;
      vlan_index <= '0;
      vlan_read_back <= 1'b0;
    end else begin
      vlan_read_back <= vlan_en && !vlan_we;
      if (vlan_hit && cmd_write) begin
        if (vlan_busy) begin
          vlan_error <= 1'b1;
        end else begin
          vlan_error <= !vlan_cmd_ok;
          vlan_ecc <= 1'b0;
          vlan_busy <= vlan_cmd_ok;
          vlan_op_write <= (cmd_code == 4'(CMD_WRITE));
          vlan_index <= VLAN_W'(cmd_index);
        end
      end
      if (vlan_en && vlan_we) begin
        vlan_busy <= 1'b0;
      end
      if (vlan_read_back) begin
        vlan_busy <= 1'b0;
        vlan_ecc  <= ^vlan_rdata;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vlan_data <= '0;
    end else if (vlan_read_back) begin
      vlan_data <= vlan_rdata.members;
    end else if (vlan_hit && write && (offset == REG_DATA0)) begin
      vlan_data <= merged[NUM_PORTS-1:0];
    end
  end

  assign vlan_en = vlan_busy && !vlan_read_back && vlan_port_free;
  assign vlan_we = vlan_op_write;
  assign vlan_addr = vlan_index;
  assign vlan_wdata = seal_vlan(vlan_data);

  // Read data and answer, one cycle after the request

  always_comb begin
    read_data = '0;
    known = 1'b1;
    if (fdb_hit) begin
      case (offset)
        REG_CMD:   read_data = '0;
        REG_WSTATUS: begin
          read_data[0] = fdb_busy;
          read_data[1] = fdb_error;
          read_data[2] = fdb_ecc;
          read_data[STATUS_WAY_LSB+:WAY_W] = fdb_way;
        end
        REG_DATA0: read_data = cmd_data.mac[31:0];
        REG_DATA1: begin
          read_data[15:0] = cmd_data.mac[47:32];
          read_data[KEY_VID_LSB+:VID_W] = cmd_data.vid;
        end
        REG_DATA2: begin
          read_data[NUM_PORTS-1:0] = cmd_data.mask;
          read_data[ENTRY_STREAM_LSB+:STREAM_W] = cmd_data.stream;
          read_data[ENTRY_STREAM_VALID] = cmd_data.stream_valid;
          read_data[ENTRY_VALID] = cmd_data.valid;
          read_data[ENTRY_STATIC] = cmd_data.is_static;
          read_data[ENTRY_MULTICAST] = cmd_data.multicast;
        end
        REG_DATA3: read_data[7:0] = fdb_age;
        default:   known = (offset > REG_DATA3) && (offset <= REG_DATA7) && (offset[1:0] == 2'd0);
      endcase
    end else begin
      case (offset)
        REG_CMD:   read_data = '0;
        REG_WSTATUS: begin
          read_data[0] = vlan_busy;
          read_data[1] = vlan_error;
          read_data[2] = vlan_ecc;
        end
        REG_DATA0: read_data[NUM_PORTS-1:0] = vlan_data;
        default:   known = (offset > REG_DATA0) && (offset <= REG_DATA7) && (offset[1:0] == 2'd0);
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp <= '0;
    end else begin
      reg_rsp.ack   <= fdb_hit || vlan_hit;
      reg_rsp.err   <= (fdb_hit || vlan_hit) && !known;
      reg_rsp.rdata <= write ? '0 : read_data;
    end
  end

endmodule
