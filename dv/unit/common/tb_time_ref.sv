// Core PTP and local time for the time copy tests, advancing 3.125 ns per
// core cycle. Steps move PTP time only.
module tb_time_ref
  import ptl_pkg::*;
(
    input      logic      core_clk,
    input      logic      core_rst_n,
    output     ptp_time_t core_time,
    output     logic      core_step,
    output var longint    value_ps,
    output     ptp_time_t local_time,
    output var longint    local_ps,
    output var realtime   edge_ps
);

  timeunit 1ns; timeprecision 1ps;

  localparam longint PS_PER_SEC = 64'd1_000_000_000_000;
  localparam longint INCREMENT_PS = 3125;

  longint start_ps;
  longint local_start_ps;
  longint pending_step_ps;
  bit     step_request;

  function automatic ptp_time_t to_time(input longint picoseconds);
    ptp_time_t result;
    result.sec  = SEC_W'(picoseconds / PS_PER_SEC);
    result.ns   = NS_W'((picoseconds % PS_PER_SEC) / 1000);
    result.frac = FRAC_W'(((picoseconds % 1000) << 32) / 1000);
    return result;
  endfunction

  task automatic request_step(input longint step_ps);
    pending_step_ps = step_ps;
    step_request    = 1'b1;
  endtask

  initial begin
    start_ps       = 5 * PS_PER_SEC + 999_999_000_000;
    // Local time passes the four-second wrap of the compact stamp early on
    local_start_ps = 3 * PS_PER_SEC + 999_990_000_000;
    step_request   = 1'b0;
    core_step      = 1'b0;
  end

  // The register value set at an edge is the time of that edge
  always @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      value_ps <= start_ps;
      core_time <= to_time(start_ps);
      core_step <= 1'b0;
      local_ps <= local_start_ps;
      local_time <= to_time(local_start_ps);
      edge_ps <= $realtime * 1000.0;
    end else begin
      local_ps   <= local_ps + INCREMENT_PS;
      local_time <= to_time(local_ps + INCREMENT_PS);
      if (step_request) begin
        value_ps  <= value_ps + INCREMENT_PS + pending_step_ps;
        core_time <= to_time(value_ps + INCREMENT_PS + pending_step_ps);
        core_step <= 1'b1;
        step_request = 1'b0;
      end else begin
        value_ps  <= value_ps + INCREMENT_PS;
        core_time <= to_time(value_ps + INCREMENT_PS);
        core_step <= 1'b0;
      end
      edge_ps <= $realtime * 1000.0;
    end
  end

endmodule
