// Projection of every egress context: the backlog of wire time dispatched to
// the context and not yet sent, which drains by one core period a cycle. Each
// dispatch lands in it four cycles after its dequeue, from the frame's start,
// which is the projection or the window's opening for a frame that waits for
// its gate. Start reports of the ports shift it, and a put-back clears it.
module ptl_sched_backlog
  import ptl_pkg::*;
  import ptl_gate_pkg::*;
#(
    parameter int unsigned CORE_PERIOD_UNITS = 250,
    parameter int unsigned BACKLOG_W         = 24,
    parameter int unsigned HOLD_W            = 4
) (
    input logic clk,
    input logic rst_n,

    // Dequeue, which holds its context
    input logic serve_fire,
    input ctx_t serve_ctx,

    // Stage 3 of the dispatch
    input logic                 dispatch_valid_s3,
    input logic                 late_s3,
    input ctx_t                 ctx_s3,
    input logic                 gated_s3,
    input logic [BACKLOG_W-1:0] backlog_s3,
    input logic [BACKLOG_W-1:0] wire_units,
    input logic [  BACKLOG_W:0] open_units,

    // Put-back of a preemptable link context
    input logic [NUM_LINKS-1:0] restored,

    // Start report shifts
    input  logic   [NUM_CTX-1:0] shift_valid,
    input  ltime_t [NUM_CTX-1:0] shift_ns,
    output logic   [NUM_CTX-1:0] shift_taken,

    output logic [NUM_CTX-1:0][BACKLOG_W-1:0] ctx_backlog,
    output logic [NUM_CTX-1:0][   HOLD_W-1:0] ctx_hold,
    // Projected start in ns, rounded up
    output rel_t [NUM_CTX-1:0]                ctx_start
);

  // A context is skipped for this many cycles after a dispatch, until its
  // backlog includes the frame and the gate check and pick stage have seen it.
  localparam logic [HOLD_W-1:0] HOLD_CYCLES = HOLD_W'(10);
  // A dispatch's charge lands in the backlog by the time its hold is down to
  // this
  localparam logic [HOLD_W-1:0] SHIFT_HOLD = HOLD_W'(5);
  localparam logic [BACKLOG_W-1:0] PERIOD_UNITS = BACKLOG_W'(CORE_PERIOD_UNITS);
  // The charge lands four cycles after the dequeue, so the frame's start
  // is taken from the backlog at the dequeue less four periods.
  localparam logic [BACKLOG_W:0] CHARGE_DRAIN = (BACKLOG_W + 1)'(4 * CORE_PERIOD_UNITS);

  typedef logic [BACKLOG_W-1:0] backlog_t;

  // Projected start in ns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_start <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        automatic logic [BACKLOG_W+7:0] scaled = (BACKLOG_W + 8)'(ctx_backlog[c]) * 205;
        if ((scaled >> 14) >= (BACKLOG_W + 8)'(REL_MAX)) begin
          ctx_start[c] <= REL_MAX;
        end else begin
          ctx_start[c] <= rel_t'(scaled >> 14) + 1'b1;
        end
      end
    end
  end

  // Stage 4: backlog charge
  logic                   charge_valid_s4;
  ctx_t                   charge_ctx_s4;
  backlog_t               charge_units_s4;
  logic     [BACKLOG_W:0] charge_base_s4;
  logic     [BACKLOG_W:0] charge_sum;
  backlog_t               charged_backlog;
  logic     [BACKLOG_W:0] charge_open_s4;
  logic                   charge_gated_s4;
  logic     [BACKLOG_W:0] charge_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_valid_s4 <= 1'b0;
    end else begin
      charge_valid_s4 <= dispatch_valid_s3 && !late_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch_valid_s3) begin
      charge_ctx_s4   <= ctx_s3;
      charge_units_s4 <= wire_units;
      charge_base_s4  <= {1'b0, backlog_s3} - CHARGE_DRAIN;
      charge_open_s4  <= open_units - CHARGE_DRAIN;
      charge_gated_s4 <= gated_s3;
    end
  end

  // A gated frame that waits for its gate starts at the opening
  always_comb begin
    charge_start = charge_base_s4;
    if (charge_gated_s4 && ($signed(charge_open_s4) > $signed(charge_base_s4))) begin
      charge_start = charge_open_s4;
    end
  end

  // A negative sum means the frame ends before the charge lands
  assign charge_sum      = charge_start + {1'b0, charge_units_s4};
  assign charged_backlog = charge_sum[BACKLOG_W] ? '0 : charge_sum[BACKLOG_W-1:0];

  // Port reports shift the projection once the last dispatch's charge has
  // landed, so the charge cannot overwrite them
  always_comb begin
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      shift_taken[c] = shift_valid[c] && (ctx_hold[c] <= SHIFT_HOLD)
                       && !(charge_valid_s4 && (charge_ctx_s4 == ctx_t'(c)));
    end
  end

  function automatic backlog_t shifted(input backlog_t backlog, input ltime_t shift);
    logic signed [BACKLOG_W+9:0] sum;
    sum = $signed({10'b0, backlog}) + $signed(shift) * 80 - $signed({10'b0, PERIOD_UNITS});
    if (sum < 0) return '0;
    if (sum > $signed({10'b0, {BACKLOG_W{1'b1}}})) return '1;
    return backlog_t'(sum);
  endfunction

  // Backlog drains by one core period a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_backlog <= '0;
      ctx_hold    <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        if (charge_valid_s4 && (charge_ctx_s4 == ctx_t'(c))) begin
          ctx_backlog[c] <= charged_backlog;
        end else if ((c < UPLINK_CTX_BASE) && ((c % 2) == 1) && restored[c/2]) begin
          ctx_backlog[c] <= '0;
        end else if (shift_taken[c]) begin
          ctx_backlog[c] <= shifted(ctx_backlog[c], shift_ns[c]);
        end else begin
          ctx_backlog[c] <= (ctx_backlog[c] > PERIOD_UNITS) ? (ctx_backlog[c] - PERIOD_UNITS) : '0;
        end
        if (serve_fire && (serve_ctx == ctx_t'(c))) begin
          ctx_hold[c] <= HOLD_CYCLES;
        end else if (ctx_hold[c] != '0) begin
          ctx_hold[c] <= ctx_hold[c] - 1'b1;
        end
      end
    end
  end

endmodule
