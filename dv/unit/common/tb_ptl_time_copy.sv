// Port time copies with the port clock 200 ppm slow and fast, across steps and
// resets. The local copy must run on through every step.
module tb;

  timeunit 1ns; timeprecision 1ps;

  import ptl_pkg::*;

  localparam int NUM_COPIES = 3;
  localparam realtime CORE_PERIOD = 3.125ns;
  localparam realtime PORT_PERIOD[NUM_COPIES] = '{6.4ns * 1.0002, 6.4ns * 0.9998, 6.4ns};

  logic                       core_clk;
  logic                       core_rst_n;
  logic      [NUM_COPIES-1:0] port_clk;
  logic      [NUM_COPIES-1:0] port_rst_n;
  ptp_time_t                  core_time;
  logic                       core_step;
  longint                     value_ps;
  ptp_time_t                  local_time;
  longint                     local_ps;
  realtime                    edge_ps;
  tod_t      [NUM_COPIES-1:0] port_time;
  ctime_t    [NUM_COPIES-1:0] port_ctime;
  ctime_t    [NUM_COPIES-1:0] port_local_ctime;
  int                         errors           [NUM_COPIES];
  int                         samples          [NUM_COPIES];
  longint                     worst_early_ps   [NUM_COPIES];
  longint                     worst_late_ps    [NUM_COPIES];
  int                         ctime_errors;
  int                         local_errors     [NUM_COPIES];
  int                         local_samples    [NUM_COPIES];
  longint                     local_early_ps   [NUM_COPIES];
  longint                     local_late_ps    [NUM_COPIES];

  tb_time_ref time_ref (
      .core_clk  (core_clk),
      .core_rst_n(core_rst_n),
      .core_time (core_time),
      .core_step (core_step),
      .value_ps  (value_ps),
      .local_time(local_time),
      .local_ps  (local_ps),
      .edge_ps   (edge_ps)
  );

  initial begin
    core_clk = 1'b0;
    forever #(CORE_PERIOD / 2) core_clk = ~core_clk;
  end

  for (genvar c = 0; c < NUM_COPIES; c++) begin : g_copy
    initial begin
      port_clk[c] = 1'b0;
      #(0.37ns * (c + 1));
      forever #(PORT_PERIOD[c] / 2) port_clk[c] = ~port_clk[c];
    end

    ptl_time_copy dut (
        .core_clk        (core_clk),
        .core_rst_n      (core_rst_n),
        .core_time       (core_time),
        .core_step       (core_step),
        .core_local_time (local_time),
        .port_clk        (port_clk[c]),
        .port_rst_n      (port_rst_n[c]),
        .port_time       (port_time[c]),
        .port_ctime      (port_ctime[c]),
        .port_local_ctime(port_local_ctime[c])
    );

    tb_ctime_check local_check (
        .port_clk      (port_clk[c]),
        .port_rst_n    (port_rst_n[c]),
        .core_rst_n    (core_rst_n),
        .port_ctime    (port_local_ctime[c]),
        .value_ps      (local_ps),
        .edge_ps       (edge_ps),
        .errors        (local_errors[c]),
        .samples       (local_samples[c]),
        .worst_early_ps(local_early_ps[c]),
        .worst_late_ps (local_late_ps[c])
    );

    tb_time_check check (
        .port_clk      (port_clk[c]),
        .port_rst_n    (port_rst_n[c]),
        .core_rst_n    (core_rst_n),
        .core_step     (core_step),
        .port_time     (port_time[c]),
        .value_ps      (value_ps),
        .edge_ps       (edge_ps),
        .errors        (errors[c]),
        .samples       (samples[c]),
        .worst_early_ps(worst_early_ps[c]),
        .worst_late_ps (worst_late_ps[c])
    );

    // Compact time is the low seconds and the nanoseconds of the same copy
    always @(posedge port_clk[c]) begin
      if (port_ctime[c] !== {port_time[c].sec[1:0], port_time[c].ns}) begin
        ctime_errors++;
        $error("copy %0d: ctime %h disagrees with %h", c, port_ctime[c], port_time[c]);
      end
    end
  end

  task automatic run_for(input realtime span);
    #(span);
  endtask

  initial begin
    int total_errors;
    ctime_errors = 0;
    core_rst_n   = 1'b0;
    port_rst_n   = '0;
    #20ns;
    @(posedge core_clk) core_rst_n <= 1'b1;
    port_rst_n = '1;
    run_for(60us);

    // Forward and backward steps, the second across a seconds boundary
    @(posedge core_clk) time_ref.request_step(64'd1_500_000);
    run_for(20us);
    @(posedge core_clk) time_ref.request_step(-64'sd700_000_000_123);
    run_for(20us);

    // Port reset alone, then core reset alone, each in mid-run
    #3.3ns port_rst_n[0] = 1'b0;
    run_for(200ns);
    @(posedge port_clk[0]) port_rst_n[0] <= 1'b1;
    run_for(20us);
    #1.1ns core_rst_n = 1'b0;
    run_for(200ns);
    @(posedge core_clk) core_rst_n <= 1'b1;
    run_for(30us);

    total_errors = ctime_errors;
    for (int c = 0; c < NUM_COPIES; c++) begin
      $display("copy %0d: port period %.5f ns, %0d samples, error %0d to %0d ps", c,
               PORT_PERIOD[c], samples[c], worst_early_ps[c], worst_late_ps[c]);
      $display("copy %0d: local time %0d samples, error %0d to %0d ps", c, local_samples[c],
               local_early_ps[c], local_late_ps[c]);
      total_errors += errors[c] + local_errors[c];
      if (samples[c] < 15000 || local_samples[c] < 15000) begin
        total_errors++;
        $error("copy %0d: only %0d and %0d samples", c, samples[c], local_samples[c]);
      end
    end
    if (total_errors == 0) begin
      $display("PASS tb_ptl_time_copy");
    end
    $finish;
  end

endmodule
