// List start finder. Given a reference PTP time, a list base and a cycle time
// it finds the first cycle start at or after the reference (ceil) or the last
// one at or before it (floor), and maps both times onto local time. The work
// is bit-serial, a shift-add multiply by 10^9 for each time difference and a
// restoring division for the phase, and takes about 140 cycles.
module ptl_gate_phase
  import ptl_pkg::*;
  import ptl_gate_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              start,
    input logic              ceil_mode,
    input logic   [    31:0] now_sec,
    input logic   [NS_W-1:0] now_ns,
    input ltime_t            now_lin,
    input ltime_t            request_lin,
    input logic   [    31:0] ref_sec,
    input logic   [NS_W-1:0] ref_ns,
    input logic   [    31:0] base_sec,
    input logic   [NS_W-1:0] base_ns,
    input logic   [NS_W-1:0] cycle_ns,

    output logic   busy,
    output logic   done,
    output ltime_t ref_lin,
    output ltime_t start_lin,
    output logic   ref_near,
    output logic   far
);

  localparam int unsigned ACC_W = 64;
  localparam int unsigned SEC_DIFF_W = 33;
  localparam int unsigned STEP_W = 6;
  localparam logic signed [ACC_W-1:0] GIGA = ACC_W'(NS_PER_SEC);
  // Times further apart than this do not fit the modular local time
  localparam logic signed [ACC_W-1:0] FAR_NS = ACC_W'(1) << 30;
  localparam logic signed [ACC_W-1:0] NEAR_NS = ACC_W'(10_000);

  typedef enum logic [2:0] {
    PHASE_IDLE,
    PHASE_REF,
    PHASE_BASE,
    PHASE_DIVIDE,
    PHASE_FINISH
  } phase_state_e;

  phase_state_e                  state;
  logic         [    STEP_W-1:0] step;
  logic signed  [     ACC_W-1:0] acc;
  logic signed  [     ACC_W-1:0] ref_ahead;
  logic signed  [     ACC_W-1:0] base_behind;
  logic         [SEC_DIFF_W-1:0] sec_diff;
  logic signed  [        NS_W:0] ns_diff;
  logic         [        NS_W:0] remainder;
  logic         [      NS_W-1:0] divisor;
  logic                          mode_ceil;
  logic         [          31:0] hold_ref_sec;
  logic         [      NS_W-1:0] hold_ref_ns;
  logic         [          31:0] hold_base_sec;
  logic         [      NS_W-1:0] hold_base_ns;
  ltime_t                        hold_lin;
  logic signed  [     ACC_W-1:0] near_limit;
  ltime_t                        request_delay;

  // Multiply step: the top seconds bit has negative weight
  logic signed  [     ACC_W-1:0] acc_shifted;
  logic signed  [     ACC_W-1:0] acc_next;

  // The near check counts from the request, not from the start of the job
  assign request_delay = now_lin - request_lin;

  assign acc_shifted   = acc <<< 1;

  // The step counter runs to 62 for the division, past the 33 bits of
  // sec_diff, so the multiply reads a copy padded with zeros to 64 bits
  logic [2**STEP_W-1:0] sec_diff_padded;

  assign sec_diff_padded = (2**STEP_W)'(sec_diff);

  always_comb begin
    acc_next = acc_shifted;
    if (sec_diff_padded[step]) begin
      if (step == STEP_W'(SEC_DIFF_W - 1)) begin
        acc_next = acc_shifted - GIGA;
      end else begin
        acc_next = acc_shifted + GIGA;
      end
    end
  end

  // Division step
  logic [NS_W+1:0] trial;
  logic [  NS_W:0] remainder_next;

  always_comb begin
    trial = {remainder, base_behind[step]} - {2'b00, divisor};
    if (trial[NS_W+1]) begin
      remainder_next = {remainder[NS_W-1:0], base_behind[step]};
    end else begin
      remainder_next = trial[NS_W:0];
    end
  end

  assign busy = (state != PHASE_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= PHASE_IDLE;
      step      <= '0;
      done      <= 1'b0;
      ref_near  <= 1'b0;
      far       <= 1'b0;
      ref_lin   <= '0;
      start_lin <= '0;
    end else begin
      done <= 1'b0;
      case (state)
        PHASE_IDLE: begin
          if (start) begin
            state <= PHASE_REF;
            step  <= STEP_W'(SEC_DIFF_W - 1);
          end
        end

        // Reference minus now
        PHASE_REF: begin
          step <= step - 1'b1;
          if (step == '0) begin
            state <= PHASE_BASE;
            step  <= STEP_W'(SEC_DIFF_W - 1);
          end
        end

        // Reference minus base
        PHASE_BASE: begin
          step <= step - 1'b1;
          if (step == '0) begin
            state <= PHASE_DIVIDE;
            step  <= STEP_W'(ACC_W - 2);
          end
        end

        PHASE_DIVIDE: begin
          step <= step - 1'b1;
          if (step == '0 || base_behind < 0) begin
            state <= PHASE_FINISH;
          end
        end

        PHASE_FINISH: begin
          state    <= PHASE_IDLE;
          done     <= 1'b1;
          ref_near <= ref_ahead < near_limit;
          far      <= (ref_ahead >= FAR_NS) || (-base_behind >= FAR_NS);
          ref_lin  <= hold_lin + ltime_t'(ref_ahead);
          if (base_behind < 0) begin
            start_lin <= hold_lin + ltime_t'(ref_ahead) - ltime_t'(base_behind);
          end else if (!mode_ceil) begin
            start_lin <= hold_lin + ltime_t'(ref_ahead) - ltime_t'(remainder);
          end else if (remainder == '0) begin
            start_lin <= hold_lin + ltime_t'(ref_ahead);
          end else begin
            start_lin <= hold_lin + ltime_t'(ref_ahead) + ltime_t'(divisor) - ltime_t'(remainder);
          end
        end

        default: state <= PHASE_IDLE;
      endcase
    end
  end

  // Datapath
  always_ff @(posedge clk) begin
    case (state)
      PHASE_IDLE: begin
        if (start) begin
          mode_ceil     <= ceil_mode;
          hold_ref_sec  <= ref_sec;
          hold_ref_ns   <= ref_ns;
          hold_base_sec <= base_sec;
          hold_base_ns  <= base_ns;
          hold_lin      <= now_lin;
          near_limit    <= NEAR_NS - $signed(ACC_W'(request_delay));
          divisor       <= (cycle_ns == '0) ? NS_W'(1) : cycle_ns;
          sec_diff      <= {1'b0, ref_sec} - {1'b0, now_sec};
          ns_diff       <= $signed({1'b0, ref_ns}) - $signed({1'b0, now_ns});
          acc           <= '0;
        end
      end

      PHASE_REF: begin
        acc <= acc_next;
        if (step == '0) begin
          ref_ahead <= acc_next + ACC_W'(ns_diff);
          sec_diff  <= {1'b0, hold_ref_sec} - {1'b0, hold_base_sec};
          ns_diff   <= $signed({1'b0, hold_ref_ns}) - $signed({1'b0, hold_base_ns});
          acc       <= '0;
        end
      end

      PHASE_BASE: begin
        acc <= acc_next;
        if (step == '0) begin
          base_behind <= acc_next + ACC_W'(ns_diff);
          remainder   <= '0;
        end
      end

      PHASE_DIVIDE: begin
        remainder <= remainder_next;
      end

      default: begin
      end
    endcase
  end

endmodule
