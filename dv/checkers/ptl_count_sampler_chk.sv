// Checker for ptl_count_sampler
module ptl_count_sampler_chk #(
    parameter int unsigned NUM_PULSE = 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [NUM_PULSE-1:0][15:0] pulse_count,
    input logic                       sampler_stats_count_valid,
    input logic [         15:0]       sampler_stats_count_index,
    input logic [         15:0]       sampler_stats_count_amount,
    input logic                       stats_sampler_count_ready
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst_n !== 1'b1);

  // Output handshake
  count_held :
  assert property (sampler_stats_count_valid && !stats_sampler_count_ready |=>
                   sampler_stats_count_valid && $stable(
      sampler_stats_count_index
  ) && $stable(
      sampler_stats_count_amount
  ))
  else $error("ptl_count_sampler_chk: count dropped or changed before it was taken");

  count_not_empty :
  assert property (sampler_stats_count_valid |-> sampler_stats_count_amount != '0)
  else $error("ptl_count_sampler_chk: count of zero to counter %0d", sampler_stats_count_index);

  // A pulse count one short of wrapping means the output waited too long
  for (genvar s = 0; s < NUM_PULSE; s++) begin : g_pulse
    pulse_room :
    assert property (pulse_count[s] != '1)
    else $error("ptl_count_sampler_chk: pulse count %0d at its limit", s);
  end

endmodule

// A netlist keeps only the ports of the unit
`ifndef PTL_GATE_LEVEL
bind ptl_count_sampler ptl_count_sampler_chk #(.NUM_PULSE(NUM_PULSE)) count_sampler_chk (.*);
`endif
