// Late drops of the scheduler. A head that fits no interval of its class is
// dequeued and released here with its cells instead of being dispatched, and
// counted as a late drop. The put-back store shares the release port and goes
// first.
module ptl_sched_late
  import ptl_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Late head at stage 3
    input  logic                          drop_valid,
    input  queue_t                        drop_queue,
    input  qentry_t                       drop_entry,
    output logic    [$clog2(DEPTH+1)-1:0] count,

    // Release port, shared with the put-back store
    input  logic     putback_release_valid,
    input  release_t putback_release,
    output logic     release_valid,
    output release_t release_copy,
    input  logic     release_ready,

    output logic      sched_stats_drop_valid,
    output drop_evt_t sched_stats_drop
);

  release_t late_release;
  logic     late_empty;
  release_t late_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire      late_full;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    late_release         = '0;
    late_release.desc    = drop_entry.desc;
    late_release.head    = drop_entry.head;
    late_release.eg_port = port_t'(drop_queue[QUEUE_W-1:CLASS_W]);
    late_release.tclass  = drop_queue[CLASS_W-1:0];
    late_release.cells   = cells_of(drop_entry.len);
    late_release.flushed = 1'b1;
  end

  ptl_fifo #(
      .WIDTH($bits(release_t)),
      .DEPTH(DEPTH)
  ) u_late_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (drop_valid),
      .push_data(late_release),
      .full     (late_full),
      .pop      (release_ready && !putback_release_valid && !late_empty),
      .pop_data (late_head),
      .empty    (late_empty),
      .count    (count)
  );

  assign release_valid = putback_release_valid || !late_empty;
  assign release_copy  = putback_release_valid ? putback_release : late_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_stats_drop_valid <= 1'b0;
    end else begin
      sched_stats_drop_valid <= drop_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (drop_valid) begin
      sched_stats_drop.reason       <= DROP_LATE;
      sched_stats_drop.port         <= port_t'(drop_queue[QUEUE_W-1:CLASS_W]);
      sched_stats_drop.stream_valid <= 1'b0;
      sched_stats_drop.stream       <= '0;
    end
  end

endmodule
