// Port-down count of the copies lost in a reset of a port domain. For each
// port we keep the number of copies handed to it that it has not yet
// accounted for by a copy count, a put-back report or a poisoned end. When
// the crossing goes into reset, that number, less the handed copies of a
// put-back that the scheduler carries across the reset and those already
// counted as poisoned, is added to the port's DROP_PORT_DOWN counter, as is
// every copy the egress reader drops while the crossing is in reset. Port p
// has contexts 2p and 2p+1, and only an endpoint link uses the second.
//
// A poisoned copy of a link's preemptable context can still be put back, or
// lost with the link, after its last word has left the reader. We therefore
// keep a poison flag for every handed copy of that context that is not yet
// reported, and count DROP_POISON here only when the link reports the copy
// done and not lost.
module ptl_link_loss
  import ptl_pkg::*;
#(
    parameter int unsigned NUM    = NUM_LINKS,
    parameter int unsigned HELD_W = 16,
    parameter int unsigned KEPT_W = 6
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM-1:0] port_down,
    input logic [NUM-1:0] putback_kept,

    // Events taken from the crossing in the previous cycle
    input logic      [NUM-1:0] stat_valid,
    input port_evt_t [NUM-1:0] stat_evt,

    // Reports of the preemptable contexts, as the scheduler takes them
    input logic      [NUM-1:0] report_valid,
    input port_evt_t [NUM-1:0] report_evt,

    // Egress readers, express or only context in 2p, preemptable in 2p+1
    input logic [2*NUM-1:0] egress_handed,
    input logic [2*NUM-1:0] egress_poisoned,
    input logic [2*NUM-1:0] egress_dropped,
    input logic [2*NUM-1:0] egress_poison_open,
    input logic [2*NUM-1:0] egress_poison_dropped,

    output logic        loss_stats_count_valid,
    output logic [15:0] loss_stats_count_index,
    output logic [15:0] loss_stats_count_amount,
    input  logic        loss_stats_count_ready
);

  localparam logic [7:0] CODE_SENT = 8'(STATS_TX_FRAMES);
  localparam logic [7:0] CODE_REPLACED = 8'(STATS_REPLACED_COPIES);
  localparam logic [7:0] CODE_PORT_DOWN = 8'(STATS_DROP_BASE + DROP_PORT_DOWN);
  localparam logic [7:0] CODE_LATE = 8'(STATS_DROP_BASE + DROP_LATE);

  localparam int unsigned FLAG_DEPTH = 2 ** KEPT_W;

  typedef logic [HELD_W-1:0] held_t;
  typedef logic [KEPT_W-1:0] kept_t;
  typedef logic [FLAG_DEPTH-1:0] flags_t;

  function automatic held_t clamp(input logic [HELD_W+1:0] value);
    if (value[HELD_W+1]) return '0;
    if (value[HELD_W]) return '1;
    return value[HELD_W-1:0];
  endfunction

  // Stage 1: handed count and flush at the reset edge
  logic   [NUM-1:0] down_q;
  logic   [NUM-1:0] down_edge;
  held_t  [NUM-1:0] held;
  kept_t  [NUM-1:0] kept;
  held_t  [NUM-1:0] held_next;
  kept_t  [NUM-1:0] kept_next;
  logic   [NUM-1:0] flush_q;
  held_t  [NUM-1:0] flush_held_q;
  kept_t  [NUM-1:0] flush_kept_q;
  flags_t [NUM-1:0] poison_flags;
  flags_t [NUM-1:0] poison_flags_next;
  logic   [NUM-1:0] poison_done;

  always_comb begin
    for (int unsigned l = 0; l < NUM; l++) begin
      automatic logic [HELD_W+1:0] sum;
      automatic logic [KEPT_W+1:0] kept_sum;
      automatic logic counted;
      automatic logic reported;
      automatic logic putback;
      automatic flags_t flags;

      down_edge[l] = port_down[l] && !down_q[l];

      counted = stat_valid[l] && (stat_evt[l].kind == EVT_STAT)
                && (stat_evt[l].code inside {CODE_SENT, CODE_REPLACED, CODE_PORT_DOWN, CODE_LATE});

      // The scheduler ignores a report that arrives with the crossing in reset
      reported = report_valid[l] && !port_down[l]
                 && (report_evt[l].kind inside {EVT_DONE, EVT_PUTBACK});
      putback = reported && (report_evt[l].kind == EVT_PUTBACK);

      // The oldest flag belongs to the copy reported. A copy lost with the
      // link is counted by the link as port-down, and a put-back one when it
      // ends after its next dispatch.
      poison_done[l] = reported && (report_evt[l].kind == EVT_DONE)
                       && (report_evt[l].code == DONE_SENT) && poison_flags[l][0];

      sum = (HELD_W + 2)'(held[l]) + (HELD_W + 2)'(egress_handed[2*l])
            + (HELD_W + 2)'(egress_handed[2*l+1]) - (HELD_W + 2)'(egress_poisoned[2*l])
            - (HELD_W + 2)'(poison_done[l]) - (HELD_W + 2)'(putback)
            - (counted ? (HELD_W + 2)'(stat_evt[l].value[15:0]) : '0);
      held_next[l] = clamp(sum);

      // Preemptable copies handed and not yet reported
      kept_sum = (KEPT_W + 2)'(kept[l]) + (KEPT_W + 2)'(egress_handed[2*l+1])
                 - (KEPT_W + 2)'(reported);
      kept_next[l] = kept_sum[KEPT_W+1] ? '0 : kept_sum[KEPT_W-1:0];

      // A poisoned end always follows the hand-over of its own copy, at the
      // latest in the same cycle, so it marks the newest copy
      flags = reported ? (poison_flags[l] >> 1) : poison_flags[l];
      if (egress_poisoned[2*l+1] && (kept_next[l] != '0)) begin
        flags[kept_next[l]-1'b1] = 1'b1;
      end
      poison_flags_next[l] = flags;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      down_q       <= '0;
      held         <= '0;
      kept         <= '0;
      poison_flags <= '0;
      flush_q      <= '0;
    end else begin
      down_q  <= port_down;
      flush_q <= down_edge;
      for (int unsigned l = 0; l < NUM; l++) begin
        if (down_edge[l]) begin
          held[l]         <= '0;
          kept[l]         <= '0;
          poison_flags[l] <= '0;
        end else begin
          held[l]         <= held_next[l];
          kept[l]         <= kept_next[l];
          poison_flags[l] <= poison_flags_next[l];
        end
      end
    end
  end

  // A put-back carried across the reset takes its handed copies back, and an
  // express copy in progress already counted as poisoned is left out. A
  // poisoned preemptable copy is not counted before its report.
  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < NUM; l++) begin
      if (down_edge[l]) begin
        flush_held_q[l] <= held_next[l];
        flush_kept_q[l] <= (putback_kept[l] ? kept_next[l] : '0) + kept_t'(egress_poison_open[2*l]);
      end
    end
  end

  // Stage 2: counts waiting for the statistics, one port a cycle, port-down
  // drops ahead of poisoned copies. While the count output is held, each
  // count of a port gains at most three a cycle besides the flush of the
  // copies it held, so 16 bits last over 20,000 cycles of waiting. The
  // statistics unit takes its waiting sources in turn within far fewer.
  held_t [NUM-1:0] flush_amount;
  held_t [NUM-1:0] waiting;
  held_t [NUM-1:0] poison_waiting;
  logic  [NUM-1:0] waiting_valid;
  logic  [NUM-1:0] send_pick;
  logic  [NUM-1:0] send;
  logic  [NUM-1:0] send_poison;
  logic            output_free;

  always_comb begin
    for (int unsigned l = 0; l < NUM; l++) begin
      flush_amount[l] = flush_q[l] ?
          clamp((HELD_W + 2)'(flush_held_q[l]) - (HELD_W + 2)'(flush_kept_q[l])) : '0;
    end
  end

  ptl_rr_arb #(
      .N(NUM)
  ) u_send_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (waiting_valid),
      .advance(output_free),
      .grant  (send_pick)
  );

  assign output_free = !loss_stats_count_valid || loss_stats_count_ready;
  assign send = output_free ? send_pick : '0;

  always_comb begin
    for (int unsigned l = 0; l < NUM; l++) begin
      waiting_valid[l] = (waiting[l] != '0) || (poison_waiting[l] != '0);
      send_poison[l]   = (waiting[l] == '0);
    end
  end

  // A port taken out starts again from what arrives in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting        <= '0;
      poison_waiting <= '0;
    end else begin
      for (int unsigned l = 0; l < NUM; l++) begin
        automatic logic [HELD_W+1:0] added;
        automatic logic [HELD_W+1:0] poison_added;

        added = (HELD_W + 2)'(flush_amount[l]) + (HELD_W + 2)'(egress_dropped[2*l])
                + (HELD_W + 2)'(egress_dropped[2*l+1]);
        poison_added = (HELD_W + 2)'(poison_done[l]) + (HELD_W + 2)'(egress_poison_dropped[2*l])
                       + (HELD_W + 2)'(egress_poison_dropped[2*l+1]);
        if (send[l] && !send_poison[l]) begin
          waiting[l] <= clamp(added);
        end else begin
          waiting[l] <= clamp((HELD_W + 2)'(waiting[l]) + added);
        end
        if (send[l] && send_poison[l]) begin
          poison_waiting[l] <= clamp(poison_added);
        end else begin
          poison_waiting[l] <= clamp((HELD_W + 2)'(poison_waiting[l]) + poison_added);
        end
      end
    end
  end

  // Count output
  logic  send_any;
  port_t send_port;
  held_t send_amount;
  logic  send_kind_poison;

  always_comb begin
    send_any         = (send != '0);
    send_port        = '0;
    send_amount      = '0;
    send_kind_poison = 1'b0;
    for (int unsigned l = 0; l < NUM; l++) begin
      if (send[l]) begin
        send_port        = port_t'(l);
        send_amount      = send_poison[l] ? poison_waiting[l] : waiting[l];
        send_kind_poison = send_poison[l];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loss_stats_count_valid <= 1'b0;
    end else begin
      loss_stats_count_valid <= send_any || !output_free;
    end
  end

  always_ff @(posedge clk) begin
    if (send_any) begin
      loss_stats_count_index <= stats_port_index(
          send_port, STATS_DROP_BASE + 32'(send_kind_poison ? DROP_POISON : DROP_PORT_DOWN)
      );
      loss_stats_count_amount <= 16'(send_amount);
    end
  end

endmodule
