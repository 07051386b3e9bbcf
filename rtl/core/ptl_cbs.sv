// Credit-based shapers, two per network port, run on the scheduler's
// projected timeline. We keep credit as the local time at which it reaches
// zero while the class waits, so a frame is eligible when its projected start
// is at or after that time, and a dispatch moves the time on by the frame's
// wire bits over the idle slope. Idle accrual during the frame and the
// transmission itself together give the send slope of 802.1Qav. A put-back
// copy gets back its charge less the wire bits of its aborted attempt, which
// moves the time back by that amount.
module ptl_cbs
  import ptl_pkg::*;
  import ptl_gate_pkg::*;
#(
    parameter int unsigned SHAPERS_PER_PORT = 2
) (
    input logic clk,
    input logic rst_n,

    input ltime_t now_lin,
    input ltime_t now_delta,

    // Shaper table window
    input  logic                        cmd_valid,
    input  logic                        cmd_write,
    input  logic [15:0]                 cmd_index,
    input  logic [ 3:0][REG_DATA_W-1:0] cmd_data,
    output logic                        cmd_done,
    output logic                        cmd_error,
    output logic [ 3:0][REG_DATA_W-1:0] cmd_rdata,

    // Queue and gate state
    input logic [   NUM_QUEUES-1:0]                  eqm_cbs_nonempty,
    input logic [NUM_NET_PORTS-1:0][NUM_CLASSES-1:0] gate_cbs_open,

    // Dispatch
    input logic        sched_cbs_deq_valid,
    input queue_t      sched_cbs_deq_queue,
    input logic        sched_cbs_charge_valid,
    input cbs_charge_t sched_cbs_charge,

    // Give-back of a put-back copy's charge
    input logic        sched_cbs_refund_valid,
    input queue_t      sched_cbs_refund_queue,
    input logic [15:0] sched_cbs_refund_bits,

    // Earliest start with credit, relative to now, and charges outstanding
    output rel_t [NUM_QUEUES-1:0] cbs_sched_ready,
    output logic [NUM_QUEUES-1:0] cbs_sched_block
);

  localparam int unsigned NUM_SHAPERS = NUM_NET_PORTS * SHAPERS_PER_PORT;
  localparam int unsigned INDEX_W = $clog2(NUM_SHAPERS);
  localparam int unsigned FRAC_BITS = 16;
  localparam int unsigned SCALE_W = 32;
  // Nanoseconds per bit at 1 kb/s, in 16 fraction bits
  localparam logic [FRAC_BITS+19:0] DIVIDEND = (FRAC_BITS + 20)'(64'd1_000_000 << FRAC_BITS);
  localparam int unsigned DIVIDEND_W = FRAC_BITS + 20;
  localparam int unsigned STEP_W = 6;
  // The dividend padded with zeros to every value of the step counter
  localparam logic [2**STEP_W-1:0] DIVIDEND_BITS = (2 ** STEP_W)'(DIVIDEND);
  // Credit limits in ns of idle slope are held to 2^24 ns
  localparam int unsigned LIMIT_W = 24;
  localparam logic [LIMIT_W-1:0] LIMIT_MAX = '1;

  typedef struct packed {
    logic               enable;
    class_t             tclass;
    logic [31:0]        idle_kbps;
    logic signed [31:0] hi_credit;
    logic signed [31:0] lo_credit;
  } shaper_cfg_t;

  typedef enum logic [1:0] {
    DERIVE_IDLE,
    DERIVE_DIVIDE,
    DERIVE_LIMITS,
    DERIVE_STORE
  } derive_state_e;

  shaper_cfg_t [NUM_SHAPERS-1:0]              shaper_cfg;
  logic        [NUM_SHAPERS-1:0][SCALE_W-1:0] ns_per_bit;
  logic        [NUM_SHAPERS-1:0][LIMIT_W-1:0] hi_ns;
  logic        [NUM_SHAPERS-1:0][LIMIT_W-1:0] lo_ns;
  ltime_t      [NUM_SHAPERS-1:0]              zero_at;
  logic        [NUM_SHAPERS-1:0]              charge_pending;

  function automatic queue_t queue_of_shaper(input int unsigned s, input class_t tclass);
    return queue_of(port_t'(s / SHAPERS_PER_PORT), tclass);
  endfunction

  // Window. A write derives ns per bit by a bit-serial division, then the
  // credit limits in ns by a bit-serial multiply.
  derive_state_e                  derive_state;
  logic          [    STEP_W-1:0] derive_step;
  logic          [   INDEX_W-1:0] derive_index;
  logic          [          31:0] derive_idle;
  logic          [          32:0] derive_remainder;
  logic          [DIVIDEND_W-1:0] derive_quotient;
  logic          [          31:0] derive_hi_bits;
  logic          [          31:0] derive_lo_bits;
  logic          [  SCALE_W+31:0] derive_hi_acc;
  logic          [  SCALE_W+31:0] derive_lo_acc;
  logic          [   SCALE_W-1:0] derive_scale;
  logic                           index_ok;
  logic          [   INDEX_W-1:0] index;
  logic          [          33:0] trial;

  assign index_ok = (cmd_index[15:1] < 15'(NUM_NET_PORTS)) && (SHAPERS_PER_PORT == 2);
  assign index = cmd_index[INDEX_W-1:0];
  assign trial = {derive_remainder, DIVIDEND_BITS[derive_step]} - {2'b0, derive_idle};

  // Quotient rounded up, and all ones for an idle slope of zero
  always_comb begin
    derive_scale = SCALE_W'(derive_quotient);
    if ((derive_idle == '0) || (derive_quotient >= DIVIDEND_W'({SCALE_W{1'b1}}))) begin
      derive_scale = '1;
    end else if (derive_remainder != '0) begin
      derive_scale = SCALE_W'(derive_quotient) + 1'b1;
    end
  end

  function automatic logic [LIMIT_W-1:0] limit_of(input logic [SCALE_W+31:0] product);
    if ((product >> FRAC_BITS) >= (SCALE_W + 32)'(LIMIT_MAX)) return LIMIT_MAX;
    return LIMIT_W'(product >> FRAC_BITS);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shaper_cfg   <= '0;
      ns_per_bit   <= '0;
      hi_ns        <= '0;
      lo_ns        <= '0;
      derive_state <= DERIVE_IDLE;
      derive_step  <= '0;
      cmd_done     <= 1'b0;
      cmd_error    <= 1'b0;
    end else begin
      cmd_done  <= 1'b0;
      cmd_error <= 1'b0;
      case (derive_state)
        DERIVE_IDLE: begin
          if (cmd_valid && !cmd_done) begin
            if (!index_ok) begin
              cmd_done  <= 1'b1;
              cmd_error <= 1'b1;
            end else if (cmd_write) begin
              shaper_cfg[index] <= '{
                  enable: 1'b0,
                  tclass: cmd_data[0][3:1],
                  idle_kbps: cmd_data[1],
                  hi_credit: cmd_data[2],
                  lo_credit: cmd_data[3]
              };
              derive_state <= DERIVE_DIVIDE;
              derive_step <= STEP_W'(DIVIDEND_W - 1);
            end else begin
              cmd_done <= 1'b1;
            end
          end
        end
        DERIVE_DIVIDE: begin
          derive_step <= derive_step - 1'b1;
          if (derive_step == '0) begin
            derive_state <= DERIVE_LIMITS;
            derive_step  <= STEP_W'(SCALE_W - 1);
          end
        end
        DERIVE_LIMITS: begin
          derive_step <= derive_step - 1'b1;
          if (derive_step == '0) begin
            derive_state <= DERIVE_STORE;
          end
        end
        DERIVE_STORE: begin
          derive_state                    <= DERIVE_IDLE;
          cmd_done                        <= 1'b1;
          ns_per_bit[derive_index]        <= derive_scale;
          hi_ns[derive_index]             <= limit_of(derive_hi_acc);
          lo_ns[derive_index]             <= limit_of(derive_lo_acc);
          shaper_cfg[derive_index].enable <= cmd_data[0][0];
        end
        default: derive_state <= DERIVE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (derive_state)
      DERIVE_IDLE: begin
        derive_index     <= index;
        derive_idle      <= cmd_data[1];
        derive_hi_bits   <= cmd_data[2][31] ? '0 : cmd_data[2];
        derive_lo_bits   <= cmd_data[3][31] ? -$signed(cmd_data[3]) : '0;
        derive_remainder <= '0;
        derive_quotient  <= '0;
        derive_hi_acc    <= '0;
        derive_lo_acc    <= '0;
      end
      DERIVE_DIVIDE: begin
        derive_quotient <= {derive_quotient[DIVIDEND_W-2:0], !trial[33]};
        if (trial[33]) begin
          derive_remainder <= {derive_remainder[31:0], DIVIDEND_BITS[derive_step]};
        end else begin
          derive_remainder <= trial[32:0];
        end
      end
      DERIVE_LIMITS: begin
        derive_hi_acc <= (derive_hi_acc << 1)
                         + (derive_scale[derive_step[4:0]] ? (SCALE_W + 32)'(derive_hi_bits) : '0);
        derive_lo_acc <= (derive_lo_acc << 1)
                         + (derive_scale[derive_step[4:0]] ? (SCALE_W + 32)'(derive_lo_bits) : '0);
      end
      default: begin
      end
    endcase
  end

  always_comb begin
    cmd_rdata = '0;
    for (int unsigned s = 0; s < NUM_SHAPERS; s++) begin
      if (index == INDEX_W'(s)) begin
        cmd_rdata[0] = {28'b0, shaper_cfg[s].tclass, shaper_cfg[s].enable};
        cmd_rdata[1] = shaper_cfg[s].idle_kbps;
        cmd_rdata[2] = shaper_cfg[s].hi_credit;
        cmd_rdata[3] = shaper_cfg[s].lo_credit;
      end
    end
  end

  function automatic logic earlier(input ltime_t a, input ltime_t b);
    ltime_t difference;
    difference = a - b;
    return difference[LTIME_W-1];
  endfunction

  // Charge: stage 1 finds the shaper and the projected start, stage 2 turns
  // the wire bits into ns of idle slope, stage 3 applies the hiCredit cap
  // and the cost, and stage 4 the loCredit floor
  logic   [NUM_SHAPERS-1:0] charge_match;
  logic                     charge_valid_s1;
  logic   [    INDEX_W-1:0] charge_index_s1;
  logic   [           15:0] charge_bits_s1;
  ltime_t                   charge_start_s1;
  ltime_t                   charge_end_s1;
  logic   [    SCALE_W-1:0] charge_scale_s1;
  logic   [NUM_SHAPERS-1:0] charge_match_s1;
  logic   [    LIMIT_W-1:0] charge_hi_s1;
  logic   [    LIMIT_W-1:0] charge_lo_s1;
  ltime_t                   charge_zero_s1;
  logic                     charge_valid_s2;
  logic   [    INDEX_W-1:0] charge_index_s2;
  ltime_t                   charge_start_s2;
  ltime_t                   charge_end_s2;
  ltime_t                   charge_cost_s2;
  ltime_t                   charge_zero_s2;
  logic                     charge_valid_s3;
  logic   [    INDEX_W-1:0] charge_index_s3;
  ltime_t                   charge_spent_s3;
  ltime_t                   charge_floor_s3;
  logic                     charge_valid_s4;
  logic   [    INDEX_W-1:0] charge_index_s4;
  ltime_t                   charge_zero_s4;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SHAPERS; s++) begin
      charge_match[s] = shaper_cfg[s].enable &&
          (sched_cbs_charge.qid == queue_of_shaper(s, shaper_cfg[s].tclass));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_valid_s1 <= 1'b0;
      charge_valid_s2 <= 1'b0;
      charge_valid_s3 <= 1'b0;
      charge_valid_s4 <= 1'b0;
    end else begin
      charge_valid_s1 <= sched_cbs_charge_valid && (charge_match != '0);
      charge_valid_s2 <= charge_valid_s1;
      charge_valid_s3 <= charge_valid_s2;
      charge_valid_s4 <= charge_valid_s3;
    end
  end

  // The start offset was taken one cycle before now_lin's sample
  always_ff @(posedge clk) begin
    if (sched_cbs_charge_valid) begin
      charge_bits_s1 <= sched_cbs_charge.wire_bits;
      charge_match_s1 <= charge_match;
      charge_start_s1 <= now_lin + ltime_t'(sched_cbs_charge.start_ns) - ltime_t'(3);
      charge_end_s1   <= now_lin + ltime_t'(sched_cbs_charge.start_ns)
                         + ltime_t'(sched_cbs_charge.wire_ns);
      for (int unsigned s = 0; s < NUM_SHAPERS; s++) begin
        if (charge_match[s]) begin
          charge_index_s1 <= INDEX_W'(s);
          charge_scale_s1 <= ns_per_bit[s];
        end
      end
    end
    // The zero time read here may miss a freeze of the last cycles, a few
    // ns of credit at most
    if (charge_valid_s1) begin
      charge_index_s2 <= charge_index_s1;
      charge_start_s2 <= charge_start_s1 - ltime_t'(charge_hi_s1);
      charge_end_s2   <= charge_end_s1 + ltime_t'(charge_lo_s1);
      charge_cost_s2  <= ltime_t'(((SCALE_W + 16)'(charge_scale_s1) * charge_bits_s1) >> FRAC_BITS);
      charge_zero_s2  <= charge_zero_s1;
    end
    if (charge_valid_s2) begin
      charge_index_s3 <= charge_index_s2;
      charge_floor_s3 <= charge_end_s2;
      charge_spent_s3 <= (earlier(
          charge_zero_s2, charge_start_s2
      ) ? charge_start_s2 : charge_zero_s2) + charge_cost_s2;
    end
    if (charge_valid_s3) begin
      charge_index_s4 <= charge_index_s3;
      charge_zero_s4 <= earlier(
          charge_floor_s3, charge_spent_s3
      ) ? charge_floor_s3 : charge_spent_s3;
    end
  end


  // Limits and zero time of the charged shaper, picked by its match bit as
  // the index has room for more shapers than there are
  always_comb begin
    charge_hi_s1   = '0;
    charge_lo_s1   = '0;
    charge_zero_s1 = '0;
    for (int unsigned s = 0; s < NUM_SHAPERS; s++) begin
      if (charge_match_s1[s]) begin
        charge_hi_s1   = hi_ns[s];
        charge_lo_s1   = lo_ns[s];
        charge_zero_s1 = zero_at[s];
      end
    end
  end

  // Give-back: stage 1 finds the shaper, stage 2 turns the bits into ns
  logic [NUM_SHAPERS-1:0] refund_match;
  logic                   refund_valid_s1;
  logic [    INDEX_W-1:0] refund_index_s1;
  logic [           15:0] refund_bits_s1;
  logic [    SCALE_W-1:0] refund_scale_s1;
  logic                   refund_valid_s2;
  logic [    INDEX_W-1:0] refund_index_s2;
  ltime_t                 refund_cost_s2;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SHAPERS; s++) begin
      refund_match[s] = shaper_cfg[s].enable &&
          (sched_cbs_refund_queue == queue_of_shaper(s, shaper_cfg[s].tclass));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refund_valid_s1 <= 1'b0;
      refund_valid_s2 <= 1'b0;
    end else begin
      refund_valid_s1 <= sched_cbs_refund_valid && (refund_match != '0);
      refund_valid_s2 <= refund_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_cbs_refund_valid) begin
      refund_bits_s1 <= sched_cbs_refund_bits;
      for (int unsigned s = 0; s < NUM_SHAPERS; s++) begin
        if (refund_match[s]) begin
          refund_index_s1 <= INDEX_W'(s);
          refund_scale_s1 <= ns_per_bit[s];
        end
      end
    end
    if (refund_valid_s1) begin
      refund_index_s2 <= refund_index_s1;
      refund_cost_s2  <= ltime_t'(((SCALE_W + 16)'(refund_scale_s1) * refund_bits_s1) >> FRAC_BITS);
    end
  end

  // Zero-credit time per shaper
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_at        <= '0;
      charge_pending <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_SHAPERS; s++) begin
        automatic queue_t qid = queue_of_shaper(s, shaper_cfg[s].tclass);
        // The port's own queues, read by class alone
        automatic logic [NUM_CLASSES-1:0] port_nonempty =
            eqm_cbs_nonempty[(s/SHAPERS_PER_PORT)*NUM_CLASSES+:NUM_CLASSES];
        automatic logic   waiting = port_nonempty[shaper_cfg[s].tclass];
        automatic logic   open = gate_cbs_open[s/SHAPERS_PER_PORT][shaper_cfg[s].tclass];
        automatic ltime_t next = zero_at[s];

        // Credit above zero is dropped when nothing waits, and a closed gate
        // freezes it
        if (!shaper_cfg[s].enable) begin
          next = now_lin;
        end else if (!waiting && earlier(next, now_lin)) begin
          next = now_lin;
        end else if (!open) begin
          next = next + now_delta;
        end

        // A dispatch spends credit from its projected start
        if (charge_valid_s4 && (charge_index_s4 == INDEX_W'(s))) begin
          next = charge_zero_s4;
        end

        // A give-back raises credit by the charge, at most to hiCredit
        if (shaper_cfg[s].enable && refund_valid_s2 && (refund_index_s2 == INDEX_W'(s))) begin
          automatic ltime_t ceiling = now_lin - ltime_t'(hi_ns[s]);
          next = next - refund_cost_s2;
          if (earlier(next, ceiling)) next = ceiling;
        end
        zero_at[s] <= next;

        if (!shaper_cfg[s].enable) begin
          charge_pending[s] <= 1'b0;
        end else if (sched_cbs_deq_valid && (sched_cbs_deq_queue == qid)) begin
          charge_pending[s] <= 1'b1;
        end else if (charge_valid_s4 && (charge_index_s4 == INDEX_W'(s))) begin
          charge_pending[s] <= 1'b0;
        end
      end
    end
  end

  // Eligibility inputs per queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbs_sched_ready <= '0;
      cbs_sched_block <= '0;
    end else begin
      cbs_sched_ready <= '0;
      cbs_sched_block <= '0;
      for (int unsigned s = 0; s < NUM_SHAPERS; s++) begin
        if (shaper_cfg[s].enable) begin
          automatic ltime_t ahead = zero_at[s] - now_lin;
          automatic queue_t qid = queue_of_shaper(s, shaper_cfg[s].tclass);
          cbs_sched_block[qid] <= charge_pending[s];
          if (ahead[LTIME_W-1]) begin
            cbs_sched_ready[qid] <= '0;
          end else if (ahead >= ltime_t'(REL_MAX)) begin
            cbs_sched_ready[qid] <= REL_MAX;
          end else begin
            cbs_sched_ready[qid] <= rel_t'(ahead);
          end
        end
      end
    end
  end

endmodule
