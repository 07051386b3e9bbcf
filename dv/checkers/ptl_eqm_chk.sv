// Checker for ptl_eqm
module ptl_eqm_chk
  import ptl_pkg::*;
#(
    parameter int unsigned COUNT_W = 14,
    parameter int unsigned ADDR_W  = 13
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   sched_eqm_deq_valid,
    input queue_t                                 sched_eqm_deq_queue,
    input logic                                   eqm_sched_deq_ready,
    input logic                                   eqm_sched_entry_valid,
    input queue_t                                 eqm_sched_entry_queue,
    input logic                                   eqm_egress_flush_valid,
    input release_t                               eqm_egress_flush,
    input logic                                   egress_eqm_flush_ready,
    input logic                                   enq_fire,
    input queue_t                                 enq_queue,
    input logic                                   deq_fire,
    input queue_t                                 deq_queue,
    input logic                                   flush_fire,
    input logic                                   push_fire,
    input queue_t                                 push_queue,
    input qentry_t                                sched_eqm_push_entry,
    input logic                                   init_active_q,
    input queue_t                                 flush_pick_queue,
    input logic     [NUM_QUEUES-1:0]              queue_down,
    input logic     [NUM_QUEUES-1:0]              queue_busy,
    input logic     [NUM_QUEUES-1:0][COUNT_W-1:0] queue_count,
    input logic                                   refill_valid_s3,
    input queue_t                                 refill_queue_s3,
    input qentry_t                                refill_entry_s3,
    input logic                                   refill_lost_s3,
    input logic                                   refill_recovered_s3,
    input qentry_t                                link_first_entry,
    input logic                                   link_first_fatal,
    input qentry_t                                link_copy_entry,
    input logic                                   link_copy_fatal,
    input logic                                   eqm_stats_ecc_recovered,
    input logic                                   eqm_stats_ecc_lost,
    input logic                                   eqm_irq_err_valid,
    input enq_t                                   enq_head,
    input logic                                   enq_fifo_empty,
    input qentry_t                                deq_entry,
    input logic     [NUM_QUEUES-1:0]              queue_cut,
    input logic                                   reclaim_fire,
    input release_t                               reclaim_release,
    input logic                                   eqm_regs_sweep_busy,
    input logic                                   sweep_fatal_event,
    input desc_idx_t                              sweep_desc
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The scheduler only asks for queues it sees non-empty and not busy
  deq_accepted :
  assert property (sched_eqm_deq_valid |-> eqm_sched_deq_ready)
  else $error("ptl_eqm_chk: dequeue of queue %0d refused", sched_eqm_deq_queue);

  entry_follows :
  assert property (sched_eqm_deq_valid && eqm_sched_deq_ready |=>
                   eqm_sched_entry_valid && (eqm_sched_entry_queue == $past(
      sched_eqm_deq_queue
  )))
  else $error("ptl_eqm_chk: dequeue result missing or for another queue");

  entry_only_after_dequeue :
  assert property (eqm_sched_entry_valid |-> $past(sched_eqm_deq_valid && eqm_sched_deq_ready))
  else $error("ptl_eqm_chk: dequeue result without a dequeue");

  flush_hold :
  assert property (eqm_egress_flush_valid && !egress_eqm_flush_ready |=>
                   eqm_egress_flush_valid && $stable(
      eqm_egress_flush
  ))
  else $error("ptl_eqm_chk: flush release dropped or changed before it was taken");

  // Queue state
  no_same_queue :
  assert property (!(enq_fire && deq_fire && (enq_queue == deq_queue)))
  else $error("ptl_eqm_chk: enqueue and dequeue of queue %0d in one cycle", enq_queue);

  // A put-back push has the queue and the link RAM to itself
  push_alone :
  assert property (push_fire |-> !queue_busy[push_queue] && !deq_fire && !enq_fire)
  else $error("ptl_eqm_chk: put-back to queue %0d met a refill, dequeue or enqueue", push_queue);

  // A waiting copy of an uplink frame goes ahead of every put-back
  // A put-back that passes a waiting enqueue lets it go next
  push_takes_turns :
  assert property (push_fire && !enq_fifo_empty |=> !push_fire)
  else $error("ptl_eqm_chk: two put-backs in a row ahead of a waiting enqueue");

  push_after_uplink :
  assert property (push_fire |-> enq_fifo_empty || !enq_head.uplink)
  else $error("ptl_eqm_chk: put-back to queue %0d ahead of an uplink copy", push_queue);

  // The queue of a put-back is not busy, so no cut can meet it, and the tag
  // of the pushed copy is not overwritten by the init
  push_after_init :
  assert property (push_fire |-> !init_active_q && !queue_cut[push_queue])
  else $error("ptl_eqm_chk: put-back to queue %0d during the tag init or a cut", push_queue);

  flush_only_down :
  assert property (flush_fire |-> queue_down[flush_pick_queue])
  else $error("ptl_eqm_chk: flush of queue %0d whose port is up", flush_pick_queue);

  refill_of_busy :
  assert property (refill_valid_s3 |-> queue_busy[refill_queue_s3])
  else $error("ptl_eqm_chk: refill of queue %0d that is not busy", refill_queue_s3);

  // Second link copy
  first_copy_when_clean :
  assert property (refill_valid_s3 && !link_first_fatal |-> refill_entry_s3 == link_first_entry)
  else $error("ptl_eqm_chk: refill of queue %0d ignored a clean first link entry", refill_queue_s3);

  second_copy_when_first_fails :
  assert property (refill_valid_s3 && link_first_fatal && !link_copy_fatal |->
                   refill_recovered_s3 && (refill_entry_s3 == link_copy_entry))
  else
    $error("ptl_eqm_chk: refill of queue %0d did not take the second link entry", refill_queue_s3);

  lost_only_when_both_fail :
  assert property (refill_valid_s3 && refill_lost_s3 |-> link_first_fatal && link_copy_fatal)
  else $error("ptl_eqm_chk: queue %0d cut while a link entry was readable", refill_queue_s3);

  cut_leaves_at_most_one :
  assert property (refill_valid_s3 && refill_lost_s3 |=> (queue_count[$past(
      refill_queue_s3
  )] <= COUNT_W'(1)) && !queue_busy[$past(
      refill_queue_s3
  )])
  else
    $error("ptl_eqm_chk: queue %0d not cut after both link entries failed", $past(refill_queue_s3));

  recovery_reported :
  assert property (eqm_stats_ecc_recovered || eqm_stats_ecc_lost |-> eqm_irq_err_valid)
  else $error("ptl_eqm_chk: second link copy used without an error report");

  // Shadow of every queue, the rule of the formal proof: a copy leaves its
  // own queue once and in order, a put-back goes to the front, the count is
  // what went in and has not left,
  // and a cut loses exactly the copies linked in before it. The sweep
  // releases only lost copies, each once.
  desc_idx_t shadow      [NUM_QUEUES] [$];
  desc_idx_t shadow_front[NUM_QUEUES];
  int        shadow_size [NUM_QUEUES];
  bit        shadow_lost [ 2**ADDR_W];
  qentry_t   shadow_entry[ 2**ADDR_W];
  queue_t    shadow_queue[ 2**ADDR_W];
  bit        tag_unreadable[2**ADDR_W];
  int        lost_left;
  bit        sweep_busy_q;

  initial begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      shadow_front[q] = '0;
      shadow_size[q]  = 0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) shadow[q].delete();
      for (int d = 0; d < 2 ** ADDR_W; d++) begin
        shadow_lost[d]    = 1'b0;
        tag_unreadable[d] = 1'b0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (queue_cut[q]) begin
          while (shadow[q].size() != 0) shadow_lost[ADDR_W'(shadow[q].pop_front())] = 1'b1;
        end
      end
      if (deq_fire && shadow[deq_queue].size() != 0) void'(shadow[deq_queue].pop_front());
      if (enq_fire) begin
        shadow[enq_queue].push_back(enq_head.entry.desc);
        shadow_entry[ADDR_W'(enq_head.entry.desc)] = enq_head.entry;
        shadow_queue[ADDR_W'(enq_head.entry.desc)] = enq_queue;
        tag_unreadable[ADDR_W'(enq_head.entry.desc)] = 1'b0;
      end
      if (push_fire) begin
        shadow[push_queue].push_front(sched_eqm_push_entry.desc);
        shadow_entry[ADDR_W'(sched_eqm_push_entry.desc)] = sched_eqm_push_entry;
        shadow_queue[ADDR_W'(sched_eqm_push_entry.desc)] = push_queue;
        tag_unreadable[ADDR_W'(sched_eqm_push_entry.desc)] = 1'b0;
      end
      if (reclaim_fire) shadow_lost[ADDR_W'(reclaim_release.desc)] = 1'b0;
      if (sweep_fatal_event) tag_unreadable[ADDR_W'(sweep_desc)] = 1'b1;
    end
    lost_left = 0;
    for (int d = 0; d < 2 ** ADDR_W; d++) begin
      if (shadow_lost[d] && !tag_unreadable[d]) lost_left++;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      shadow_size[q]  = shadow[q].size();
      shadow_front[q] = (shadow[q].size() != 0) ? shadow[q][0] : '0;
    end
  end

  leave_in_order :
  assert property (deq_fire |-> (shadow_size[deq_queue] != 0) &&
                   (deq_entry.desc == shadow_front[deq_queue]))
  else
    $error(
        "ptl_eqm_chk: queue %0d handed out desc %0d, expected %0d",
        deq_queue,
        deq_entry.desc,
        shadow_front[deq_queue]
    );

  release_only_lost :
  assert property (reclaim_fire |-> shadow_lost[ADDR_W'(reclaim_release.desc)])
  else $error("ptl_eqm_chk: sweep released desc %0d, which no cut lost", reclaim_release.desc);

  // The release carries the lost copy's own cells, port and class, so the
  // buffer manager drops exactly its references
  release_matches_copy :
  assert property (reclaim_fire |->
                   (reclaim_release.head == shadow_entry[ADDR_W'(reclaim_release.desc)].head) &&
                   (reclaim_release.cells ==
                    cells_of(shadow_entry[ADDR_W'(reclaim_release.desc)].len)) &&
                   ({reclaim_release.eg_port, reclaim_release.tclass} ==
                    shadow_queue[ADDR_W'(reclaim_release.desc)]) && reclaim_release.flushed)
  else $error("ptl_eqm_chk: sweep release of desc %0d differs from the copy", reclaim_release.desc);

  // A sweep ends a full pass after the last cut, so by then every lost copy
  // is released, except one whose own tag could not be read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sweep_busy_q <= 1'b0;
    else sweep_busy_q <= eqm_regs_sweep_busy;
  end

  sweep_releases_all :
  assert property (sweep_busy_q && !eqm_regs_sweep_busy |-> lost_left == 0)
  else $error("ptl_eqm_chk: sweep ended with %0d lost copies not released", lost_left);

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    count_matches :
    assert property (int'(queue_count[q]) == shadow_size[q])
    else
      $error(
          "ptl_eqm_chk: queue %0d counts %0d, %0d went in and stayed",
          q,
          queue_count[q],
          shadow_size[q]
      );

    busy_not_empty :
    assert property (queue_busy[q] |-> (queue_count[q] != '0))
    else $error("ptl_eqm_chk: queue %0d busy while empty", q);

    no_dequeue_of_empty :
    assert property (deq_fire && (deq_queue == queue_t'(q)) |-> (queue_count[q] != '0)
                     && !queue_busy[q])
    else $error("ptl_eqm_chk: dequeue of queue %0d while empty or busy", q);
  end

endmodule

bind ptl_eqm ptl_eqm_chk #(
    .COUNT_W(COUNT_W),
    .ADDR_W (ADDR_W)
) eqm_chk (.*);
