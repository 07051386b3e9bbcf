// Checker for gated dispatch in ptl_sched
module ptl_gate_chk
  import ptl_pkg::*;
  import ptl_gate_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      deq_fire,
    input queue_t                                    serve_queue,
    input len_t      [               NUM_QUEUES-1:0] eqm_sched_head_len,
    input logic      [NUM_NET_PORTS*NUM_CLASSES-1:0] gate_eligible,
    input len_t      [NUM_NET_PORTS*NUM_CLASSES-1:0] gate_len,
    input logic      [            NUM_NET_PORTS-1:0] gate_gated,
    input logic                                      dispatch_valid_s3,
    input logic                                      gated_s3,
    input logic                                      no_close_s3,
    input logic      [                     NS_W-1:0] open_offset,
    input rel_t                                      open_lagged,
    input rel_t                                      latest_lagged,
    input logic      [               WIN_SPAN_W-1:0] span,
    input logic                                      sched_link_evt_valid_0,
    input port_evt_t                                 sched_link_evt_0,
    input logic                                      link_sched_evt_ready_0
);

  localparam int unsigned NET_QUEUES = NUM_NET_PORTS * NUM_CLASSES;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A gated queue is dequeued only when its head frame fits its gate
  gated_fits :
  assert property (deq_fire && (serve_queue < queue_t'(NET_QUEUES))
                   && gate_gated[serve_queue[QUEUE_W-1:CLASS_W]]
                   |-> gate_eligible[serve_queue]
                   && (gate_len[serve_queue] == eqm_sched_head_len[serve_queue]))
  else $error("ptl_gate_chk: queue %0d dequeued without a fitting gate", serve_queue);

  // The window opens no earlier than its gate interval
  window_after_open :
  assert property (dispatch_valid_s3 && gated_s3 |-> open_offset >= NS_W'(open_lagged))
  else $error("ptl_gate_chk: window opens before its gate");

  // The window closes no later than the last start that still fits. A gate
  // still open at the walker's reach gives a window with no close.
  window_before_close :
  assert property (dispatch_valid_s3 && gated_s3 && !no_close_s3
                   && (NS_W'(latest_lagged) > open_offset)
                   |-> (open_offset + (NS_W'(span) << WIN_UNIT_SHIFT)) <= NS_W'(latest_lagged))
  else $error("ptl_gate_chk: window of %0d units runs past the gate close", span);

  gated_window_closes :
  assert property (dispatch_valid_s3 && gated_s3 |-> (span == '1) == no_close_s3)
  else $error("ptl_gate_chk: window close and its span disagree");

  // Hold events to a link wait until taken
  hold_event_stable :
  assert property (sched_link_evt_valid_0 && !link_sched_evt_ready_0 |=> sched_link_evt_valid_0
                   && $stable(
      sched_link_evt_0
  ))
  else $error("ptl_gate_chk: hold event dropped or changed before it was taken");

endmodule

bind ptl_sched ptl_gate_chk gate_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .deq_fire              (deq_fire),
    .serve_queue           (serve_queue),
    .eqm_sched_head_len    (eqm_sched_head_len),
    .gate_eligible         (gate_eligible),
    .gate_len              (gate_len),
    .gate_gated            (gate_gated),
    .dispatch_valid_s3     (dispatch_valid_s3),
    .gated_s3              (gated_s3),
    .no_close_s3           (no_close_s3),
    .open_offset           (open_offset),
    .open_lagged           (open_lagged),
    .latest_lagged         (latest_lagged),
    .span                  (span),
    .sched_link_evt_valid_0(sched_link_evt_valid[0]),
    .sched_link_evt_0      (sched_link_evt[0]),
    .link_sched_evt_ready_0(link_sched_evt_ready[0])
);
