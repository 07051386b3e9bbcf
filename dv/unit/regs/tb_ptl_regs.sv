// APB register block: local registers with byte strobes, routing to unit
// windows, refusal during core reset and init, and each reset alone
module tb;

  timeunit 1ns; timeprecision 1ps;

  import ptl_pkg::*;

  localparam int REG_UNITS = 10;
  localparam int SILENT_UNIT = 5;
  localparam int SLOW_UNIT = 8;

  logic                               apb_clk;
  logic                               apb_rst_n;
  logic                               apb_psel;
  logic                               apb_penable;
  logic                               apb_pwrite;
  logic        [REG_ADDR_W-1:0]       apb_paddr;
  logic        [          31:0]       apb_pwdata;
  logic        [           3:0]       apb_pstrb;
  logic        [           2:0]       apb_pprot;
  logic        [          31:0]       apb_prdata;
  logic                               apb_pready;
  logic                               apb_pslverr;
  logic                               core_clk;
  logic                               core_rst_n;
  reg_req_t    [ REG_UNITS-1:0]       regs_unit_req;
  reg_rsp_t    [ REG_UNITS-1:0]       unit_regs_rsp;
  logic                               init_done;
  logic                               audit_busy;
  logic        [      CELL_W:0]       free_cells;
  logic        [      DESC_W:0]       free_desc;
  logic        [ NUM_PORTS-1:0]       port_up;
  logic        [ NUM_PORTS-1:0][ 6:0] port_status;
  global_cfg_t                        global_cfg;
  port_cfg_t   [ NUM_PORTS-1:0]       port_cfg;
  logic        [ NUM_PORTS-1:0][31:0] port_fanout;
  logic                               audit_enable;
  logic        [          15:0]       age_period;

  ptl_regs #(
      .REG_UNITS(REG_UNITS)
  ) dut (
      .apb_clk              (apb_clk),
      .apb_rst_n            (apb_rst_n),
      .apb_psel             (apb_psel),
      .apb_penable          (apb_penable),
      .apb_pwrite           (apb_pwrite),
      .apb_paddr            (apb_paddr),
      .apb_pwdata           (apb_pwdata),
      .apb_pstrb            (apb_pstrb),
      .apb_pprot            (apb_pprot),
      .apb_prdata           (apb_prdata),
      .apb_pready           (apb_pready),
      .apb_pslverr          (apb_pslverr),
      .core_clk             (core_clk),
      .core_rst_n           (core_rst_n),
      .regs_unit_req        (regs_unit_req),
      .unit_regs_rsp        (unit_regs_rsp),
      .core_regs_init_done  (init_done),
      .core_regs_audit_busy (audit_busy),
      .core_regs_free_cells (free_cells),
      .core_regs_free_desc  (free_desc),
      .core_regs_port_up    (port_up),
      .core_regs_port_status(port_status),
      .regs_global_cfg      (global_cfg),
      .regs_port_cfg        (port_cfg),
      .regs_port_fanout     (port_fanout),
      .regs_audit_enable    (audit_enable),
      .regs_age_period      (age_period)
  );

  initial begin
    core_clk = 1'b0;
    forever #1.5625ns core_clk = ~core_clk;
  end

  initial begin
    apb_clk = 1'b0;
    #2.2ns;
    forever #5ns apb_clk = ~apb_clk;
  end

  // Unit windows from the register map, independent of the design's decode
  function automatic int unit_of(input logic [15:0] addr);
    if (addr >= 16'h0040 && addr < 16'h0080) return 0;
    if (addr >= 16'h0080 && addr < 16'h00C0) return 1;
    if (addr >= 16'h00C0 && addr < 16'h0100) return 2;
    if (addr >= 16'h0800 && addr < 16'h0A80) return 3;
    if (addr >= 16'h1000 && addr < 16'h1080) return 4;
    if (addr >= 16'h1080 && addr < 16'h10C0) return 5;
    if (addr >= 16'h10C0 && addr < 16'h1140) return 6;
    if (addr >= 16'h1140 && addr < 16'h11C0) return 3;
    if (addr >= 16'h11C0 && addr < 16'h1200) return 7;
    if (addr >= 16'h1200 && addr < 16'h1240) return 8;
    if (addr >= 16'h1400 && addr < 16'h1440) return 9;
    return -1;
  endfunction

  // Unit stubs: a word store each, answering after a random delay. One unit
  // never answers, and every unit refuses offsets ending in 0x3C.
  int          errors;
  logic [31:0] unit_store[REG_UNITS][logic [15:0]];

  for (genvar u = 0; u < REG_UNITS; u++) begin : g_unit
    initial begin
      unit_regs_rsp[u] = '0;
      forever begin
        reg_req_t request;
        @(posedge core_clk);
        unit_regs_rsp[u] <= '0;
        if (core_rst_n && regs_unit_req[u].valid) begin
          request = regs_unit_req[u];
          if (unit_of(request.addr) != u) begin
            errors++;
            $error("unit %0d got address %h", u, request.addr);
          end
          if (u != SILENT_UNIT) begin
            repeat ((u == SLOW_UNIT) ? 300 : $urandom_range(20)) @(posedge core_clk);
            if (request.write) unit_store[u][request.addr] = request.wdata;
            unit_regs_rsp[u] <= '{
                ack: 1'b1,
                err: request.addr[5:0] == 6'h3C,
                rdata:
                request.write
                ?
                '0
                : (
                unit_store[u].exists(request.addr) ? unit_store[u][request.addr] : '0
                )
            };
          end
        end
      end
    end

    // A request is a single-cycle pulse to one unit at a time
    always @(posedge core_clk) begin
      if (core_rst_n && regs_unit_req[u].valid) begin
        for (int other = 0; other < REG_UNITS; other++) begin
          if (other != u && regs_unit_req[other].valid) begin
            errors++;
            $error("units %0d and %0d requested together", u, other);
          end
        end
      end
    end
  end

  // APB master
  task automatic apb(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    @(posedge apb_clk);
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= write;
    apb_paddr   <= addr;
    apb_pwdata  <= wdata;
    apb_pstrb   <= write ? strb : 4'b0;
    @(posedge apb_clk);
    apb_penable <= 1'b1;
    for (int wait_cycles = 0;; wait_cycles++) begin
      @(posedge apb_clk);
      if (apb_pready) break;
      if (wait_cycles > 2000) $fatal(1, "no pready at %h", addr);
    end
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] want,
                             input logic want_err = 1'b0);
    logic [31:0] rdata;
    logic        slverr;
    apb(1'b0, addr, '0, '0, rdata, slverr);
    if (slverr !== want_err || rdata !== want) begin
      errors++;
      $error("read %h: %h err %b, expected %h err %b", addr, rdata, slverr, want, want_err);
    end
  endtask

  task automatic expect_write(input logic [15:0] addr, input logic [31:0] wdata,
                              input logic [3:0] strb, input logic want_err = 1'b0);
    logic [31:0] rdata;
    logic        slverr;
    apb(1'b1, addr, wdata, strb, rdata, slverr);
    if (slverr !== want_err) begin
      errors++;
      $error("write %h: err %b, expected %b", addr, slverr, want_err);
    end
  endtask

  // Access started from a reset release, so that the setup phase is the
  // first APB edge after it
  task automatic apb_from_release(input logic write, input logic [15:0] addr,
                                  input logic [31:0] wdata, output logic [31:0] rdata,
                                  output logic slverr);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = addr;
    apb_pwdata  = wdata;
    apb_pstrb   = write ? 4'hF : 4'h0;
    @(posedge apb_clk);
    apb_penable <= 1'b1;
    for (int wait_cycles = 0;; wait_cycles++) begin
      @(posedge apb_clk);
      if (apb_pready) break;
      if (wait_cycles > 2000) $fatal(1, "no pready at %h after the APB reset", addr);
    end
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  // Access that an APB reset may cut short. It is left in flight after the
  // given number of edges, or ends normally if the slave answers first.
  task automatic open_access(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                             input int edges, output logic done);
    done = 1'b0;
    @(posedge apb_clk);
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= write;
    apb_paddr   <= addr;
    apb_pwdata  <= wdata;
    apb_pstrb   <= write ? 4'hF : 4'h0;
    @(posedge apb_clk);
    apb_penable <= 1'b1;
    for (int n = 0; n < edges; n++) begin
      @(posedge apb_clk);
      if (apb_pready) begin
        done = 1'b1;
        apb_psel    <= 1'b0;
        apb_penable <= 1'b0;
        break;
      end
    end
  endtask

  // APB resets of 100 to 500 ns in mid-traffic with the core running. The
  // first access after each starts on the first edge after the release.
  task automatic apb_reset_rounds(input int rounds);
    logic [31:0] rdata;
    logic        slverr;
    logic        done;
    logic [31:0] scratch_old;
    logic [31:0] scratch_new;
    logic [15:0] addr;
    logic        write;
    logic [15:0] first_addr;
    for (int round = 0; round < rounds; round++) begin
      scratch_old = local_model[16'h0038];
      scratch_new = scratch_old;
      case ($urandom_range(
          4
      ))
        0: begin
          addr  = 16'h0038;
          write = 1'b1;
        end
        1: begin
          addr  = 16'h1200;
          write = 1'b0;
        end
        2: begin
          addr  = 16'h0084;
          write = 1'b0;
        end
        3: begin
          addr  = 16'h0000;
          write = 1'b0;
        end
        default: begin
          addr  = 16'h0004;
          write = 1'b0;
        end
      endcase
      if (write) scratch_new = $urandom();
      open_access(write, addr, scratch_new, $urandom_range(12), done);
      if (done && write) scratch_old = scratch_new;

      // Reset between edges, the bus dropped with it
      #($urandom_range(1, 9) * 1ns);
      apb_rst_n   = 1'b0;
      apb_psel    = 1'b0;
      apb_penable = 1'b0;
      #($urandom_range(100, 500) * 1ns + $urandom_range(0, 999) * 1ps);
      apb_rst_n  = 1'b1;

      // An abandoned write lands whole or not at all
      first_addr = ($urandom_range(3) == 0) ? 16'h0038 : 16'h0000;
      apb_from_release(1'b0, first_addr, '0, rdata, slverr);
      if (first_addr == 16'h0000 && (slverr !== 1'b0 || rdata !== 32'h5054_4C01)) begin
        errors++;
        $error("ID right after APB reset round %0d: %h err %b", round, rdata, slverr);
      end
      if (first_addr == 16'h0038 &&
          (slverr !== 1'b0 || (rdata !== scratch_old && rdata !== scratch_new))) begin
        errors++;
        $error("SCRATCH right after APB reset round %0d: %h err %b, expected %h or %h", round,
               rdata, slverr, scratch_old, scratch_new);
      end
      if (first_addr == 16'h0000) begin
        apb(1'b0, 16'h0038, '0, '0, rdata, slverr);
        if (slverr !== 1'b0 || (rdata !== scratch_old && rdata !== scratch_new)) begin
          errors++;
          $error("SCRATCH after APB reset round %0d: %h err %b, expected %h or %h", round, rdata,
                 slverr, scratch_old, scratch_new);
        end
      end
      local_model[16'h0038] = rdata;
      expect_read(16'h0000, 32'h5054_4C01);
    end
  endtask

  // Local registers: address, reset value, writable bits
  typedef struct {
    logic [15:0] addr;
    logic [31:0] reset;
    logic [31:0] writable;
  } local_reg_t;

  local_reg_t locals[$];
  logic [31:0] local_model[logic [15:0]];

  task automatic build_locals();
    locals = '{
        '{16'h0020, 32'h0000_F1C1, 32'h0000_FFFF},
        '{16'h0024, 32'h0000_05F2, 32'h0000_0FFF},
        '{16'h0028, 32'h0000_2710, 32'h3FFF_FFFF},
        '{16'h002C, 32'h0008_1770, 32'h000F_FFFF},
        '{16'h0030, 32'h0000_0001, 32'h0000_0001},
        '{16'h0034, 32'h0000_3A98, 32'h0000_FFFF},
        '{16'h0038, 32'h0000_0000, 32'hFFFF_FFFF}
    };
    for (int p = 0; p < NUM_PORTS; p++) begin
      locals.push_back('{16'(16'h0400 + 64 * p), 32'h0001_0001, 32'h0FFF_0001});
      locals.push_back('{16'(16'h0404 + 64 * p), 32'h00FA_C688, 32'h00FF_FFFF});
      locals.push_back('{16'(16'h0408 + 64 * p), 32'h0000_0000, 32'h0000_FFFF});
      locals.push_back('{16'(16'h040C + 64 * p), 32'h0000_0064, 32'h0000_FFFF});
      locals.push_back('{16'(16'h0414 + 64 * p), 32'h2222_2222, 32'hFFFF_FFFF});
    end
  endtask

  task automatic reset_model();
    foreach (locals[i]) local_model[locals[i].addr] = locals[i].reset;
  endtask

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] wdata,
                                        input logic [3:0] strb, input logic [31:0] writable);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return ((old_value & ~mask) | (wdata & mask)) & writable;
  endfunction

  localparam logic [31:0] max_frame_values[6] = '{
      32'd1924, 32'd1925, 32'd2295, 32'h0000_FFFF, 32'd1522, 32'd60
  };
  localparam logic [11:0] max_frame_seen[6] = '{
      12'd1924, 12'd1924, 12'd1924, 12'd1924, 12'd1522, 12'd60
  };

  task automatic check_locals();
    foreach (locals[i]) expect_read(locals[i].addr, local_model[locals[i].addr]);
  endtask

  // Configuration outputs follow the registers
  task automatic check_outputs();
    if (global_cfg.rtag_ethertype !== local_model[16'h0020][15:0] ||
        global_cfg.max_frame !== ((local_model[16'h0024][11:0] > 12'd1924) ? 12'd1924 :
                                  local_model[16'h0024][11:0]) ||
        global_cfg.sync_period_ns !== local_model[16'h0028][29:0] ||
        global_cfg.replay_timeout_ns !== local_model[16'h002C][15:0] ||
        global_cfg.replay_limit !== local_model[16'h002C][19:16] ||
        audit_enable !== local_model[16'h0030][0] || age_period !== local_model[16'h0034][15:0])
    begin
      errors++;
      $error("global configuration outputs disagree with the registers");
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [15:0] base;
      base = 16'(16'h0400 + 64 * p);
      if (port_cfg[p].enable !== local_model[base][0] ||
          port_cfg[p].pvid !== local_model[base][27:16] ||
          port_cfg[p].pcp_to_class !== local_model[base+4][23:0] ||
          port_cfg[p].express_classes !== local_model[base+8][7:0] ||
          port_cfg[p].hold_classes !== local_model[base+8][15:8] ||
          port_cfg[p].down_holdoff_us !== local_model[base+12][15:0] ||
          port_fanout[p] !== local_model[base+20]) begin
        errors++;
        $error("port %0d configuration outputs disagree with the registers", p);
      end
    end
  endtask

  task automatic random_local_writes(input int count);
    for (int n = 0; n < count; n++) begin
      int          pick;
      logic [31:0] wdata;
      logic [ 3:0] strb;
      pick  = $urandom_range(locals.size() - 1);
      wdata = $urandom();
      strb  = 4'($urandom_range(1, 15));
      expect_write(locals[pick].addr, wdata, strb);
      local_model[locals[pick].addr] =
          merge(local_model[locals[pick].addr], wdata, strb, locals[pick].writable);
    end
  endtask

  task automatic unit_traffic(input int count);
    logic [31:0] expected [logic [15:0]];
    logic [15:0] addresses[$];
    for (int n = 0; n < count; n++) begin
      logic [15:0] addr;
      int          unit;
      logic [31:0] wdata;
      do begin
        addr = 16'($urandom_range(16'h1440)) & 16'hFFFC;
        unit = unit_of(addr);
      end while (unit < 0 || unit == SILENT_UNIT || addr[5:0] == 6'h3C);
      wdata = $urandom();
      expect_write(addr, wdata, 4'hF);
      expected[addr] = wdata;
      addresses.push_back(addr);
    end
    foreach (addresses[i]) expect_read(addresses[i], expected[addresses[i]]);
  endtask

  initial begin
    logic [31:0] rdata;
    logic        slverr;
    errors = 0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    init_done = 1'b0;
    audit_busy = 1'b0;
    free_cells = 14'd8192;
    free_desc = 14'd8190;
    port_up = 11'h5A5;
    for (int p = 0; p < NUM_PORTS; p++) port_status[p] = 7'(p * 9);
    build_locals();
    reset_model();
    apb_rst_n  = 1'b0;
    core_rst_n = 1'b0;
    #30ns;
    apb_rst_n = 1'b1;

    // Core in reset, then running its init sweep
    expect_read(16'h0004, 32'h0);
    expect_read(16'h0000, 32'h0, 1'b1);
    core_rst_n = 1'b1;
    expect_write(16'h0038, 32'hDEAD_BEEF, 4'hF, 1'b1);
    expect_read(16'h0038, 32'h0, 1'b1);
    init_done  = 1'b1;
    audit_busy = 1'b1;
    repeat (4) @(posedge apb_clk);
    expect_read(16'h0004, 32'h3);
    audit_busy = 1'b0;

    // Reset values, read-only status and unlisted addresses
    expect_read(16'h0000, 32'h5054_4C01);
    expect_read(16'h0008, 32'd8192);
    expect_read(16'h000C, 32'd8190);
    expect_read(16'h0010, 32'h5A5);
    for (int p = 0; p < NUM_PORTS; p++) expect_read(16'(16'h0410 + 64 * p), 32'(p * 9));
    check_locals();
    check_outputs();
    expect_read(16'h0018, 32'h0, 1'b1);
    expect_read(16'h0418, 32'h0, 1'b1);
    expect_read(16'h06C0, 32'h0, 1'b1);
    expect_read(16'h0100, 32'h0, 1'b1);
    expect_write(16'h2000, 32'h1, 4'hF, 1'b1);

    // Byte-strobed writes to local registers
    random_local_writes(150);
    check_locals();
    check_outputs();

    // MAX_FRAME reads back as written, and the ports see at most 1,924
    foreach (max_frame_values[i]) begin
      expect_write(16'h0024, max_frame_values[i], 4'hF);
      local_model[16'h0024] = max_frame_values[i] & 32'h0000_0FFF;
      expect_read(16'h0024, max_frame_values[i] & 32'h0000_0FFF);
      @(posedge core_clk);
      if (global_cfg.max_frame !== max_frame_seen[i]) begin
        errors++;
        $error("MAX_FRAME %0d: ports see %0d, expected %0d", max_frame_values[i],
               global_cfg.max_frame, max_frame_seen[i]);
      end
    end
    check_locals();
    check_outputs();

    // Unit windows, a unit error and a unit that never answers
    unit_traffic(60);
    expect_read(16'h10BC, 32'h0, 1'b1);
    expect_read(16'h00FC, 32'h0, 1'b1);

    // Core reset under a pending access, then an access right after init
    fork
      begin
        apb(1'b0, 16'h1080, '0, '0, rdata, slverr);
        if (!slverr) begin
          errors++;
          $error("access abandoned by a core reset ended without pslverr");
        end
      end
      begin
        repeat (20) @(posedge core_clk);
        #0.4ns core_rst_n = 1'b0;
        init_done = 1'b0;
      end
    join
    reset_model();
    repeat (3) @(posedge core_clk);
    core_rst_n = 1'b1;
    repeat (30) @(posedge core_clk);
    init_done = 1'b1;
    wait (dut.apb_core_ready);
    expect_read(16'h0000, 32'h5054_4C01);
    check_locals();
    check_outputs();
    unit_traffic(10);

    // APB reset under a pending access to a slow unit. The access right after
    // it must not take the late answer, and its write must land.
    random_local_writes(20);
    @(posedge apb_clk);
    apb_psel   <= 1'b1;
    apb_paddr  <= 16'h1200;
    apb_pwrite <= 1'b0;
    @(posedge apb_clk);
    apb_penable <= 1'b1;
    repeat (4) @(posedge apb_clk);
    #1ns apb_rst_n = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    #10ns;
    @(posedge apb_clk);
    apb_rst_n <= 1'b1;
    expect_write(16'h1208, 32'h1234_5678, 4'hF);
    expect_read(16'h1208, 32'h1234_5678);
    expect_read(16'h0000, 32'h5054_4C01);
    check_locals();
    check_outputs();
    unit_traffic(10);

    // First access after each of many APB resets
    apb_reset_rounds(60);
    check_locals();
    check_outputs();
    unit_traffic(10);

    if (errors == 0) begin
      $display("PASS tb_ptl_regs");
    end
    $finish;
  end

endmodule
