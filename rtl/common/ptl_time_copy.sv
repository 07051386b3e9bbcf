// Port-domain copy of the core PTP time. Every 16 core cycles the core side
// captures its time and passes it over with a toggle handshake. The port side
// adds the mean crossing delay, loads the result and advances the copy by the
// nominal port period on every other port clock. A load that would move the
// copy backward holds it instead, unless the snapshot was flagged as a step.
module ptl_time_copy
  import ptl_pkg::*;
#(
    parameter int unsigned PORT_PERIOD_PS  = 6400,
    parameter int unsigned CORE_PERIOD_PS  = 3125,
    parameter int unsigned TIME_LAG_CYCLES = 0
) (
    input  logic      core_clk,
    input  logic      core_rst_n,
    input  ptp_time_t core_time,
    input  logic      core_step,
    input  logic      port_clk,
    input  logic      port_rst_n,
    output tod_t      port_time,
    output ctime_t    port_ctime
);

  localparam int unsigned FIXED_W = NS_W + FRAC_W;
  localparam int unsigned SNAPSHOT_CYCLES = 16;
  localparam logic [FIXED_W:0] NS_WRAP = (FIXED_W + 1)'(NS_PER_SEC) << FRAC_W;

  // Picoseconds to nanoseconds with a 32-bit fraction
  function automatic logic [FIXED_W-1:0] ps_to_fixed(input longint unsigned picoseconds);
    return FIXED_W'((picoseconds << FRAC_W) / 1000);
  endfunction

  // From the core capture edge the toggle takes two to three port clocks
  // through the synchronizer and one more for the sum stage. We add the
  // middle of that range, the core cycles the time is late by, and half a
  // nanosecond to centre the truncation of the port's whole nanoseconds.
  localparam longint unsigned CROSSING_PS =
      (longint'(TIME_LAG_CYCLES) + 64'd1) * longint'(CORE_PERIOD_PS) +
      (64'd7 * longint'(PORT_PERIOD_PS)) / 64'd2 + 64'd500;
  localparam logic [FIXED_W-1:0] PERIOD_FIXED = ps_to_fixed(longint'(PORT_PERIOD_PS));
  localparam logic [FIXED_W-1:0] CROSSING_FIXED = ps_to_fixed(CROSSING_PS);

  // Time plus an addend below one second
  function automatic ptp_time_t add_time(input ptp_time_t base, input logic [FIXED_W-1:0] addend);
    logic      [  FIXED_W:0] sum;
    logic      [FIXED_W-1:0] wrapped;
    ptp_time_t               result;
    sum     = {1'b0, base.ns, base.frac} + {1'b0, addend};
    wrapped = FIXED_W'(sum - NS_WRAP);
    if (sum >= NS_WRAP) begin
      result.sec = base.sec + 1'b1;
      {result.ns, result.frac} = wrapped;
    end else begin
      result.sec = base.sec;
      {result.ns, result.frac} = sum[FIXED_W-1:0];
    end
    return result;
  endfunction

  // Core side snapshot
  logic      [$clog2(SNAPSHOT_CYCLES)-1:0] cadence;
  logic                                    core_req;
  logic                                    core_ack;
  logic                                    core_idle;
  logic                                    capture;
  logic                                    step_pending;
  ptp_time_t                               snap_time;
  logic                                    snap_step;

  assign core_idle = (core_ack == core_req);
  assign capture   = core_idle && (cadence == '1);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cadence <= '0;
    end else if (capture) begin
      cadence <= '0;
    end else if (cadence != '1) begin
      cadence <= cadence + 1'b1;
    end
  end

  // A core reset restarts time, so the first snapshot after it counts as a step
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      core_req     <= 1'b0;
      step_pending <= 1'b1;
      snap_step    <= 1'b1;
    end else if (capture) begin
      core_req     <= ~core_req;
      step_pending <= 1'b0;
      snap_step    <= step_pending || core_step;
    end else if (core_step) begin
      step_pending <= 1'b1;
    end
  end

  always_ff @(posedge core_clk) begin
    if (capture) begin
      snap_time <= core_time;
    end
  end

  // Port side load
  logic      port_req;
  logic      port_seen;
  logic      sum_pending;
  logic      sum_step;
  ptp_time_t sum_time;
  logic      copy_loaded;
  ptp_time_t copy_time;
  ptp_time_t advanced_time;
  logic      take_sum;

  ptl_sync req_sync (
      .clk  (port_clk),
      .rst_n(port_rst_n),
      .d    (core_req),
      .q    (port_req)
  );

  ptl_sync ack_sync (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .d    (port_seen),
      .q    (core_ack)
  );

  // snap_time and snap_step hold still from the toggle until the ack returns
  always_ff @(posedge port_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      port_seen   <= 1'b0;
      sum_pending <= 1'b0;
    end else begin
      port_seen   <= port_req;
      sum_pending <= (port_req != port_seen);
    end
  end

  always_ff @(posedge port_clk) begin
    if (port_req != port_seen) begin
      sum_time <= add_time(snap_time, CROSSING_FIXED);
      sum_step <= snap_step;
    end
  end

  // Advance, load, or hold where a load would run backward
  assign advanced_time = add_time(copy_time, PERIOD_FIXED);
  assign take_sum = sum_step || !copy_loaded || (sum_time >= copy_time);

  always_ff @(posedge port_clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      copy_loaded <= 1'b0;
      copy_time   <= '0;
    end else if (sum_pending) begin
      copy_loaded <= 1'b1;
      copy_time   <= take_sum ? sum_time : copy_time;
    end else begin
      copy_time <= advanced_time;
    end
  end

  assign port_time  = '{sec: copy_time.sec, ns: copy_time.ns};
  assign port_ctime = {copy_time.sec[1:0], copy_time.ns};

endmodule
