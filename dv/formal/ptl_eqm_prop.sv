// Formal properties of the queue manager at a few descriptors
module ptl_eqm_prop
  import ptl_pkg::*;
#(
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned DW    = $clog2(DEPTH)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   enq_valid,
    input enq_t                   enq_in,
    input logic                   deq_valid,
    input queue_t                 deq_queue_in,
    input logic                   push_valid,
    input queue_t                 push_queue_in,
    input qentry_t                push_entry,
    input logic   [NUM_PORTS-1:0] port_down_in,
    input logic                   flush_ready,
    input queue_t                 watched_in,
    input logic                   damage_first,
    input logic                   damage_copy
);

  enq_t                       enq;
  queue_t                     deq_queue;
  queue_t                     push_queue;
  logic      [ NUM_PORTS-1:0] port_down;
  queue_t                     watched;

  // With link faults only queues 0 and 8 are wired and every port stays up,
  // so synthesis drops the logic of the other queues and of the flush, and
  // the bound reaches the end of a sweep in time. The other proofs restrict
  // the queues by assumptions below.
`ifdef LINK_FAULTS
  function automatic queue_t narrow(input queue_t q);
    return q[0] ? queue_t'(8) : queue_t'(0);
  endfunction

  always_comb begin
    enq        = enq_in;
    enq.qid    = narrow(enq_in.qid);
    deq_queue  = narrow(deq_queue_in);
    push_queue = narrow(push_queue_in);
    watched    = narrow(watched_in);
    port_down  = '0;
  end
`else
  assign enq        = enq_in;
  assign deq_queue  = deq_queue_in;
  assign push_queue = push_queue_in;
  assign port_down  = port_down_in;
  assign watched    = watched_in;
`endif

  logic                       enq_ready;
  logic                       deq_ready;
  logic                       entry_valid;
  qentry_t                    entry;
  queue_t                     entry_queue;
  logic      [NUM_QUEUES-1:0] nonempty;
  len_t      [NUM_QUEUES-1:0] head_len;
  logic      [NUM_QUEUES-1:0] busy;
  logic                       flush_valid;
  release_t                   flush;
  logic                       drop_valid;
  drop_evt_t                  drop;
  logic                       ecc_corrected;
  logic                       ecc_recovered;
  logic                       ecc_lost;
  logic                       err_valid;
  err_evt_t                   err;
  logic                       sweep_busy;
  logic                       push_ready;

  ptl_eqm #(
      .DESC_DEPTH(DEPTH)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .admit_eqm_enq_valid    (enq_valid),
      .admit_eqm_enq          (enq),
      .eqm_admit_enq_ready    (enq_ready),
      .sched_eqm_deq_valid    (deq_valid),
      .sched_eqm_deq_queue    (deq_queue),
      .eqm_sched_deq_ready    (deq_ready),
      .eqm_sched_entry_valid  (entry_valid),
      .eqm_sched_entry        (entry),
      .eqm_sched_entry_queue  (entry_queue),
      .sched_eqm_push_valid   (push_valid),
      .sched_eqm_push_queue   (push_queue),
      .sched_eqm_push_entry   (push_entry),
      .eqm_sched_push_ready   (push_ready),
      .eqm_sched_nonempty     (nonempty),
      .eqm_sched_head_len     (head_len),
      .eqm_sched_busy         (busy),
      .core_eqm_port_down     (port_down),
      .eqm_egress_flush_valid (flush_valid),
      .eqm_egress_flush       (flush),
      .egress_eqm_flush_ready (flush_ready),
      .eqm_stats_drop_valid   (drop_valid),
      .eqm_stats_drop         (drop),
      .eqm_stats_ecc_corrected(ecc_corrected),
      .eqm_stats_ecc_recovered(ecc_recovered),
      .eqm_stats_ecc_lost     (ecc_lost),
      .eqm_irq_err_valid      (err_valid),
      .eqm_irq_err            (err),
      .eqm_regs_sweep_busy    (sweep_busy)
  );

  // Link faults. A damaged read has two bits flipped, which SECDED flags as
  // uncorrectable. With ONE_COPY at most one of the two copies of a link
  // entry is damaged, otherwise both may be, and the queue is cut.
`ifdef LINK_FAULTS
  assign dut.u_link_ram.flip = (dut.ram_read_s2 && damage_first) ? 'd3 : '0;
  assign dut.u_copy_ram.flip = (dut.ram_read_s2 && damage_copy) ? 'd3 : '0;
  assign dut.u_tag.u_tag_ram.flip = '0;
