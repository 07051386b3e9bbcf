// Assertions for ptl_link_stats: a lane never wraps, so no count is lost
module ptl_link_stats_chk #(
    parameter int unsigned NUM_LANES = 2,
    parameter int unsigned COUNT_W   = 16
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [NUM_LANES-1:0][COUNT_W-1:0] lane_count,
    input logic [NUM_LANES-1:0][COUNT_W-1:0] lane_add
);

  for (genvar i = 0; i < NUM_LANES; i++) begin : g_lane
    a_lane_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
      (COUNT_W + 1)'(lane_count[i]) + (COUNT_W + 1)'(lane_add[i]) < (COUNT_W + 1)'(1 << COUNT_W));
  end

endmodule

bind ptl_link_stats ptl_link_stats_chk #(
    .NUM_LANES(NUM_LANES),
    .COUNT_W  (COUNT_W)
) u_ptl_link_stats_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .lane_count(lane_count),
    .lane_add  (lane_add)
);
