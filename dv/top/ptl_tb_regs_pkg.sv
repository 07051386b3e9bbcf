// Hub register offsets and fields seen by the testbench
`timescale 1ns / 1ps

package ptl_tb_regs_pkg;
  import ptl_pkg::*;

  // Global
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_STATUS = 16'h0004;
  localparam logic [15:0] REG_FREE_CELLS = 16'h0008;
  localparam logic [15:0] REG_FREE_DESC = 16'h000C;
  localparam logic [15:0] REG_PORT_UP = 16'h0010;
  localparam logic [15:0] REG_RTAG_CFG = 16'h0020;
  localparam logic [15:0] REG_MAX_FRAME = 16'h0024;
  localparam logic [15:0] REG_SYNC_PERIOD = 16'h0028;
  localparam logic [15:0] REG_REPLAY_CFG = 16'h002C;
  localparam logic [15:0] REG_AUDIT_CFG = 16'h0030;
  localparam logic [15:0] REG_AGE_CFG = 16'h0034;
  localparam logic [15:0] REG_SCRATCH = 16'h0038;
  localparam logic [15:0] REG_ERR_STATUS = 16'h0040;
  localparam logic [15:0] REG_ERR_ENABLE = 16'h0044;
  localparam logic [15:0] REG_ERR_FIRST = 16'h0048;
  localparam logic [15:0] REG_ERR_FIRST_INDEX = 16'h004C;
  localparam logic [15:0] REG_ERR_SET = 16'h0050;
  localparam logic [15:0] REG_TIME_NS = 16'h0080;
  localparam logic [15:0] REG_TXTS_STATUS = 16'h00C0;
  localparam logic [15:0] REG_TXTS_INFO = 16'h00C4;
  localparam logic [15:0] REG_TXTS_NS = 16'h00C8;
  localparam logic [15:0] REG_TXTS_SEC = 16'h00CC;

  localparam logic [31:0] ID_VALUE = 32'h5054_4C01;
  localparam int STATUS_INIT_DONE = 0;
  localparam int STATUS_AUDIT_BUSY = 1;
  localparam int TXTS_OVERFLOW = 16;

  // Port blocks
  localparam logic [15:0] PORT_BASE = 16'h0400;
  localparam logic [15:0] PORT_STRIDE = 16'h0040;
  localparam logic [15:0] PORT_CTRL = 16'h00;
  localparam logic [15:0] PORT_PCP_MAP = 16'h04;
  localparam logic [15:0] PORT_CLASS_MODE = 16'h08;
  localparam logic [15:0] PORT_HOLDOFF = 16'h0C;
  localparam logic [15:0] PORT_STATUS = 16'h10;
  localparam logic [15:0] PORT_FANOUT = 16'h14;

  // Gate control blocks
  localparam logic [15:0] GCL_BASE = 16'h0800;
  localparam logic [15:0] GCL_CTRL = 16'h00;
  localparam logic [15:0] GCL_ADMIN_LEN = 16'h04;
  localparam logic [15:0] GCL_ADMIN_BASE_NS = 16'h08;
  localparam logic [15:0] GCL_ADMIN_BASE_SEC = 16'h0C;
  localparam logic [15:0] GCL_ADMIN_CYCLE = 16'h10;
  localparam logic [15:0] GCL_SWAP_NS = 16'h14;
  localparam logic [15:0] GCL_SWAP_SEC = 16'h18;
  localparam logic [15:0] GCL_GUARD = 16'h1C;

  // Table windows
  localparam logic [15:0] WIN_FDB = 16'h1000;
  localparam logic [15:0] WIN_VLAN = 16'h1040;
  localparam logic [15:0] WIN_STREAM = 16'h1080;
  localparam logic [15:0] WIN_PSFP = 16'h10C0;
  localparam logic [15:0] WIN_METER = 16'h1100;
  localparam logic [15:0] WIN_GCL = 16'h1140;
  localparam logic [15:0] WIN_CBS = 16'h1180;
  localparam logic [15:0] WIN_CREDIT = 16'h11C0;
  localparam logic [15:0] WIN_THRESH = 16'h1200;
  localparam logic [15:0] WIN_CMD = 16'h00;
  localparam logic [15:0] WIN_WSTATUS = 16'h04;
  localparam logic [15:0] WIN_DATA0 = 16'h10;

  // Thresholds window entries: DATA0 ingress, DATA1 egress
  localparam int THRESH_ENTRIES = 88;
  localparam logic [31:0] THRESH_IN_RESET = 32'h0008_0080;
  localparam logic [31:0] THRESH_EG_RESET = 32'h0008_0040;
  localparam logic [31:0] THRESH_FIELDS = 32'h000F_3FFF;

  localparam int OP_READ = 0;
  localparam int OP_WRITE = 1;
  localparam int OP_INSERT = 2;
  localparam int OP_DELETE = 3;
  localparam int OP_FLUSH = 4;

  // Statistics
  localparam logic [15:0] REG_STAT_SEL = 16'h1400;
  localparam logic [15:0] REG_STAT_LO = 16'h1404;
  localparam logic [15:0] REG_STAT_HI = 16'h1408;

  localparam int STAT_PER_PORT = 64;
  localparam int STAT_RX_FRAMES = 0;
  localparam int STAT_RX_BYTES = 1;
  localparam int STAT_TX_FRAMES = 2;
  localparam int STAT_TX_BYTES = 3;
  localparam int STAT_BAD_CRC = 4;
  localparam int STAT_LINK_FRAMING = 5;
  localparam int STAT_LINK_DISCARDS = 6;
  localparam int STAT_BLOCKS_DROPPED = 7;
  localparam int STAT_NAKS_SENT = 8;
  localparam int STAT_NAKS_RECEIVED = 9;
  localparam int STAT_TIMER_REPLAYS = 10;
  localparam int STAT_FRAMES_RESENT = 11;
  localparam int STAT_LINK_UPS = 12;
  localparam int STAT_CREDIT_CLAMPS = 16;
  localparam int STAT_BUFFER_BASE = 'h2C0;
  localparam int STAT_LEAKS_FREED = STAT_BUFFER_BASE + 8;
  localparam int STAT_AUDIT_SWEEPS = STAT_BUFFER_BASE + 9;
  localparam int STAT_DROP_BASE = 32;

  function automatic logic [15:0] port_reg(input int port, input logic [15:0] offset);
    return PORT_BASE + PORT_STRIDE * 16'(port) + offset;
  endfunction

  function automatic logic [15:0] gcl_reg(input int port, input logic [15:0] offset);
    return GCL_BASE + PORT_STRIDE * 16'(port) + offset;
  endfunction

  function automatic int thresh_index(input int port, input int tclass);
    return 8 * port + tclass;
  endfunction

  function automatic logic [31:0] thresh_value(input int reserve, input int exponent);
    return (32'(exponent) << 16 | 32'(reserve)) & THRESH_FIELDS;
  endfunction

  function automatic int stat_index(input int port, input int counter);
    return STAT_PER_PORT * port + counter;
  endfunction

endpackage
