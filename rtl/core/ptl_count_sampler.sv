// Turns slow event sources into statistics updates. Pulse inputs are
// accumulated and running counters are sampled, and one source a cycle,
// taken in turn, sends what it gained since its last update. While the
// statistics unit holds the update back, the turn stays where it is and
// every source keeps counting.
module ptl_count_sampler
  import ptl_pkg::*;
#(
    parameter int unsigned NUM_PULSE = 1,
    parameter int unsigned NUM_RUNNING = 1,
    parameter logic [NUM_PULSE-1:0][15:0] PULSE_INDEX = '0,
    parameter logic [NUM_RUNNING-1:0][15:0] RUNNING_INDEX = '0
) (
    input logic clk,
    input logic rst_n,

    input logic [  NUM_PULSE-1:0]       pulse,
    input logic [NUM_RUNNING-1:0][31:0] running,

    output logic        sampler_stats_count_valid,
    output logic [15:0] sampler_stats_count_index,
    output logic [15:0] sampler_stats_count_amount,
    input  logic        stats_sampler_count_ready
);

  localparam int unsigned NUM_SOURCES = NUM_PULSE + NUM_RUNNING;
  localparam int unsigned TURN_W = (NUM_SOURCES > 1) ? $clog2(NUM_SOURCES) : 1;

  logic [NUM_PULSE-1:0][15:0] pulse_count;
  logic [NUM_RUNNING-1:0][31:0] running_sent;
  logic [NUM_RUNNING-1:0][31:0] running_gain;
  logic [TURN_W-1:0] turn;
  logic [15:0] turn_amount;
  logic [15:0] turn_index;
  logic output_free;

  assign output_free = !sampler_stats_count_valid || stats_sampler_count_ready;

  always_comb begin
    for (int unsigned s = 0; s < NUM_RUNNING; s++) begin
      running_gain[s] = running[s] - running_sent[s];
    end
  end

  // Amount of the source whose turn it is. A running gain that does not fit
  // 16 bits goes out in parts, and the rest waits for the next turn.
  always_comb begin
    turn_amount = '0;
    turn_index  = '0;
    for (int unsigned s = 0; s < NUM_PULSE; s++) begin
      if (32'(turn) == s) begin
        turn_amount = pulse_count[s];
        turn_index  = PULSE_INDEX[s];
      end
    end
    for (int unsigned s = 0; s < NUM_RUNNING; s++) begin
      if (32'(turn) == NUM_PULSE + s) begin
        turn_amount = (running_gain[s][31:16] != '0) ? '1 : running_gain[s][15:0];
        turn_index  = RUNNING_INDEX[s];
      end
    end
  end

  // A pulse count gains at most one a cycle, so it wraps only after 65,535
  // cycles without a take. The statistics unit serves its waiting sources in
  // turn, well within that.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn                      <= '0;
      pulse_count               <= '0;
      running_sent              <= '0;
      sampler_stats_count_valid <= 1'b0;
    end else begin
      if (output_free) turn <= (32'(turn) == NUM_SOURCES - 1) ? '0 : turn + 1'b1;

      for (int unsigned s = 0; s < NUM_PULSE; s++) begin
        if (output_free && (32'(turn) == s)) begin
          pulse_count[s] <= 16'(pulse[s]);
        end else if (pulse[s]) begin
          pulse_count[s] <= pulse_count[s] + 1'b1;
        end
      end

      for (int unsigned s = 0; s < NUM_RUNNING; s++) begin
        if (output_free && (32'(turn) == NUM_PULSE + s)) begin
          running_sent[s] <= running_sent[s] + 32'(turn_amount);
        end
      end

      if (output_free) sampler_stats_count_valid <= (turn_amount != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (output_free) begin
      sampler_stats_count_index  <= turn_index;
      sampler_stats_count_amount <= turn_amount;
    end
  end

endmodule
