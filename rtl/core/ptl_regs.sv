// APB4 register slave. An access is held in the APB domain and passed to the
// core with a four-phase request and acknowledge. The core side answers the
// global and port configuration registers itself and forwards every other
// window to its unit as a one-cycle request on reg_req_t. STATUS is answered
// in the APB domain, and every other access is refused with pslverr while
// the core is in reset or still running its init sweep.
module ptl_regs
  import ptl_pkg::*;
#(
    parameter int unsigned REG_UNITS = 10,
    parameter int unsigned UNIT_TIMEOUT = 1023
) (
    // APB domain
    input  logic                  apb_clk,
    input  logic                  apb_rst_n,
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    // Bits 1:0 of the byte address are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [REG_ADDR_W-1:0] apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [          31:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    // Protection attributes carry no meaning for this slave
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [          31:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // Core domain
    input  logic                              core_clk,
    input  logic                              core_rst_n,
    output reg_req_t    [REG_UNITS-1:0]       regs_unit_req,
    input  reg_rsp_t    [REG_UNITS-1:0]       unit_regs_rsp,
    input  logic                              core_regs_init_done,
    input  logic                              core_regs_audit_busy,
    input  logic        [     CELL_W:0]       core_regs_free_cells,
    input  logic        [     DESC_W:0]       core_regs_free_desc,
    input  logic        [NUM_PORTS-1:0]       core_regs_port_up,
    input  logic        [NUM_PORTS-1:0][ 6:0] core_regs_port_status,
    output global_cfg_t                       regs_global_cfg,
    output port_cfg_t   [NUM_PORTS-1:0]       regs_port_cfg,
    output logic        [NUM_PORTS-1:0][31:0] regs_port_fanout,
    output logic                              regs_audit_enable,
    output logic        [         15:0]       regs_age_period
);

  // Register map
  localparam logic [REG_ADDR_W-1:0] ID = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] STATUS = 16'h0004;
  localparam logic [REG_ADDR_W-1:0] FREE_CELLS = 16'h0008;
  localparam logic [REG_ADDR_W-1:0] FREE_DESC = 16'h000C;
  localparam logic [REG_ADDR_W-1:0] PORT_UP = 16'h0010;
  localparam logic [REG_ADDR_W-1:0] RTAG_CFG = 16'h0020;
  localparam logic [REG_ADDR_W-1:0] MAX_FRAME = 16'h0024;
  localparam logic [REG_ADDR_W-1:0] SYNC_PERIOD = 16'h0028;
  localparam logic [REG_ADDR_W-1:0] REPLAY_CFG = 16'h002C;
  localparam logic [REG_ADDR_W-1:0] AUDIT_CFG = 16'h0030;
  localparam logic [REG_ADDR_W-1:0] AGE_CFG = 16'h0034;
  localparam logic [REG_ADDR_W-1:0] SCRATCH = 16'h0038;

  localparam logic [REG_ADDR_W-1:0] PORT_BASE = 16'h0400;
  localparam logic [5:0] PORT_CTRL = 6'h00;
  localparam logic [5:0] PORT_PCP_MAP = 6'h04;
  localparam logic [5:0] PORT_CLASS_MODE = 6'h08;
  localparam logic [5:0] PORT_HOLDOFF = 6'h0C;
  localparam logic [5:0] PORT_STATUS = 6'h10;
  localparam logic [5:0] PORT_FANOUT = 6'h14;

  localparam logic [31:0] ID_VALUE = 32'h5054_4C01;

  localparam logic [31:0] RTAG_RESET = 32'h0000_F1C1;
  localparam logic [31:0] MAX_FRAME_RESET = 32'h0000_05F2;
  // Longest frame the ports act on, whatever MAX_FRAME holds
  localparam logic [LEN_W:0] MAX_FRAME_LIMIT = (LEN_W + 1)'(1924);
  localparam logic [31:0] SYNC_PERIOD_RESET = 32'h0000_2710;
  localparam logic [31:0] REPLAY_RESET = 32'h0008_1770;
  localparam logic [31:0] AUDIT_RESET = 32'h0000_0001;
  localparam logic [31:0] AGE_RESET = 32'h0000_3A98;
  localparam logic [31:0] PORT_CTRL_RESET = 32'h0001_0001;
  localparam logic [31:0] PCP_MAP_RESET = 32'h00FA_C688;
  localparam logic [31:0] HOLDOFF_RESET = 32'h0000_0064;
  localparam logic [31:0] FANOUT_RESET = 32'h2222_2222;

  // Units behind windows, in the order of regs_unit_req
  localparam int unsigned UNIT_IRQ = 0;
  localparam int unsigned UNIT_TIMEBASE = 1;
  localparam int unsigned UNIT_TXTS = 2;
  localparam int unsigned UNIT_SCHED = 3;
  localparam int unsigned UNIT_FDB = 4;
  localparam int unsigned UNIT_FRER = 5;
  localparam int unsigned UNIT_PSFP = 6;
  localparam int unsigned UNIT_CREDIT = 7;
  localparam int unsigned UNIT_ADMIT = 8;
  localparam int unsigned UNIT_STATS = 9;
  localparam int unsigned UNIT_W = $unsigned($clog2(REG_UNITS));
  localparam int unsigned PORT_INDEX_W = $unsigned($clog2(NUM_PORTS));
  localparam int unsigned WAIT_W = $unsigned($clog2(UNIT_TIMEOUT + 1));

  typedef enum logic [1:0] {
    DECODE_NONE,
    DECODE_LOCAL,
    DECODE_UNIT
  } decode_kind_e;

  typedef struct packed {
    decode_kind_e      kind;
    logic [UNIT_W-1:0] unit;
  } decode_t;

  function automatic decode_t decode(input logic [REG_ADDR_W-1:0] addr);
    decode_t result;
    result = '{kind: DECODE_NONE, unit: '0};
    if (addr < 16'h0040 || (addr >= PORT_BASE && addr < PORT_BASE + 16'(64 * NUM_PORTS))) begin
      result.kind = DECODE_LOCAL;
    end else begin
      result.kind = DECODE_UNIT;
      if (addr < 16'h0080) result.unit = UNIT_W'(UNIT_IRQ);
      else if (addr < 16'h00C0) result.unit = UNIT_W'(UNIT_TIMEBASE);
      else if (addr < 16'h0100) result.unit = UNIT_W'(UNIT_TXTS);
      else if (addr >= 16'h0800 && addr < 16'h0A80) result.unit = UNIT_W'(UNIT_SCHED);
      else if (addr >= 16'h1000 && addr < 16'h1080) result.unit = UNIT_W'(UNIT_FDB);
      else if (addr >= 16'h1080 && addr < 16'h10C0) result.unit = UNIT_W'(UNIT_FRER);
      else if (addr >= 16'h10C0 && addr < 16'h1140) result.unit = UNIT_W'(UNIT_PSFP);
      else if (addr >= 16'h1140 && addr < 16'h11C0) result.unit = UNIT_W'(UNIT_SCHED);
      else if (addr >= 16'h11C0 && addr < 16'h1200) result.unit = UNIT_W'(UNIT_CREDIT);
      else if (addr >= 16'h1200 && addr < 16'h1240) result.unit = UNIT_W'(UNIT_ADMIT);
      else if (addr >= 16'h1400 && addr < 16'h1440) result.unit = UNIT_W'(UNIT_STATS);
      else result.kind = DECODE_NONE;
    end
    return result;
  endfunction

  function automatic logic [31:0] byte_merge(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [3:0] strobe);
    logic [31:0] merged;
    for (int unsigned b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  // Crossing signals
  logic                  apb_req;
  logic                  core_req;
  logic                  core_ack;
  logic                  apb_ack;
  logic [REG_ADDR_W-1:0] hold_addr;
  logic [          31:0] hold_wdata;
  logic [           3:0] hold_strb;
  logic                  hold_write;
  logic [          31:0] answer_rdata;
  logic                  answer_err;
  logic                  core_ready;
  logic                  core_busy;
  logic                  apb_core_ready;
  logic                  apb_audit_busy;

  // APB side
  typedef enum logic [1:0] {
    APB_IDLE,
    APB_WAIT,
    APB_DONE
  } apb_state_e;

  apb_state_e       apb_state;
  logic             apb_access;
  logic             apb_take;
  logic       [1:0] apb_settle;


  logic [REG_ADDR_W-1:0] apb_word_addr;

  assign apb_access = apb_psel && apb_penable && !apb_pready;
  assign apb_take   = apb_access && apb_settle == '0;

  // Byte address, word registers
  assign apb_word_addr = {apb_paddr[REG_ADDR_W-1:2], 2'b00};

  ptl_sync #(
      .WIDTH(3)
  ) apb_in_sync (
      .clk  (apb_clk),
      .rst_n(apb_rst_n),
      .d    ({core_ack, core_ready, core_busy}),
      .q    ({apb_ack, apb_core_ready, apb_audit_busy})
  );

  // After an APB reset the synchronizers read zero until they refill, which
  // would look like a core in reset. We hold any access with pready low until
  // they show the core side again, which also keeps the request low long
  // enough for the core to see that an access it still holds was dropped.
  always_ff @(posedge apb_clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      apb_settle <= '1;
    end else if (apb_settle != '0) begin
      apb_settle <= apb_settle - 1'b1;
    end
  end

  always_ff @(posedge apb_clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      apb_state   <= APB_IDLE;
      apb_req     <= 1'b0;
      apb_pready  <= 1'b0;
      apb_pslverr <= 1'b0;
      apb_prdata  <= '0;
    end else begin
      apb_pready  <= 1'b0;
      apb_pslverr <= 1'b0;
      case (apb_state)
        APB_IDLE: begin
          if (apb_take && apb_word_addr == STATUS) begin
            apb_pready  <= 1'b1;
            apb_pslverr <= 1'b0;
            apb_prdata  <= apb_pwrite ? '0 : {30'b0, apb_audit_busy, apb_core_ready};
            apb_state   <= APB_DONE;
          end else if (apb_take && !apb_core_ready) begin
            apb_pready  <= 1'b1;
            apb_pslverr <= 1'b1;
            apb_prdata  <= '0;
            apb_state   <= APB_DONE;
          end else if (apb_take && !apb_ack) begin
            apb_req   <= 1'b1;
            apb_state <= APB_WAIT;
          end
        end
        APB_WAIT: begin
          if (apb_ack) begin
            apb_req     <= 1'b0;
            apb_pready  <= 1'b1;
            apb_pslverr <= answer_err;
            apb_prdata  <= answer_rdata;
            apb_state   <= APB_DONE;
          end else if (!apb_core_ready) begin
            // The core went into reset under the access, so we give up on it
            apb_req     <= 1'b0;
            apb_pready  <= 1'b1;
            apb_pslverr <= 1'b1;
            apb_prdata  <= '0;
            apb_state   <= APB_DONE;
          end
        end
        APB_DONE: apb_state <= APB_IDLE;
        default:  apb_state <= APB_IDLE;
      endcase
    end
  end

  // Held for the core from the request until the acknowledge
  always_ff @(posedge apb_clk) begin
    if (apb_state == APB_IDLE && apb_access) begin
      hold_addr  <= apb_word_addr;
      hold_wdata <= apb_pwdata;
      hold_strb  <= apb_pstrb;
      hold_write <= apb_pwrite;
    end
  end

  // Core side
  typedef enum logic [2:0] {
    CORE_IDLE,
    CORE_DECODE,
    CORE_WAIT,
    CORE_DONE
  } core_state_e;

  core_state_e                    core_state;
  logic        [  REG_ADDR_W-1:0] access_addr;
  logic        [            31:0] access_wdata;
  logic        [             3:0] access_strb;
  logic                           access_write;
  decode_t                        access_decode;
  logic        [      UNIT_W-1:0] wait_unit;
  logic        [      WAIT_W-1:0] wait_cycles;
  logic                           local_write;
  logic        [            31:0] local_rdata;
  logic                           local_known;
  logic        [PORT_INDEX_W-1:0] port_index;
  logic        [             5:0] port_offset;
  logic                           port_access;
  reg_rsp_t                       unit_rsp;
  logic                           orphan;

  ptl_sync core_req_sync (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .d    (apb_req),
      .q    (core_req)
  );

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      core_ready <= 1'b0;
      core_busy  <= 1'b0;
    end else begin
      core_ready <= core_regs_init_done;
      core_busy  <= core_regs_audit_busy;
    end
  end

  always_ff @(posedge core_clk) begin
    if (core_state == CORE_IDLE && core_req && !core_ack) begin
      access_addr  <= hold_addr;
      access_wdata <= hold_wdata;
      access_strb  <= hold_strb;
      access_write <= hold_write;
    end
  end

  assign access_decode = decode(access_addr);
  assign port_access = access_addr >= PORT_BASE && access_addr < PORT_BASE + 16'(64 * NUM_PORTS);
  assign port_index = PORT_INDEX_W'((access_addr - PORT_BASE) >> 6);
  assign port_offset = access_addr[5:0];
  assign local_write   = core_state == CORE_DECODE && access_decode.kind == DECODE_LOCAL &&
      access_write;

  always_comb begin
    unit_rsp = '0;
    for (int unsigned u = 0; u < REG_UNITS; u++) begin
      if (wait_unit == UNIT_W'(u)) unit_rsp = unit_regs_rsp[u];
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      core_state    <= CORE_IDLE;
      core_ack      <= 1'b0;
      wait_unit     <= '0;
      wait_cycles   <= '0;
      orphan        <= 1'b0;
      regs_unit_req <= '0;
    end else begin
      for (int unsigned u = 0; u < REG_UNITS; u++) begin
        regs_unit_req[u].valid <= 1'b0;
      end
      case (core_state)
        CORE_IDLE: begin
          if (core_req && !core_ack) begin
            core_state <= CORE_DECODE;
          end
        end
        CORE_DECODE: begin
          if (!core_req) begin
            core_state <= CORE_IDLE;
          end else if (access_decode.kind == DECODE_UNIT) begin
            for (int unsigned u = 0; u < REG_UNITS; u++) begin
              regs_unit_req[u] <= '{
                  valid: access_decode.unit == UNIT_W'(u),
                  write: access_write,
                  addr: access_addr,
                  wdata: access_wdata,
                  wstrb: access_strb
              };
            end
            wait_unit   <= access_decode.unit;
            wait_cycles <= '0;
            orphan      <= 1'b0;
            core_state  <= CORE_WAIT;
          end else begin
            core_ack   <= 1'b1;
            core_state <= CORE_DONE;
          end
        end
        CORE_WAIT: begin
          // A unit that never answers is not allowed to hang the bus. A
          // request dropped by an APB reset is still waited for, so its late
          // answer cannot be taken for the next access, but is not acknowledged.
          if (unit_rsp.ack || wait_cycles == WAIT_W'(UNIT_TIMEOUT)) begin
            core_ack     <= !orphan && core_req;
            core_state   <= (orphan || !core_req) ? CORE_IDLE : CORE_DONE;
          end
          if (!core_req) begin
            orphan <= 1'b1;
          end
          wait_cycles <= wait_cycles + 1'b1;
        end
        CORE_DONE: begin
          if (!core_req) begin
            core_ack   <= 1'b0;
            core_state <= CORE_IDLE;
          end
        end
        default: core_state <= CORE_IDLE;
      endcase
    end
  end

  // The answer crosses with core_ack, and the APB side can still see the
  // acknowledge a few of its clocks into a core reset. We keep the answer out
  // of the reset so it cannot change under the APB side's sample.
  always_ff @(posedge core_clk) begin
    if (core_state == CORE_DECODE && core_req && access_decode.kind != DECODE_UNIT) begin
      if (access_decode.kind == DECODE_LOCAL && local_known) begin
        answer_rdata <= access_write ? '0 : local_rdata;
        answer_err   <= 1'b0;
      end else begin
        answer_rdata <= '0;
        answer_err   <= 1'b1;
      end
    end else if (core_state == CORE_WAIT && (unit_rsp.ack || wait_cycles == WAIT_W'(UNIT_TIMEOUT))) begin
      answer_rdata <= unit_rsp.ack ? unit_rsp.rdata : '0;
      answer_err   <= unit_rsp.ack ? unit_rsp.err : 1'b1;
    end
  end

  // Global configuration
  logic [31:0] rtag_reg;
  logic [31:0] max_frame_reg;
  logic [31:0] sync_period_reg;
  logic [31:0] replay_reg;
  logic [31:0] audit_reg;
  logic [31:0] age_reg;
  logic [31:0] scratch_reg;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rtag_reg        <= RTAG_RESET;
      max_frame_reg   <= MAX_FRAME_RESET;
      sync_period_reg <= SYNC_PERIOD_RESET;
      replay_reg      <= REPLAY_RESET;
      audit_reg       <= AUDIT_RESET;
      age_reg         <= AGE_RESET;
      scratch_reg     <= '0;
    end else if (local_write && !port_access) begin
      case (access_addr)
        RTAG_CFG: rtag_reg <= byte_merge(rtag_reg, access_wdata, access_strb) & 32'h0000_FFFF;
        MAX_FRAME:
        max_frame_reg <= byte_merge(max_frame_reg, access_wdata, access_strb) & 32'h0000_0FFF;
        SYNC_PERIOD:
        sync_period_reg <= byte_merge(sync_period_reg, access_wdata, access_strb) & 32'h3FFF_FFFF;
        REPLAY_CFG: replay_reg <= byte_merge(replay_reg, access_wdata, access_strb) & 32'h000F_FFFF;
        AUDIT_CFG: audit_reg <= byte_merge(audit_reg, access_wdata, access_strb) & 32'h0000_0001;
        AGE_CFG: age_reg <= byte_merge(age_reg, access_wdata, access_strb) & 32'h0000_FFFF;
        SCRATCH: scratch_reg <= byte_merge(scratch_reg, access_wdata, access_strb);
        default: ;
      endcase
    end
  end

  // MAX_FRAME reads back as written, and every port sees at most the limit
  logic [LEN_W:0] max_frame_used;

  assign max_frame_used = (max_frame_reg[LEN_W:0] > MAX_FRAME_LIMIT) ? MAX_FRAME_LIMIT :
      max_frame_reg[LEN_W:0];

  assign regs_global_cfg = '{
          rtag_ethertype: rtag_reg[15:0],
          max_frame: max_frame_used,
          sync_period_ns: sync_period_reg[NS_W-1:0],
          replay_timeout_ns: replay_reg[15:0],
          replay_limit: replay_reg[19:16]
      };
  assign regs_audit_enable = audit_reg[0];
  assign regs_age_period = age_reg[15:0];

  // Port configuration
  logic [NUM_PORTS-1:0][31:0] port_ctrl_reg;
  logic [NUM_PORTS-1:0][31:0] port_pcp_reg;
  logic [NUM_PORTS-1:0][31:0] port_mode_reg;
  logic [NUM_PORTS-1:0][31:0] port_holdoff_reg;
  logic [NUM_PORTS-1:0][31:0] port_fanout_reg;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic port_write;

    assign port_write = local_write && port_access && port_index == PORT_INDEX_W'($unsigned(p));

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        port_ctrl_reg[p]    <= PORT_CTRL_RESET;
        port_pcp_reg[p]     <= PCP_MAP_RESET;
        port_mode_reg[p]    <= '0;
        port_holdoff_reg[p] <= HOLDOFF_RESET;
        port_fanout_reg[p]  <= FANOUT_RESET;
      end else if (port_write) begin
        case (port_offset)
          PORT_CTRL:
          port_ctrl_reg[p] <= byte_merge(
              port_ctrl_reg[p], access_wdata, access_strb
          ) & 32'h0FFF_0001;
          PORT_PCP_MAP:
          port_pcp_reg[p] <= byte_merge(port_pcp_reg[p], access_wdata, access_strb) & 32'h00FF_FFFF;
          PORT_CLASS_MODE:
          port_mode_reg[p] <= byte_merge(
              port_mode_reg[p], access_wdata, access_strb
          ) & 32'h0000_FFFF;
          PORT_HOLDOFF:
          port_holdoff_reg[p] <= byte_merge(
              port_holdoff_reg[p], access_wdata, access_strb
          ) & 32'h0000_FFFF;
          PORT_FANOUT:
          port_fanout_reg[p] <= byte_merge(port_fanout_reg[p], access_wdata, access_strb);
          default: ;
        endcase
      end
    end

    assign regs_port_cfg[p] = '{
            enable: port_ctrl_reg[p][0],
            pvid: port_ctrl_reg[p][27:16],
            pcp_to_class: port_pcp_reg[p][23:0],
            express_classes: port_mode_reg[p][7:0],
            hold_classes: port_mode_reg[p][15:8],
            down_holdoff_us: port_holdoff_reg[p][15:0]
        };
    assign regs_port_fanout[p] = port_fanout_reg[p];
  end

  // Local reads
  always_comb begin
    local_known = 1'b1;
    local_rdata = '0;
    if (port_access) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (port_index == PORT_INDEX_W'(p)) begin
          case (port_offset)
            PORT_CTRL:       local_rdata = port_ctrl_reg[p];
            PORT_PCP_MAP:    local_rdata = port_pcp_reg[p];
            PORT_CLASS_MODE: local_rdata = port_mode_reg[p];
            PORT_HOLDOFF:    local_rdata = port_holdoff_reg[p];
            PORT_STATUS:     local_rdata[6:0] = core_regs_port_status[p];
            PORT_FANOUT:     local_rdata = port_fanout_reg[p];
            default:         local_known = 1'b0;
          endcase
        end
      end
    end else begin
      case (access_addr)
        ID:          local_rdata = ID_VALUE;
        STATUS:      local_rdata[1:0] = {core_busy, core_ready};
        FREE_CELLS:  local_rdata[CELL_W:0] = core_regs_free_cells;
        FREE_DESC:   local_rdata[DESC_W:0] = core_regs_free_desc;
        PORT_UP:     local_rdata[NUM_PORTS-1:0] = core_regs_port_up;
        RTAG_CFG:    local_rdata = rtag_reg;
        MAX_FRAME:   local_rdata = max_frame_reg;
        SYNC_PERIOD: local_rdata = sync_period_reg;
        REPLAY_CFG:  local_rdata = replay_reg;
        AUDIT_CFG:   local_rdata = audit_reg;
        AGE_CFG:     local_rdata = age_reg;
        SCRATCH:     local_rdata = scratch_reg;
        default:     local_known = 1'b0;
      endcase
    end
  end

endmodule
