// PTP time base: rate, rate adjust, offset and absolute steps, latched reads
module tb;

  timeunit 1ns; timeprecision 1ps;

  import ptl_pkg::*;

  typedef logic signed [127:0] wide_t;

  localparam wide_t NS_ONE = wide_t'(1) << 32;
  localparam wide_t SEC_ONE = wide_t'(1_000_000_000) << 32;
  localparam wide_t WRAP_ALL = (wide_t'(1) << SEC_W) * SEC_ONE;
  localparam int SWITCH_CYCLES = 6;
  localparam int STEP_CYCLES = 8;

  // Register offsets from the register map
  localparam logic [15:0] TIME_NS = 16'h0080;
  localparam logic [15:0] TIME_SEC_LO = 16'h0084;
  localparam logic [15:0] TIME_SEC_HI = 16'h0088;
  localparam logic [15:0] TIME_FRAC = 16'h008C;
  localparam logic [15:0] INCR_NS = 16'h0090;
  localparam logic [15:0] INCR_FRAC = 16'h0094;
  localparam logic [15:0] RATE_ADJ = 16'h0098;
  localparam logic [15:0] STEP_NS = 16'h00A0;
  localparam logic [15:0] STEP_SEC_LO = 16'h00A4;
  localparam logic [15:0] STEP_SEC_HI = 16'h00A8;
  localparam logic [15:0] STEP_CTRL = 16'h00AC;
  localparam logic [15:0] LOCAL_NS = 16'h00B0;
  localparam logic [15:0] LOCAL_SEC_LO = 16'h00B4;

  logic      clk;
  logic      rst_n;
  reg_req_t  reg_req;
  reg_rsp_t  reg_rsp;
  ptp_time_t ptp_time;
  ptp_time_t local_time;
  logic      step_pulse;

  ptl_timebase dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .reg_req            (reg_req),
      .reg_rsp            (reg_rsp),
      .timebase_time      (ptp_time),
      .timebase_local_time(local_time),
      .timebase_step      (step_pulse)
  );

  initial begin
    clk = 1'b0;
    forever #1.5625ns clk = ~clk;
  end

  // Seconds wrap at 2^48, so offsets compare modulo the whole range
  function automatic wide_t wrap(input wide_t value);
    return ((value % WRAP_ALL) + WRAP_ALL) % WRAP_ALL;
  endfunction

  function automatic wide_t to_wide(input ptp_time_t t);
    return (wide_t'(t.sec) * SEC_ONE) + (wide_t'(t.ns) << 32) + wide_t'(t.frac);
  endfunction

  // Model state: the increment per cycle, and the PTP offset over local time
  wide_t addend;
  wide_t offset;
  wide_t previous_offset;
  int    offset_age;
  bit    absolute_pending;
  wide_t absolute_value;
  bit    running;
  bit    rate_changing;
  int    errors;
  wide_t last_local;
  wide_t last_ptp;
  bit    have_last;
  int    cycles;

  // Per-cycle checks against the model
  always @(posedge clk) begin
    wide_t local_now;
    wide_t ptp_now;
    wide_t step_seen;
    #100ps;
    local_now = to_wide(local_time);
    ptp_now   = to_wide(ptp_time);
    if (!rst_n) begin
      have_last = 1'b0;
    end else if (running) begin
      if (local_time.ns >= NS_PER_SEC || ptp_time.ns >= NS_PER_SEC) begin
        errors++;
        $error("nanoseconds out of range: ptp %0d local %0d", ptp_time.ns, local_time.ns);
      end
      if (have_last) begin
        cycles++;
        if (!rate_changing && local_now - last_local != addend) begin
          errors++;
          $error("local time advanced by %0d, expected %0d", local_now - last_local, addend);
        end
        step_seen = wrap(ptp_now - local_now);
        if (absolute_pending) begin
          if (ptp_now == absolute_value) begin
            absolute_pending = 1'b0;
            offset = step_seen;
            previous_offset = step_seen;
            offset_age = STEP_CYCLES;
          end else if (offset_age >= STEP_CYCLES) begin
            errors++;
            $error("absolute step not applied within %0d cycles", STEP_CYCLES);
            absolute_pending = 1'b0;
          end else if (step_seen != wrap(offset)) begin
            errors++;
            $error("PTP time moved before the absolute step");
          end
        end else if (step_seen != wrap(
                offset
            ) && !(offset_age < STEP_CYCLES && step_seen == wrap(
                previous_offset
            ))) begin
          errors++;
          $error("PTP time is %0d over local, expected %0d", step_seen, offset);
        end
      end
      last_local = local_now;
      last_ptp   = ptp_now;
      have_last  = 1'b1;
      offset_age++;
    end
  end

  task automatic access (input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                         output logic [31:0] rdata, output logic err);
    @(negedge clk);
    reg_req = '{valid: 1'b1, write: write, addr: addr, wdata: wdata, wstrb: 4'hF};
    @(negedge clk);
    reg_req = '0;
    for (int wait_cycles = 0; !reg_rsp.ack; wait_cycles++) begin
      if (wait_cycles > 16) $fatal(1, "no response at %h", addr);
      @(negedge clk);
    end
    rdata = reg_rsp.rdata;
    err   = reg_rsp.err;
  endtask

  task automatic write_reg(input logic [15:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic        err;
    access (1'b1, addr, wdata, rdata, err);
    if (err) begin
      errors++;
      $error("write to %h answered with an error", addr);
    end
  endtask

  task automatic read_reg(input logic [15:0] addr, output logic [31:0] rdata);
    logic err;
    access (1'b0, addr, '0, rdata, err);
    if (err) begin
      errors++;
      $error("read of %h answered with an error", addr);
    end
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] want);
    logic [31:0] rdata;
    read_reg(addr, rdata);
    if (rdata !== want) begin
      errors++;
      $error("register %h reads %h, expected %h", addr, rdata, want);
    end
  endtask

  // Local time must advance by exactly the new addend once the writes settle
  task automatic set_rate(input logic [3:0] incr_ns, input logic [31:0] incr_frac,
                          input logic signed [31:0] rate_adj);
    rate_changing = 1'b1;
    write_reg(INCR_NS, 32'(incr_ns));
    write_reg(INCR_FRAC, incr_frac);
    write_reg(RATE_ADJ, rate_adj);
    addend = (wide_t'(incr_ns) << 32) + wide_t'(incr_frac) + wide_t'(rate_adj);
    repeat (SWITCH_CYCLES) @(negedge clk);
    rate_changing = 1'b0;
  endtask

  task automatic offset_step(input logic negative, input logic [47:0] sec, input logic [29:0] ns);
    wide_t amount;
    write_reg(STEP_NS, {negative, 1'b0, ns});
    write_reg(STEP_SEC_LO, sec[31:0]);
    write_reg(STEP_SEC_HI, 32'(sec[47:32]));
    amount = wide_t'(sec) * SEC_ONE + (wide_t'(ns) << 32);
    previous_offset = offset;
    offset = negative ? offset - amount : offset + amount;
    offset_age = -2;
    write_reg(STEP_CTRL, 32'h1);
    wait_step_done();
    expect_reg(STEP_NS, {negative, 1'b0, ns});
  endtask

  task automatic absolute_step(input logic [47:0] sec, input logic [29:0] ns);
    write_reg(STEP_NS, 32'(ns));
    write_reg(STEP_SEC_LO, sec[31:0]);
    write_reg(STEP_SEC_HI, 32'(sec[47:32]));
    absolute_value = wide_t'(sec) * SEC_ONE + (wide_t'(ns) << 32);
    absolute_pending = 1'b1;
    offset_age = -2;
    write_reg(STEP_CTRL, 32'h3);
    wait_step_done();
    expect_reg(STEP_NS, 32'(ns));
    if (absolute_pending) begin
      errors++;
      $error("absolute step never seen");
    end
  endtask

  // A step register write right after go is dropped, and go clears in time
  task automatic wait_step_done();
    logic [31:0] rdata;
    write_reg(STEP_NS, 32'h7FFF_FFFF);
    repeat (STEP_CYCLES) @(negedge clk);
    read_reg(STEP_CTRL, rdata);
    if (rdata[0]) begin
      errors++;
      $error("go still set %0d cycles after the step", STEP_CYCLES);
    end
  endtask

  // A read of TIME_NS latches seconds and fraction of the same cycle
  task automatic check_latch();
    ptp_time_t        sampled;
    ptp_time_t        local_sampled;
    logic      [31:0] rdata;
    logic             err;
    @(negedge clk);
    reg_req = '{valid: 1'b1, write: 1'b0, addr: TIME_NS, wdata: '0, wstrb: 4'hF};
    sampled = ptp_time;
    local_sampled = local_time;
    @(negedge clk);
    reg_req = '0;
    while (!reg_rsp.ack) @(negedge clk);
    if (reg_rsp.rdata !== 32'(sampled.ns)) begin
      errors++;
      $error("TIME_NS %0d, time was %0d", reg_rsp.rdata, sampled.ns);
    end
    repeat (20) @(negedge clk);
    expect_reg(TIME_SEC_LO, sampled.sec[31:0]);
    expect_reg(TIME_SEC_HI, 32'(sampled.sec[47:32]));
    expect_reg(TIME_FRAC, sampled.frac);
    expect_reg(LOCAL_NS, 32'(local_sampled.ns));
    expect_reg(LOCAL_SEC_LO, local_sampled.sec[31:0]);
  endtask

  initial begin
    logic [31:0] rdata;
    logic        err;
    errors = 0;
    cycles = 0;
    running = 1'b0;
    rate_changing = 1'b0;
    have_last = 1'b0;
    absolute_pending = 1'b0;
    reg_req = '0;
    addend = (wide_t'(3) << 32) + wide_t'(32'h2000_0000);
    offset = '0;
    previous_offset = '0;
    offset_age = STEP_CYCLES;
    rst_n = 1'b0;
    #10ns;
    @(negedge clk) rst_n = 1'b1;

    // Reset values, and an access in the first cycle after reset
    expect_reg(INCR_NS, 32'h3);
    expect_reg(INCR_FRAC, 32'h2000_0000);
    expect_reg(RATE_ADJ, 32'h0);
    expect_reg(STEP_CTRL, 32'h0);
    access (1'b0, 16'h009C, '0, rdata, err);
    if (!err) begin
      errors++;
      $error("unlisted address answered without error");
    end
    repeat (4) @(negedge clk);
    running = 1'b1;
    repeat (50) @(negedge clk);

    // Nominal rate, then faster and slower by a fraction
    check_latch();
    set_rate(4'd3, 32'h2000_0000, 32'sd4295);
    repeat (200) @(negedge clk);
    set_rate(4'd3, 32'h2000_0000, -32'sd1_000_000);
    repeat (200) @(negedge clk);
    set_rate(4'd6, 32'h4000_0000, 32'sd0);
    repeat (100) @(negedge clk);
    set_rate(4'd3, 32'h2000_0000, 32'sd0);

    // Steps: absolute close to a seconds boundary, then offsets both ways
    absolute_step(48'h0000_0000_0005, 30'd999_999_800);
    repeat (200) @(negedge clk);
    check_latch();
    offset_step(1'b1, 48'd0, 30'd500);
    repeat (50) @(negedge clk);
    offset_step(1'b0, 48'd2, 30'd999_999_999);
    repeat (50) @(negedge clk);
    offset_step(1'b1, 48'h1234_5678_9ABC, 30'd1_073_741_823);
    repeat (50) @(negedge clk);
    absolute_step(48'hFFFF_FFFF_FFFF, 30'd999_999_990);
    repeat (50) @(negedge clk);
    check_latch();

    // Reset in mid-run
    running = 1'b0;
    #1.1ns rst_n = 1'b0;
    #10ns;
    @(negedge clk) rst_n = 1'b1;
    if (ptp_time !== '0 || local_time !== '0) begin
      errors++;
      $error("time not cleared by reset");
    end
    addend = (wide_t'(3) << 32) + wide_t'(32'h2000_0000);
    offset = '0;
    expect_reg(INCR_NS, 32'h3);
    repeat (4) @(negedge clk);
    running = 1'b1;
    repeat (50) @(negedge clk);

    if (cycles < 1000) begin
      errors++;
      $error("only %0d cycles checked", cycles);
    end
    if (errors == 0) begin
      $display("PASS tb_ptl_timebase");
    end
    $finish;
  end

endmodule
