// Statistics counts of one link on their way to the core. Every kind of count
// has its own lane, which adds up whatever arrives while its last event still
// waits, so counts that come in the same or in consecutive clocks are never
// lost. The lowest waiting lane goes out first, as one EVT_STAT event.
module ptl_link_stats
  import ptl_pkg::*;
#(
    parameter int unsigned                      NUM_LANES = 2,
    parameter int unsigned                      COUNT_W   = 16,
    parameter logic        [NUM_LANES-1:0][7:0] LANE_CODE = '0
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_LANES-1:0][COUNT_W-1:0] lane_add,

    output logic      stat_valid,
    output port_evt_t stat_evt,
    input  logic      stat_take
);

  localparam int unsigned LANE_W = $clog2(NUM_LANES);

  logic [NUM_LANES-1:0][COUNT_W-1:0] lane_count;
  logic [NUM_LANES-1:0]              lane_waiting;
  logic [   LANE_W-1:0]              lane_out;

  // Lowest waiting lane
  always_comb begin
    lane_out = '0;
    for (int i = int'(NUM_LANES) - 1; i >= 0; i--) begin
      lane_waiting[i] = lane_count[i] != '0;
      if (lane_waiting[i]) lane_out = LANE_W'(i);
    end
  end

  // Lane count and codes padded to a power of two, so that the read by lane
  // number stays inside its array. The lane number never reaches the padding.
  localparam int unsigned LANE_SLOTS = 1 << LANE_W;

  logic [LANE_SLOTS-1:0][COUNT_W-1:0] count_padded;
  logic [LANE_SLOTS-1:0][        7:0] code_padded;

  assign count_padded = (LANE_SLOTS * COUNT_W)'(lane_count);
  assign code_padded  = (LANE_SLOTS * 8)'(LANE_CODE);

  always_comb begin
    stat_valid     = lane_waiting != '0;
    stat_evt       = '0;
    stat_evt.kind  = EVT_STAT;
    stat_evt.code  = code_padded[lane_out];
    stat_evt.value = 32'(count_padded[lane_out]);
  end

  // A lane taken out starts again from what arrives in the same clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_count <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_LANES; i++) begin
        if (stat_take && (lane_out == LANE_W'(i))) begin
          lane_count[i] <= lane_add[i];
        end else begin
          lane_count[i] <= lane_count[i] + lane_add[i];
        end
      end
    end
  end

endmodule