`ifdef ONE_COPY
  always_comb assume (!(damage_first && damage_copy));
`endif
`endif

  // Reset in the first cycle, one watched queue throughout
  logic   started;
  queue_t watched_q;

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started   <= 1'b1;
    watched_q <= watched;
  end

  // Queues 0 and 1 share port 0, queue 8 is on port 1, and the other
  // queues stay empty. Every queue has the same logic, so three stand for
  // all of them.
  function automatic logic used_queue(input queue_t q);
    return (q == queue_t'(0)) || (q == queue_t'(1)) || (q == queue_t'(8));
  endfunction

  always_comb begin
    if (!started) assume (!rst_n);
    if (started) assume (watched == watched_q);
    assume (used_queue(watched));
    assume (port_down[NUM_PORTS-1:2] == '0);
  end

  // Copies of each descriptor: waiting at the input, linked into a queue at
  // a position of the watched queue's count, or held by the scheduler after
  // a dequeue until it is put back
  logic    [DEPTH-1:0] offered;
  logic    [DEPTH-1:0] linked;
  logic    [DEPTH-1:0] held;
  logic    [DEPTH-1:0] lost;
  queue_t              held_queue    [DEPTH];
  queue_t              linked_queue  [DEPTH];
  qentry_t             linked_entry  [DEPTH];
  logic    [      3:0] position      [DEPTH];
  logic    [      3:0] head_position;
  logic    [      3:0] tail_position;
  logic                enq_take;
  logic    [   DW-1:0] enq_desc;
  logic    [   DW-1:0] leave_desc;
  logic    [   DW-1:0] push_desc;
  logic    [   DW-1:0] release_desc;
  logic                cut;

  assign enq_take   = enq_valid && enq_ready;
  assign enq_desc   = enq.entry.desc[DW-1:0];
  assign leave_desc = dut.deq_entry.desc[DW-1:0];
  assign push_desc  = push_entry.desc[DW-1:0];
  assign release_desc = dut.reclaim_release.desc[DW-1:0];
  assign cut = dut.refill_valid_s3 && dut.refill_lost_s3;

  // Environment: a descriptor is offered only while it is nowhere in the
  // queue manager or the scheduler, the scheduler asks only for eligible
  // queues, and it puts back only a copy it holds, to the queue it left
  always_comb begin
    if (enq_valid) begin
      assume (enq.entry.desc < desc_idx_t'(DEPTH));
      assume (used_queue(enq.qid));
      assume (!offered[enq_desc] && !linked[enq_desc] && !held[enq_desc] && !lost[enq_desc]);
    end
    if (deq_valid) assume (used_queue(deq_queue) && deq_ready);
`ifndef PUT_BACK
    assume (!push_valid);
`endif
    if (push_valid) begin
      assume (push_entry.desc < desc_idx_t'(DEPTH));
      assume (held[push_desc] && (push_queue == held_queue[push_desc]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered       <= '0;
      linked        <= '0;
      held          <= '0;
      lost          <= '0;
      head_position <= '0;
      tail_position <= '0;
    end else begin
      if (enq_take) begin
        offered[enq_desc] <= 1'b1;
      end
      if (dut.enq_fire) begin
        offered[dut.enq_head.entry.desc[DW-1:0]] <= 1'b0;
        linked[dut.enq_head.entry.desc[DW-1:0]] <= 1'b1;
        linked_queue[dut.enq_head.entry.desc[DW-1:0]] <= dut.enq_queue;
`ifdef CUT
        linked_entry[dut.enq_head.entry.desc[DW-1:0]] <= dut.enq_head.entry;
`endif
        position[dut.enq_head.entry.desc[DW-1:0]] <= tail_position;
        if (dut.enq_queue == watched) begin
          tail_position <= tail_position + 1'b1;
        end
      end
      if (dut.deq_fire) begin
        linked[leave_desc] <= 1'b0;
        if (dut.deq_queue == watched) begin
          head_position <= head_position + 1'b1;
        end
      end
      if (dut.sched_fire) begin
        held[leave_desc]       <= 1'b1;
        held_queue[leave_desc] <= dut.deq_queue;
      end
      if (dut.push_fire) begin
        held[push_desc]         <= 1'b0;
        linked[push_desc]       <= 1'b1;
        linked_queue[push_desc] <= push_queue;
`ifdef CUT
        linked_entry[push_desc] <= push_entry;
