// Assertions for ptl_stats: no count is lost and every handshake holds
module ptl_stats_chk
  import ptl_pkg::*;
#(
    parameter int unsigned NUM_DROP_SRC = 4,
    parameter int unsigned NUM_COUNT_SRC = 7,
    parameter logic [NUM_COUNT_SRC-1:0] COUNT_WAITS = 7'b111_1100,
    parameter int unsigned ACC_W = 14,
    parameter int unsigned FLUSH_ADDR_W = 9
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic      [ NUM_DROP_SRC-1:0]       drop_valid,
    input drop_evt_t [ NUM_DROP_SRC-1:0]       drop_evt,
    input logic      [NUM_COUNT_SRC-1:0]       count_valid,
    input logic      [NUM_COUNT_SRC-1:0][15:0] count_index,
    input logic      [NUM_COUNT_SRC-1:0][15:0] count_amount,
    input logic      [NUM_COUNT_SRC-1:0]       count_ready,
    input logic                                stats_overflow,
    input logic                                drops_overflow,
    input logic                                flush_valid,
    input logic      [ FLUSH_ADDR_W-1:0]       flush_addr,
    input logic      [        ACC_W-1:0]       flush_amount,
    input logic                                flush_ready
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst_n !== 1'b1);

  property held_until_taken(valid, ready, data);
    valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  // Losses
  no_loss :
  assert property (!stats_overflow)
  else $error("ptl_stats_chk: statistics event lost");

  no_wrap :
  assert property (!drops_overflow)
  else $error("ptl_stats_chk: drop accumulator passed its maximum");

  // Drop events outside the accumulators would not be counted
  for (genvar d = 0; d < NUM_DROP_SRC; d++) begin : g_drop
    drop_counted :
    assert property (drop_valid[d] |-> 32'(drop_evt[d].port) < NUM_PORTS &&
        drop_evt[d].reason != DROP_NONE && 32'(drop_evt[d].reason) < NUM_DROP_REASONS)
    else $error("ptl_stats_chk: drop source %0d names no counter", d);
  end

  // Count sources
  for (genvar c = 0; c < NUM_COUNT_SRC; c++) begin : g_source
    if (COUNT_WAITS[c]) begin : g_waits
      held :
      assert property (held_until_taken(
          count_valid[c], count_ready[c], {count_index[c], count_amount[c]}
      ))
      else $error("ptl_stats_chk: source %0d dropped or changed an event not yet taken", c);
    end else begin : g_takes
      always_ready :
      assert property (count_ready[c])
      else $error("ptl_stats_chk: source %0d cannot wait but was refused", c);
    end
  end

  // Flush to the drop bank
  flush_held :
  assert property (held_until_taken(flush_valid, flush_ready, {flush_addr, flush_amount}))
  else $error("ptl_stats_chk: flush changed before it was taken");

  flush_not_empty :
  assert property (flush_valid |-> flush_amount != '0)
  else $error("ptl_stats_chk: flush of a zero amount");

endmodule

// A netlist keeps none of the nets below by name
`ifndef PTL_GATE_LEVEL
bind ptl_stats ptl_stats_chk #(
    .NUM_DROP_SRC (NUM_DROP_SRC),
    .NUM_COUNT_SRC(NUM_COUNT_SRC),
    .COUNT_WAITS  (COUNT_WAITS),
    .ACC_W        (ACC_W),
    .FLUSH_ADDR_W (HALF_ADDR_W)
) stats_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .drop_valid    (drop_valid),
    .drop_evt      (drop_evt),
    .count_valid   (count_valid),
    .count_index   (count_index),
    .count_amount  (count_amount),
    .count_ready   (count_ready),
    .stats_overflow(stats_overflow),
    .drops_overflow(drops_overflow),
    .flush_valid   (flush_valid),
    .flush_addr    (flush_addr),
    .flush_amount  (flush_amount),
    .flush_ready   (flush_ready)
);
`endif
