// Checker for ptl_frer_count
module ptl_frer_count_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        stream_stats_count_valid,
    input logic [15:0] stream_stats_count_index,
    input logic [15:0] stream_stats_count_amount,
    input logic        stats_stream_count_ready
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst_n !== 1'b1);

  // Output handshake
  count_held :
  assert property (stream_stats_count_valid && !stats_stream_count_ready |=>
                   stream_stats_count_valid && $stable(
      stream_stats_count_index
  ) && $stable(
      stream_stats_count_amount
  ))
  else $error("ptl_frer_count_chk: count dropped or changed before it was taken");

  count_not_empty :
  assert property (stream_stats_count_valid |-> stream_stats_count_amount != '0)
  else $error("ptl_frer_count_chk: count of zero to counter %0d", stream_stats_count_index);

endmodule

// A netlist keeps only the ports of the unit
`ifndef PTL_GATE_LEVEL
bind ptl_frer_count ptl_frer_count_chk frer_count_chk (.*);
`endif