`endif
        position[push_desc]     <= head_position - 1'b1;
        if (push_queue == watched) begin
          head_position <= head_position - 1'b1;
        end
      end

`ifdef CUT
      // A cut loses every copy still linked into its queue, except one
      // enqueued in the same cycle, which becomes the only entry
      if (cut) begin
        for (int d = 0; d < DEPTH; d++) begin
          if (linked[d] && (linked_queue[d] == dut.refill_queue_s3) &&
              !(dut.enq_fire && (dut.enq_head.entry.desc[DW-1:0] == DW'(d)))) begin
            linked[d] <= 1'b0;
            lost[d]   <= 1'b1;
          end
        end
        if (dut.refill_queue_s3 == watched) begin
          head_position <= tail_position;
        end
      end
      if (dut.reclaim_fire) begin
        lost[release_desc] <= 1'b0;
      end
`endif
    end
  end

  // Uplink flags of the enqueues taken and not yet linked, oldest in entry 0
  logic [1:0] waiting_uplink;
  logic [1:0] waiting_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_count <= '0;
    end else begin
      if (enq_take && !dut.enq_fire) begin
        if (waiting_count == '0) begin
          waiting_uplink[0] <= enq.uplink;
        end else begin
          waiting_uplink[1] <= enq.uplink;
        end
        waiting_count <= waiting_count + 1'b1;
      end else if (!enq_take && dut.enq_fire) begin
        waiting_uplink[0] <= waiting_uplink[1];
        waiting_count <= waiting_count - 1'b1;
      end else if (enq_take && dut.enq_fire) begin
        if (waiting_count == 2'd2) begin
          waiting_uplink[0] <= waiting_uplink[1];
          waiting_uplink[1] <= enq.uplink;
        end else begin
          waiting_uplink[0] <= enq.uplink;
        end
      end
    end
  end

`ifdef CUT
  // The sweep's last tag check, unless a cut starts a new pass
  logic             last_check;
  logic [DEPTH-1:0] release_mask;

  assign last_check = dut.u_tag.sweep_next && (dut.u_tag.sweep_left_q == 1) &&
                      (dut.queue_cut == '0);
  assign release_mask = dut.reclaim_fire ? DEPTH'(1) << release_desc : '0;
`endif

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // Nothing invented or duplicated: a copy leaves its own queue once
      if (dut.deq_fire) begin
        assert (dut.deq_entry.desc < desc_idx_t'(DEPTH));
        assert (linked[leave_desc] && linked_queue[leave_desc] == dut.deq_queue);
      end

      // Order: the watched queue hands out its copies as they came, with
      // each put-back copy ahead of the rest
      if (dut.deq_fire && dut.deq_queue == watched) begin
        assert (position[leave_desc] == head_position);
      end

      // Nothing lost: the count is what went in and has not left
      assert (dut.queue_count[watched] == 14'(4'(tail_position - head_position)));

      // A put-back takes a queue that is idle and the tags after their init
      if (dut.push_fire) begin
        assert (!busy[push_queue] && !dut.init_active_q && !dut.enq_fire && !dut.deq_fire);
      end

      // A put-back never passes the copy of an uplink frame that waits first,
      // and the enqueue buffer holds at most two
      if (dut.push_fire) begin
        assert ((waiting_count == '0) || !waiting_uplink[0]);
      end
      assert (waiting_count <= 2'd2);
      if (dut.enq_fire) begin
        assert ((waiting_count != '0) && (waiting_uplink[0] == dut.enq_head.uplink));
      end

`ifdef CUT
      // A sweep release is a lost copy with its own head, cells, port and
      // class, and once the sweep has checked its last tag every lost copy
      // has been released
      if (dut.reclaim_fire) begin
        assert (dut.reclaim_release.desc < desc_idx_t'(DEPTH));
        assert (lost[release_desc]);
        assert (dut.reclaim_release.head == linked_entry[release_desc].head);
        assert (dut.reclaim_release.cells == cells_of(linked_entry[release_desc].len));
        assert ({dut.reclaim_release.eg_port, dut.reclaim_release.tclass} ==
                linked_queue[release_desc]);
        assert (dut.reclaim_release.flushed);
      end
      if (last_check) begin
        assert ((lost & ~release_mask) == '0);
      end
`else
      // Without link faults, or with at most one bad copy of each link
      // entry, there is no cut and no sweep release
`ifdef LINK_FAULTS
      assert (!cut);
`endif
      assert (!dut.reclaim_fire);
      assert (!sweep_busy);
`endif
    end
  end

endmodule
