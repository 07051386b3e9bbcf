// Bounded error and no backward run of one compact local time copy
module tb_ctime_check
  import ptl_pkg::*;
#(
    parameter int unsigned PORT_PERIOD_PS = 6400,
    parameter int unsigned SETTLE_CYCLES  = 24
) (
    input     logic    port_clk,
    input     logic    port_rst_n,
    input     logic    core_rst_n,
    input     ctime_t  port_ctime,
    input var longint  value_ps,
    input var realtime edge_ps,
    output    int      errors,
    output    int      samples,
    output    longint  worst_early_ps,
    output    longint  worst_late_ps
);

  timeunit 1ns; timeprecision 1ps;

  localparam longint PS_PER_SEC = 64'd1_000_000_000_000;
  localparam longint WRAP_PS = 4 * PS_PER_SEC;
  localparam longint BOUND_PS = (3 * longint'(PORT_PERIOD_PS)) / 4;

  int     settle;
  longint previous_ps;
  bit     have_previous;

  // a - b modulo four seconds, as the nearest signed value
  function automatic longint wrap_diff(input longint a, input longint b);
    longint diff;
    diff = (a - b) % WRAP_PS;
    if (diff < 0) diff += WRAP_PS;
    if (diff >= WRAP_PS / 2) diff -= WRAP_PS;
    return diff;
  endfunction

  initial begin
    errors         = 0;
    samples        = 0;
    worst_early_ps = 0;
    worst_late_ps  = 0;
    settle         = SETTLE_CYCLES;
    have_previous  = 1'b0;
  end

  always @(negedge port_rst_n or negedge core_rst_n) begin
    settle = SETTLE_CYCLES;
    have_previous = 1'b0;
  end

  // A PTP step must leave this copy alone, so only resets start a new settle
  always @(posedge port_clk) begin
    realtime edge_now;
    longint  copy_ps;
    longint  true_ps;
    longint  error_ps;
    edge_now = $realtime * 1000.0;
    #1ps;
    copy_ps  = longint'(port_ctime[31:30]) * PS_PER_SEC + longint'(port_ctime[29:0]) * 1000;
    true_ps  = value_ps + longint'(edge_now - edge_ps);
    error_ps = wrap_diff(copy_ps, true_ps);
    if (!port_rst_n || !core_rst_n) begin
      settle = SETTLE_CYCLES;
      have_previous = 1'b0;
    end else if (settle > 0) begin
      settle--;
    end else begin
      samples++;
      if (error_ps < worst_early_ps) worst_early_ps = error_ps;
      if (error_ps > worst_late_ps) worst_late_ps = error_ps;
      if (error_ps > BOUND_PS || error_ps < -BOUND_PS) begin
        errors++;
        if (errors < 10) $error("local time copy off by %0d ps", error_ps);
      end
      if (have_previous && wrap_diff(copy_ps, previous_ps) < 0) begin
        errors++;
        if (errors < 10) begin
          $error("local time copy ran backward by %0d ps", -wrap_diff(copy_ps, previous_ps));
        end
      end
      previous_ps   = copy_ps;
      have_previous = 1'b1;
    end
  end

endmodule
