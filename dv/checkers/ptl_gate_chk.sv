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
    input logic      [NUM_NET_PORTS*NUM_CLASSES-1:0] gate_late,
    input len_t      [NUM_NET_PORTS*NUM_CLASSES-1:0] gate_len,
    input logic      [            NUM_NET_PORTS-1:0] gate_gated,
    input logic                                      dispatch_valid_s3,
    input logic                                      gated_s3,
    input logic                                      no_close_s3,
    input logic      [                     NS_W-1:0] open_offset,
    input logic      [                     NS_W-1:0] window_offset,
    input rel_t                                      open_lagged,
    input rel_t                                      latest_lagged,
    input logic      [               WIN_SPAN_W-1:0] span,
    input logic                                      sched_link_evt_valid_0,
    input port_evt_t                                 sched_link_evt_0,
    input logic                                      link_sched_evt_ready_0,
    input port_cfg_t [                NUM_PORTS-1:0] cfg_sched_port,
    input logic      [               NUM_QUEUES-1:0] eqm_sched_nonempty,
    input logic      [               NUM_QUEUES-1:0] eqm_sched_busy,
    input logic      [                NUM_PORTS-1:0] events_sched_port_ready,
    input logic      [                NUM_LINKS-1:0] putback_stop,
    input logic      [            NUM_NET_PORTS-1:0] port_gated,
    input logic      [            NUM_NET_PORTS-1:0] longest_known,
    input rel_t      [NUM_NET_PORTS-1:0][NUM_CLASSES-1:0] class_longest,
    input logic      [NUM_NET_PORTS-1:0][       15:0] guard,
    input rel_t      [NUM_NET_PORTS*NUM_CLASSES-1:0] head_wire_ns,
    input len_t      [NUM_NET_PORTS*NUM_CLASSES-1:0] head_wire_len
);

  localparam int unsigned NET_QUEUES = NUM_NET_PORTS * NUM_CLASSES;
  // Cycles a head that no interval of its class can fit may wait to leave
  localparam int unsigned LATE_BOUND = 256;
  localparam int unsigned MARGIN_NS = 32;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A gated queue is dequeued only when its head frame fits its gate or is
  // to be dropped as late
  gated_fits :
  assert property (deq_fire && (serve_queue < queue_t'(NET_QUEUES))
                   && gate_gated[serve_queue[QUEUE_W-1:CLASS_W]]
                   |-> (gate_eligible[serve_queue] || gate_late[serve_queue])
                   && (gate_len[serve_queue] == eqm_sched_head_len[serve_queue]))
  else $error("ptl_gate_chk: queue %0d dequeued without a fitting gate", serve_queue);

  // A head longer than the longest interval of its class that does not fit
  // now leaves its queue within LATE_BOUND cycles, unless its port is down,
  // its queue is held or its context waits out a put-back. The length test
  // is made here from the port's figure, not taken from the late flag.
  logic [NET_QUEUES-1:0]      late_waiting;
  logic [NET_QUEUES-1:0][8:0] late_wait;

  always_comb begin
    for (int unsigned q = 0; q < NET_QUEUES; q++) begin
      automatic int unsigned p = q / NUM_CLASSES;
      automatic int unsigned k = q % NUM_CLASSES;
      automatic rel_t longest = class_longest[p][k];
      automatic int unsigned need = int'(head_wire_ns[q]) + int'(guard[p]) + MARGIN_NS;
      automatic logic stopped = (p < NUM_LINKS) && !cfg_sched_port[p].express_classes[k]
                                && putback_stop[p];
      late_waiting[q] = port_gated[p] && longest_known[p]
                        && (int'(longest) > int'(guard[p]) + MARGIN_NS) && (need > int'(longest)) && !gate_eligible[q]
                        && (head_wire_len[q] == eqm_sched_head_len[q]) && eqm_sched_nonempty[q]
                        && !eqm_sched_busy[q] && events_sched_port_ready[p] && !stopped;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_wait <= '0;
    end else begin
      for (int unsigned q = 0; q < NET_QUEUES; q++) begin
        if (!late_waiting[q] || (deq_fire && (serve_queue == queue_t'(q)))) begin
          late_wait[q] <= '0;
        end else if (late_wait[q] != '1) begin
          late_wait[q] <= late_wait[q] + 1'b1;
        end
      end
    end
  end

  for (genvar q = 0; q < NET_QUEUES; q++) begin : g_late
    late_head_leaves :
    assert property (late_wait[q] < 9'(LATE_BOUND))
    else $error("ptl_gate_chk: queue %0d kept a head that fits no interval for %0d cycles", q,
                LATE_BOUND);
  end

  // The window opens no earlier than its gate interval and no later than the
  // projected start
  window_after_open :
  assert property (dispatch_valid_s3 && gated_s3 |-> window_offset >= NS_W'(open_lagged))
  else $error("ptl_gate_chk: window opens before its gate");

  window_by_projection :
  assert property (dispatch_valid_s3 |-> window_offset <= open_offset)
  else $error("ptl_gate_chk: window opens after the projected start");

  // The window closes no later than the last start that still fits. A gate
  // still open at the walker's reach gives a window with no close.
  window_before_close :
  assert property (dispatch_valid_s3 && gated_s3 && !no_close_s3
                   && (NS_W'(latest_lagged) > window_offset)
                   |-> (window_offset + (NS_W'(span) << WIN_UNIT_SHIFT)) <= NS_W'(latest_lagged))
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
    .no_close_s3           (u_window.no_close_s3),
    .open_offset           (u_window.open_offset),
    .window_offset         (u_window.window_offset),
    .open_lagged           (u_window.open_lagged),
    .latest_lagged         (u_window.latest_lagged),
    .span                  (u_window.span),
    .sched_link_evt_valid_0(sched_link_evt_valid[0]),
    .sched_link_evt_0      (sched_link_evt[0]),
    .link_sched_evt_ready_0(link_sched_evt_ready[0]),
    .gate_late             (gate_late),
    .cfg_sched_port        (cfg_sched_port),
    .eqm_sched_nonempty    (eqm_sched_nonempty),
    .eqm_sched_busy        (eqm_sched_busy),
    .events_sched_port_ready(events_sched_port_ready),
    .putback_stop          (putback_stop),
    .port_gated            (u_gate.port_gated),
    .longest_known         (u_gate.longest_known),
    .class_longest         (u_gate.class_longest),
    .guard                 (u_gate.guard),
    .head_wire_ns          (u_gate.wire_ns),
    .head_wire_len         (u_gate.wire_len)
);
