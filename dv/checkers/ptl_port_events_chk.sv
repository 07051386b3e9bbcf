// Checker for ptl_port_events
module ptl_port_events_chk
  import ptl_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_PORTS-1:0] pending_valid,
    input logic [NUM_PORTS-1:0] pending_count,
    input logic [NUM_PORTS-1:0] pending_grant,
    input logic                 events_stats_count_valid,
    input logic [         15:0] events_stats_count_index,
    input logic [         15:0] events_stats_count_amount,
    input logic                 stats_events_count_ready
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst_n !== 1'b1);

  // Output handshake
  count_held :
  assert property (events_stats_count_valid && !stats_events_count_ready |=>
                   events_stats_count_valid && $stable(
      events_stats_count_index
  ) && $stable(
      events_stats_count_amount
  ))
  else $error("ptl_port_events_chk: count dropped or changed before it was taken");

  // Errors and stamps never wait behind a held count. A count of the cycles
  // each one waits is far cheaper to simulate than a ranged delay.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    int unsigned waited;

    always_ff @(posedge clk) begin
      if (rst_n !== 1'b1 || !pending_valid[p] || pending_count[p] || pending_grant[p]) begin
        waited <= 0;
      end else begin
        waited <= waited + 1;
      end
    end

    other_event_served :
    assert property (waited < NUM_PORTS)
    else $error("ptl_port_events_chk: port %0d error or stamp waited more than a round", p);
  end

endmodule

// A netlist keeps only the ports of the unit
`ifndef PTL_GATE_LEVEL
bind ptl_port_events ptl_port_events_chk port_events_chk (.*);
`endif
