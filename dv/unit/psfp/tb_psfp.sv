// Unit testbench for ptl_psfp
`timescale 1ns / 1ps

module tb;
  import ptl_pkg::*;
  import ptl_stream_pkg::*;

  localparam realtime PERIOD = 3.125ns;
  localparam int unsigned US_CYCLES = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  // DUT connections
  port_cfg_t    [NUM_PORTS-1:0] port_cfg;
  reg_req_t                     reg_req;
  reg_rsp_t                     reg_rsp;
  logic                         in_valid;
  commit_t                      in_commit;
  logic                         in_ready;
  logic                         out_valid;
  commit_t                      out_commit;
  stream_side_t                 out_side;
  logic                         out_ready;
  logic                         count_valid;
  psfp_count_t                  count;
  logic                         count_ready;
  logic                         init_done;

  ptl_psfp #(
      .US_CYCLES(US_CYCLES)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cfg_psfp_port            (port_cfg),
      .reg_req                  (reg_req),
      .reg_rsp                  (reg_rsp),
      .ingress_psfp_commit_valid(in_valid),
      .ingress_psfp_commit      (in_commit),
      .psfp_ingress_commit_ready(in_ready),
      .psfp_frer_commit_valid   (out_valid),
      .psfp_frer_commit         (out_commit),
      .psfp_frer_side           (out_side),
      .frer_psfp_commit_ready   (out_ready),
      .psfp_count_valid         (count_valid),
      .psfp_count               (count),
      .count_psfp_ready         (count_ready),
      .psfp_init_done           (init_done)
  );

  // Reference tables. Buckets count sixteenths of a byte.
  typedef struct {
    bit enable;
    bit block;
    bit gate_open;
    bit meter_enable;
    bit drop_yellow;
    int unsigned meter;
    int unsigned max_sdu;
  } filter_model_t;

  typedef struct {
    longint unsigned cir;
    longint unsigned cbs;
    longint unsigned eir;
    longint unsigned ebs;
    longint unsigned committed;
    longint unsigned excess;
  } meter_model_t;

  filter_model_t filter_model[NUM_STREAMS];
  meter_model_t  meter_model [ NUM_METERS];

  typedef struct packed {
    commit_t      commit;
    stream_side_t side;
  } out_t;

  out_t expect_out[$];
  psfp_count_t expect_count[$];

  int unsigned errors = 0;
  int unsigned frames = 0;
  int unsigned reason_seen[NUM_DROP_REASONS];
  int unsigned yellow_seen = 0;
  int unsigned green_bytes = 0;
  int unsigned prescale = 0;

  task automatic fail(input string message);
    errors++;
    $error("%0t: %s", $realtime, message);
  endtask

  function automatic void clear_model();
    for (int s = 0; s < NUM_STREAMS; s++) filter_model[s] = '{default: 0};
    for (int m = 0; m < NUM_METERS; m++) meter_model[m] = '{default: 0};
  endfunction

  // Reference verdict of one frame, in arrival order
  function automatic void model_frame(input commit_t c);
    port_mask_t dest = c.meta.directed ? port_mask_t'(c.meta.dest_mask) : c.fdb.dest_mask;
    bit early;
    bit stream_ok = c.fdb.stream_valid && !c.meta.directed;
    bit disabled = (c.in_port >= NUM_PORTS) || !port_cfg[c.in_port].enable;
    drop_reason_e reason = DROP_NONE;
    bit yellow = 1'b0;
    out_t o;
    psfp_count_t k;

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p == c.in_port || !port_cfg[p].enable) dest[p] = 1'b0;
    end
    early = c.truncated || (c.err != WERR_NONE) || (!c.meta.directed && !c.fdb.vlan_member)
            || (dest == '0);

    if (!early) begin
      if (disabled) begin
        reason = DROP_FILTER;
      end else if (stream_ok && filter_model[c.fdb.stream].enable) begin
        automatic filter_model_t f = filter_model[c.fdb.stream];
        if (f.block) reason = DROP_FILTER;
        else if (!f.gate_open) reason = DROP_GATE;
        else if (f.max_sdu != 0 && c.len > f.max_sdu) reason = DROP_SDU;
        else if (f.meter_enable) begin
          automatic longint unsigned need = 16 * longint'(c.len);
          if (meter_model[f.meter].committed >= need) begin
            meter_model[f.meter].committed -= need;
            green_bytes += c.len;
          end else if (meter_model[f.meter].excess >= need) begin
            yellow = 1'b1;
            if (f.drop_yellow) reason = DROP_METER;
            else meter_model[f.meter].excess -= need;
          end else begin
            reason = DROP_METER;
          end
        end
      end
    end

    o.commit = c;
    o.side = '0;
    o.side.early_drop = early;
    o.side.reason = reason;
    o.side.stream_valid = stream_ok;
    o.side.stream = c.fdb.stream;
    expect_out.push_back(o);
    reason_seen[reason]++;
    if (yellow) yellow_seen++;

    k.stream  = c.fdb.stream;
    k.matched = stream_ok && !early;
    k.yellow  = yellow;
    if (k.matched || k.yellow) expect_count.push_back(k);
    frames++;
  endfunction

  // Both buckets of every meter fill each microsecond, up to their size
  function automatic void model_tick();
    for (int m = 0; m < NUM_METERS; m++) begin
      meter_model[m].committed += meter_model[m].cir;
      if (meter_model[m].committed > 16 * meter_model[m].cbs)
        meter_model[m].committed = 16 * meter_model[m].cbs;
      meter_model[m].excess += meter_model[m].eir;
      if (meter_model[m].excess > 16 * meter_model[m].ebs)
        meter_model[m].excess = 16 * meter_model[m].ebs;
    end
  endfunction

  // Monitor
  always @(posedge clk) begin
    if (!rst_n) begin
      prescale = 0;
    end else begin
      if (in_valid && in_ready) model_frame(in_commit);
      if (prescale == US_CYCLES - 1) begin
        prescale = 0;
        model_tick();
      end else begin
        prescale++;
      end

      if (out_valid && out_ready) begin
        if (expect_out.size() == 0) fail("frame out of the filter without one in");
        else begin
          automatic out_t e = expect_out.pop_front();
          if (out_commit !== e.commit) fail("frame fields changed in the filter");
          if (out_side !== e.side) begin
            fail($sformatf(
                 "stream %0d verdict %s early %0d, expected %s early %0d",
                 out_side.stream,
                 out_side.reason.name(),
                 out_side.early_drop,
                 e.side.reason.name(),
                 e.side.early_drop
                 ));
          end
        end
      end

      if (count_valid && count_ready) begin
        if (expect_count.size() == 0) fail("counter record without a frame");
        else begin
          automatic psfp_count_t k = expect_count.pop_front();
          if (count !== k) begin
            fail($sformatf(
                 "counter record stream %0d matched %0d yellow %0d, expected %0d %0d %0d",
                 count.stream,
                 count.matched,
                 count.yellow,
                 k.stream,
                 k.matched,
                 k.yellow
                 ));
          end
        end
      end
    end
  end

  // Register access: valid for one cycle, answer in the next
  task automatic reg_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, input bit expect_err = 1'b0);
    @(negedge clk);
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr  = addr;
    reg_req.wdata = wdata;
    reg_req.wstrb = 4'hF;
    @(negedge clk);
    reg_req.valid = 1'b0;
    if (!reg_rsp.ack) fail($sformatf("no answer at 0x%04x", addr));
    if (reg_rsp.err !== expect_err) fail($sformatf("error %0d at 0x%04x", reg_rsp.err, addr));
    rdata = reg_rsp.rdata;
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] wdata);
    logic [31:0] unused;
    reg_access(1'b1, addr, wdata, unused);
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] rdata);
    reg_access(1'b0, addr, '0, rdata);
  endtask

  task automatic window_command(input logic [15:0] base, input int unsigned op,
                                input int unsigned index);
    logic [31:0] status;
    int unsigned guard = 0;
    reg_write(base, (op << 16) | index);
    do begin
      reg_read(base + 16'h04, status);
      guard++;
    end while (status[0] && guard < 200);
    if (status[0]) fail("window stays busy");
    if (status[1]) fail($sformatf("window error after command %0d index %0d", op, index));
  endtask

  task automatic set_filter(input int unsigned s, input filter_model_t f);
    logic [31:0] data0;
    logic [31:0] back;
    data0 = {
      5'b0,
      11'(f.max_sdu),
      8'(f.meter),
      3'b0,
      f.drop_yellow,
      f.meter_enable,
      f.gate_open,
      f.block,
      f.enable
    };
    reg_write(16'h10D0, data0);
    window_command(16'h10C0, 1, s);
    filter_model[s] = f;
    reg_write(16'h10D0, 32'h0);
    window_command(16'h10C0, 0, s);
    reg_read(16'h10D0, back);
    if (back !== data0) fail($sformatf("filter %0d reads 0x%08x, wrote 0x%08x", s, back, data0));
  endtask

  task automatic set_meter(input int unsigned m, input int unsigned cir, input int unsigned cbs,
                           input int unsigned eir, input int unsigned ebs);
    reg_write(16'h1110, cir);
    reg_write(16'h1114, cbs);
    reg_write(16'h1118, eir);
    reg_write(16'h111C, ebs);
    window_command(16'h1100, 1, m);
    meter_model[m].cir = cir;
    meter_model[m].cbs = cbs;
    meter_model[m].eir = eir;
    meter_model[m].ebs = ebs;
    meter_model[m].committed = 16 * longint'(cbs);
    meter_model[m].excess = 16 * longint'(ebs);
  endtask

  task automatic check_meter(input int unsigned m);
    logic [31:0] value;
    meter_model_t expected;
    // The read samples the buckets a few cycles after the command, so the
    // command is kept clear of the microsecond edge
    while (prescale > US_CYCLES - 16) run(1);
    @(negedge clk);
    expected = meter_model[m];
    window_command(16'h1100, 0, m);
    reg_read(16'h1110, value);
    if (value !== expected.cir) fail($sformatf("meter %0d CIR 0x%0x", m, value));
    reg_read(16'h1114, value);
    if (value !== expected.cbs) fail($sformatf("meter %0d CBS 0x%0x", m, value));
    reg_read(16'h1120, value);
    if (value !== 32'(expected.committed / 16)) begin
      fail($sformatf(
           "meter %0d committed bucket %0d, expected %0d", m, value, expected.committed / 16));
    end
    reg_read(16'h1124, value);
    if (value !== 32'(expected.excess / 16)) begin
      fail($sformatf("meter %0d excess bucket %0d, expected %0d", m, value, expected.excess / 16));
    end
  endtask

  // Stimulus
  int unsigned commit_percent = 0;
  int unsigned sink_percent = 100;
  int unsigned gap = 0;
  int unsigned gap_left = 0;
  int fixed_stream = -1;
  int fixed_len = -1;
  int unsigned phase_limit = US_CYCLES;
  int unsigned stream_pool[8] = '{0, 1, 2, 3, 42, 500, 1000, 1023};
  logic commit_taken = 1'b0;

  always @(posedge clk) commit_taken <= in_valid && in_ready;

  function automatic commit_t random_commit();
    commit_t c = '0;
    int unsigned len = (fixed_len >= 0) ? fixed_len : $urandom_range(60, MAX_FRAME_BYTES);
    c.in_port = port_t'($urandom_range(NUM_PORTS - 1));
    c.ctx = ctx_t'($urandom_range(NUM_CTX - 1));
    c.head = cell_t'($urandom());
    c.len = len_t'(len);
    c.cells = cells_of(c.len);
    c.meta.seq_or_tag = 16'($urandom());
    c.meta.rtag_valid = $urandom_range(1);
    c.parse.sa = {$urandom(), 16'($urandom())};
    c.fdb.dest_mask = port_mask_t'($urandom());
    c.fdb.vlan_member = 1'b1;
    c.fdb.stream_valid = 1'b1;
    if (fixed_stream >= 0) begin
      c.in_port = port_t'(0);
      c.fdb.dest_mask = port_mask_t'(1) << 8;
      c.fdb.stream = stream_t'(fixed_stream);
    end else begin
      c.fdb.stream = stream_t'(stream_pool[$urandom_range(7)]);
      case ($urandom_range(
          19
      ))
        0: c.err = WERR_CRC;
        1: c.truncated = 1'b1;
        2: c.fdb.vlan_member = 1'b0;
        3: c.fdb.dest_mask = port_mask_t'(1) << c.in_port;
        4, 5, 6: c.fdb.stream_valid = 1'b0;
        7: c.meta.directed = (c.in_port == HOST_PORT);
        default: ;
      endcase
      c.meta.dest_mask = NUM_NET_PORTS'($urandom());
    end
    return c;
  endfunction

  always @(posedge clk) begin
    #1;
    if (!in_valid || commit_taken) begin
      in_valid = 1'b0;
      if (gap_left > 0) begin
        gap_left--;
      end else if (rst_n && ($urandom_range(99) < commit_percent) && (prescale < phase_limit)) begin
        in_commit = random_commit();
        in_valid  = 1'b1;
        gap_left  = gap;
      end
    end
    out_ready   = $urandom_range(99) < sink_percent;
    count_ready = $urandom_range(99) < sink_percent;
  end

  task automatic run(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
    #2;
  endtask

  task automatic drain();
    int unsigned guard = 0;
    commit_percent = 0;
    sink_percent   = 100;
    while ((in_valid || expect_out.size() != 0 || expect_count.size() != 0) && guard < 5000) begin
      run(1);
      guard++;
    end
    if (guard >= 5000) fail($sformatf("drain stuck with %0d frames", expect_out.size()));
    run(4);
  endtask

  task automatic wait_init();
    int unsigned guard = 0;
    while (!init_done && guard < 3000) begin
      run(1);
      guard++;
    end
    if (!init_done) fail("init sweep did not finish");
  endtask

  task automatic configure();
    filter_model_t f;
    f = '{enable: 1, gate_open: 1, default: 0};
    set_filter(0, f);
    f = '{enable: 1, block: 1, gate_open: 1, default: 0};
    set_filter(1, f);
    f = '{enable: 1, default: 0};
    set_filter(2, f);
    f = '{enable: 1, gate_open: 1, max_sdu: 500, default: 0};
    set_filter(3, f);
    f = '{enable: 1, gate_open: 1, meter_enable: 1, meter: 7, max_sdu: 1400, default: 0};
    set_filter(1000, f);
    f = '{enable: 1, gate_open: 1, meter_enable: 1, drop_yellow: 1, meter: 255, default: 0};
    set_filter(1023, f);
    f = '{enable: 1, gate_open: 1, meter_enable: 1, meter: 9, default: 0};
    set_filter(500, f);
    set_meter(7, 0, 60000, 0, 30000);
    set_meter(255, 0, 20000, 0, 40000);
    set_meter(9, 0, 5000, 0, 5000);
  endtask

  initial begin
    logic [31:0] value;
    in_valid = 1'b0;
    in_commit = '0;
    reg_req = '0;
    out_ready = 1'b1;
    count_ready = 1'b1;
    clear_model();
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_cfg[p] = '0;
      port_cfg[p].enable = 1'b1;
    end
    port_cfg[5].enable = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    wait_init();
    configure();

    // Random frames of a few streams, back to back, with backpressure
    commit_percent = 90;
    sink_percent   = 60;
    run(4000);
    drain();
    check_meter(7);
    check_meter(255);
    check_meter(9);

    // Throughput of a stream without a meter
    begin
      automatic int unsigned start = frames;
      fixed_stream   = 0;
      commit_percent = 100;
      sink_percent   = 100;
      run(1000);
      $display("unmetered frames in 1000 cycles: %0d", frames - start);
      if (frames - start < 990) fail("filter below one frame a cycle");
      drain();
    end

    // One metered stream every cycle: read-modify-write bypass
    set_meter(7, 0, 40000, 0, 20000);
    fixed_stream   = 1000;
    commit_percent = 100;
    sink_percent   = 100;
    run(300);
    sink_percent = 50;
    run(300);
    drain();
    check_meter(7);
    fixed_stream = 1023;
    set_meter(255, 0, 30000, 0, 30000);
    commit_percent = 100;
    run(400);
    drain();
    check_meter(255);

    // Meters at rate: 16 and 8 bytes per microsecond, frames kept clear of the
    // microsecond edge so that the reference sees the same time
    begin
      automatic int unsigned start_green;
      automatic int unsigned bytes;
      set_meter(9, 256, 3000, 128, 2000);
      fixed_stream = 500;
      fixed_len = 100;
      phase_limit = US_CYCLES - 12;
      gap = 7;
      commit_percent = 100;
      run(US_CYCLES * 50);
      start_green = green_bytes;
      run(US_CYCLES * 200);
      bytes = green_bytes - start_green;
      drain();
      $display("meter at rate: %0d green bytes in 200 us, CIR 16 bytes/us", bytes);
      if (bytes < 16 * 200 - 200 || bytes > 16 * 200 + 200) fail("committed rate not kept");
      check_meter(9);
      phase_limit = US_CYCLES;
      gap = 0;
      fixed_len = -1;
      fixed_stream = -1;
    end

    // Window errors
    reg_write(16'h10C0, (1 << 16) | 2000);
    reg_read(16'h10C4, value);
    if (!value[1]) fail("bad filter index not refused");
    reg_write(16'h1100, (5 << 16) | 3);
    reg_read(16'h1104, value);
    if (!value[1]) fail("unknown meter operation not refused");
    reg_access(1'b0, 16'h10C8, '0, value, 1'b1);

    // Core reset in mid-traffic, then a frame in the first cycle after init
    commit_percent = 90;
    sink_percent   = 70;
    run(500);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    expect_out.delete();
    expect_count.delete();
    clear_model();
    commit_percent = 100;
    rst_n = 1'b1;
    wait_init();
    run(200);
    drain();
    configure();
    commit_percent = 90;
    sink_percent   = 70;
    run(2000);
    drain();

    for (int r = 0; r < NUM_DROP_REASONS; r++) begin
      automatic drop_reason_e reason = drop_reason_e'(r);
      if (reason_seen[r] != 0) $display("%s %0d", reason.name(), reason_seen[r]);
    end
    $display("yellow frames %0d", yellow_seen);
    if (reason_seen[DROP_FILTER] == 0 || reason_seen[DROP_GATE] == 0 || reason_seen[DROP_SDU] == 0
        || reason_seen[DROP_METER] == 0 || yellow_seen == 0) begin
      fail("a verdict was never produced");
    end
    if (errors == 0 && frames > 4000) begin
      $display("frames %0d", frames);
      $display("PASS tb_psfp");
    end else begin
      $error("tb_psfp failed: %0d errors, %0d frames", errors, frames);
    end
    $finish;
  end

endmodule
