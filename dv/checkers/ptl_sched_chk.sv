// Checker for ptl_sched
module ptl_sched_chk
  import ptl_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            sched_eqm_deq_valid,
    input queue_t                          sched_eqm_deq_queue,
    input logic                            eqm_sched_deq_ready,
    input logic                            eqm_sched_entry_valid,
    input queue_t                          eqm_sched_entry_queue,
    input logic      [NUM_QUEUES-1:0]      eqm_sched_busy,
    input logic      [NUM_QUEUES-1:0]      gate_sched_eligible,
    input logic                            serve_late,
    input logic                            sched_egress_dispatch_valid,
    input dispatch_t                       sched_egress_dispatch,
    input logic                            egress_sched_dispatch_ready,
    input logic                            deq_fire,
    input ctx_t                            serve_ctx,
    input logic      [   NUM_CTX-1:0][3:0] ctx_hold,
    input logic                            dispatch_valid_s2,
    input ctx_t                            ctx_s2,
    input logic                            dispatch_valid_s3,
    input ctx_t                            ctx_s3,
    input logic      [ NUM_LINKS-1:0]      putback_stop,
    input logic                            refund_valid_s3
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Dequeue requests
  deq_accepted :
  assert property (sched_eqm_deq_valid |-> eqm_sched_deq_ready)
  else $error("ptl_sched_chk: dequeue of queue %0d refused", sched_eqm_deq_queue);

  // A late drop needs no endpoint credit
  deq_eligible :
  assert property (sched_eqm_deq_valid |-> (gate_sched_eligible[sched_eqm_deq_queue] || serve_late)
                   && !eqm_sched_busy[sched_eqm_deq_queue])
  else $error("ptl_sched_chk: dequeue of a busy or ineligible queue");

  deq_not_held :
  assert property (deq_fire |-> (ctx_hold[serve_ctx] == '0))
  else $error("ptl_sched_chk: context %0d served during its hold", serve_ctx);

  // A preemptable link context waits out its put-back
  deq_not_putting_back :
  assert property (deq_fire && (serve_ctx < ctx_t'(UPLINK_CTX_BASE)) && serve_ctx[0]
                   |-> !putback_stop[serve_ctx[$clog2(
      NUM_LINKS
  ):1]])
  else $error("ptl_sched_chk: context %0d served during its put-back", serve_ctx);

  // The entry read back belongs to the frame in stage 2
  entry_matches :
  assert property (deq_fire |=> dispatch_valid_s2 && eqm_sched_entry_valid
                   && (eqm_sched_entry_queue == $past(
      sched_eqm_deq_queue
  )))
  else $error("ptl_sched_chk: dequeue result does not match stage 2");

  one_frame_per_context :
  assert property (dispatch_valid_s2 && dispatch_valid_s3 |-> (ctx_s2 != ctx_s3))
  else $error("ptl_sched_chk: two frames of context %0d in the pipeline", ctx_s2);

  // Dispatch handshake
  dispatch_hold :
  assert property (sched_egress_dispatch_valid && !egress_sched_dispatch_ready |=>
                   sched_egress_dispatch_valid && $stable(
      sched_egress_dispatch
  ))
  else $error("ptl_sched_chk: dispatch dropped or changed before it was taken");

  dispatch_context :
  assert property (sched_egress_dispatch_valid |-> (sched_egress_dispatch.ctx < ctx_t'(NUM_CTX))
                   && (sched_egress_dispatch.qid < queue_t'(NUM_QUEUES)))
  else
    $error(
        "ptl_sched_chk: dispatch to context %0d queue %0d out of range",
        sched_egress_dispatch.ctx,
        sched_egress_dispatch.qid
    );

  // A shaper give-back takes the charge slot of the dequeue its push blocked
  refund_alone :
  assert property (refund_valid_s3 |-> !dispatch_valid_s3)
  else $error("ptl_sched_chk: shaper give-back met a dispatch charge");

endmodule

bind ptl_sched ptl_sched_chk sched_chk (.*);
