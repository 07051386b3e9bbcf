// Egress queue manager. Each of the 88 queues keeps its head entry, tail
// descriptor and count in flops, and two link RAMs under different codes hold
// the next entry at the index of every queued descriptor. A dequeue hands out
// the cached head at once and refills it a few cycles later from the first
// good link copy, while put-backs return to the head and queues of a down port
// are flushed one descriptor at a time. When both link copies fail the queue
// is cut and the tag sweep of ptl_eqm_tag releases the copies behind it, and a
// queue cut seven times during one sweep is held until the sweep has ended.
module ptl_eqm
  import ptl_pkg::*;
#(
    parameter int unsigned DESC_DEPTH = NUM_DESC
) (
    input logic clk,
    input logic rst_n,

    // Enqueue from admission
    input  logic admit_eqm_enq_valid,
    input  enq_t admit_eqm_enq,
    output logic eqm_admit_enq_ready,

    // Dequeue from the scheduler
    input  logic   sched_eqm_deq_valid,
    input  queue_t sched_eqm_deq_queue,
    output logic   eqm_sched_deq_ready,

    output logic    eqm_sched_entry_valid,
    output qentry_t eqm_sched_entry,
    output queue_t  eqm_sched_entry_queue,

    // Put-back at the head of a queue
    input  logic    sched_eqm_push_valid,
    input  queue_t  sched_eqm_push_queue,
    input  qentry_t sched_eqm_push_entry,
    output logic    eqm_sched_push_ready,

    // Queue status
    output logic [NUM_QUEUES-1:0] eqm_sched_nonempty,
    output len_t [NUM_QUEUES-1:0] eqm_sched_head_len,
    output logic [NUM_QUEUES-1:0] eqm_sched_busy,

    // Port-down flush
    input  logic     [NUM_PORTS-1:0] core_eqm_port_down,
    output logic                     eqm_egress_flush_valid,
    output release_t                 eqm_egress_flush,
    input  logic                     egress_eqm_flush_ready,

    // Counters and errors
    output logic      eqm_stats_drop_valid,
    output drop_evt_t eqm_stats_drop,
    output logic      eqm_stats_ecc_corrected,
    output logic      eqm_stats_ecc_recovered,
    output logic      eqm_stats_ecc_lost,
    output logic      eqm_irq_err_valid,
    output err_evt_t  eqm_irq_err,
    output logic      eqm_regs_sweep_busy
);

  localparam int unsigned COUNT_W = $clog2(DESC_DEPTH + 1);
  localparam int unsigned ADDR_W = $clog2(DESC_DEPTH);
  localparam int unsigned LINK_W = $bits(qentry_t);
  localparam int unsigned LINK_HAM_W = (LINK_W <= 26) ? 5 : (LINK_W <= 57) ? 6 : 7;
  localparam int unsigned LINK_CODE_W = LINK_W + LINK_HAM_W + 1;
  localparam int unsigned FLUSH_DEPTH = 2;
  localparam int unsigned ENQ_DEPTH = 2;
  localparam int unsigned QUEUE_SPAN = 2 ** QUEUE_W;

  typedef logic [COUNT_W-1:0] count_t;

  // Tag store status
  logic init_active_q;
  logic reclaim_fire;

  // Queue state
  count_t  [NUM_QUEUES-1:0] queue_count;
  qentry_t [NUM_QUEUES-1:0] queue_head;
  desc_idx_t [NUM_QUEUES-1:0] queue_tail;
  logic    [NUM_QUEUES-1:0] queue_busy;
  logic    [NUM_QUEUES-1:0] queue_down;
  logic    [NUM_QUEUES-1:0] queue_epoch_full;
  logic    [NUM_QUEUES-1:0] queue_hold;

  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      queue_down[q] = core_eqm_port_down[q/NUM_CLASSES];
      queue_hold[q] = queue_busy[q] || queue_epoch_full[q];
    end
  end

  // Queue state as read by a queue number. Every copy is padded with zeros
  // to the 128 values of queue_t, so a number past the last queue reads as
  // an empty, idle queue rather than past the end of the array.
  count_t    [QUEUE_SPAN-1:0] queue_count_padded;
  qentry_t   [QUEUE_SPAN-1:0] queue_head_padded;
  desc_idx_t [QUEUE_SPAN-1:0] queue_tail_padded;
  logic      [QUEUE_SPAN-1:0] queue_busy_padded;

  assign queue_count_padded = $bits(queue_count_padded)'(queue_count);
  assign queue_head_padded  = $bits(queue_head_padded)'(queue_head);
  assign queue_tail_padded  = $bits(queue_tail_padded)'(queue_tail);
  assign queue_busy_padded  = QUEUE_SPAN'(queue_busy);

  // Enqueue input buffer
  logic enq_fifo_full;
  logic enq_fifo_empty;
  logic enq_pop;
  enq_t enq_head;

  // Only full and empty of the small buffers are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(ENQ_DEPTH+1)-1:0] enq_fifo_count;
  wire [$clog2(FLUSH_DEPTH+1)-1:0] flush_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ptl_fifo #(
      .WIDTH($bits(enq_t)),
      .DEPTH(ENQ_DEPTH)
  ) u_enq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (admit_eqm_enq_valid && !enq_fifo_full),
      .push_data(admit_eqm_enq),
      .full     (enq_fifo_full),
      .pop      (enq_pop),
      .pop_data (enq_head),
      .empty    (enq_fifo_empty),
      .count    (enq_fifo_count)
  );

  assign eqm_admit_enq_ready = !enq_fifo_full;

  // Scheduler dequeue
  logic sched_fire;
  queue_t sched_queue;

  // Per-queue flags are formed from the state first, so the late queue
  // number from the scheduler only selects
  logic [NUM_QUEUES-1:0] queue_ready;
  logic [NUM_QUEUES-1:0] queue_single;
  logic [QUEUE_SPAN-1:0] queue_ready_padded;
  logic [QUEUE_SPAN-1:0] queue_single_padded;

  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      queue_ready[q]  = (queue_count[q] != '0) && !queue_hold[q] && !queue_down[q];
      queue_single[q] = (queue_count[q] == count_t'(1));
    end
  end

  assign queue_ready_padded  = QUEUE_SPAN'(queue_ready);
  assign queue_single_padded = QUEUE_SPAN'(queue_single);

  assign sched_queue = sched_eqm_deq_queue;
  assign eqm_sched_deq_ready = queue_ready_padded[sched_queue];
  assign sched_fire = sched_eqm_deq_valid && eqm_sched_deq_ready;

  // Flush pick, two cycles ahead of the flush itself. The arbiter sees the
  // requests of the cycle before, and the flush checks them again when it
  // fires, so a stale pick only costs a cycle.
  logic   [NUM_QUEUES-1:0] flush_request;
  logic   [QUEUE_SPAN-1:0] flush_request_padded;
  logic   [NUM_QUEUES-1:0] flush_request_q;
  logic   [NUM_QUEUES-1:0] flush_grant;
  logic                    flush_pick_valid;
  queue_t                  flush_pick_queue;
  queue_t                  flush_grant_queue;
  logic                    flush_fifo_full;
  logic                    flush_fifo_empty;
  logic                    flush_fire;

  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      flush_request[q] = queue_down[q] && (queue_count[q] != '0) && !queue_hold[q];
    end
  end

  assign flush_request_padded = QUEUE_SPAN'(flush_request);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_request_q <= '0;
    end else begin
      flush_request_q <= flush_request;
    end
  end

  ptl_rr_arb #(
      .N(NUM_QUEUES)
  ) u_flush_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (flush_request_q),
      .advance(1'b1),
      .grant  (flush_grant)
  );

  always_comb begin
    flush_grant_queue = '0;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      if (flush_grant[q]) begin
        flush_grant_queue = queue_t'(q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_pick_valid <= 1'b0;
    end else begin
      flush_pick_valid <= (flush_request_q != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (flush_request_q != '0) begin
      flush_pick_queue <= flush_grant_queue;
    end
  end

  // Put-back to the head. It waits out the tag init, a refill of its queue,
  // any dequeue and an enqueue of an uplink frame's copy, which cannot be
  // held back, and it takes the link RAM ahead of the flush. With another
  // enqueue waiting, put-backs and enqueues take turns, so a burst of
  // put-backs never stalls the copy stage of admission behind it.
  logic   push_fire;
  queue_t push_queue;
  logic   push_needs_ram;
  logic   enq_uplink;
  logic   enq_turn_q;

  assign push_queue = sched_eqm_push_queue;
  assign push_needs_ram = (queue_count_padded[push_queue] != '0);
  assign enq_uplink = !enq_fifo_empty && enq_head.uplink;
  assign eqm_sched_push_ready = !init_active_q && !queue_busy_padded[push_queue] && !sched_fire
                                && !enq_uplink && !(enq_turn_q && !enq_fifo_empty);
  assign push_fire = sched_eqm_push_valid && eqm_sched_push_ready;

  // The scheduler never targets a down port, so it wins over the flush
  assign flush_fire = flush_pick_valid && !sched_fire && !push_fire && !flush_fifo_full
                      && flush_request_padded[flush_pick_queue];

  // One dequeue a cycle
  logic    deq_fire;
  queue_t  deq_queue;
  qentry_t deq_entry;
  logic    deq_needs_ram;

  // Both heads are looked up before the choice between them
  qentry_t sched_entry;
  qentry_t flush_entry;

  assign sched_entry   = queue_head_padded[sched_queue];
  assign flush_entry   = queue_head_padded[flush_pick_queue];
  assign deq_fire      = sched_fire || flush_fire;
  assign deq_queue     = sched_fire ? sched_queue : flush_pick_queue;
  assign deq_entry     = sched_fire ? sched_entry : flush_entry;
  assign deq_needs_ram = sched_fire ? !queue_single_padded[sched_queue]
                                    : !queue_single_padded[flush_pick_queue];

  // Enqueue when it does not meet a dequeue of its own queue
  queue_t enq_queue;
  logic   enq_needs_ram;
  logic   enq_fire;

  assign enq_queue = enq_head.qid;
  assign enq_needs_ram = (queue_count_padded[enq_queue] != '0);
  assign enq_fire = !enq_fifo_empty && !push_fire && !init_active_q
                    && !(deq_fire && (deq_queue == enq_queue));
  assign enq_pop = enq_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_turn_q <= 1'b0;
    end else if (enq_fire) begin
      enq_turn_q <= 1'b0;
    end else if (push_fire && !enq_fifo_empty) begin
      enq_turn_q <= 1'b1;
    end
  end

  // Refill result, written back to the head cache. A refill whose link
  // entries both failed ends the queue at its head.
  logic    refill_valid_s3;
  queue_t  refill_queue_s3;
  qentry_t refill_entry_s3;
  logic    refill_lost_s3;
  logic    [NUM_QUEUES-1:0] queue_refill;
  logic    [NUM_QUEUES-1:0] queue_cut;
  logic    [NUM_QUEUES-1:0] queue_enq;
  logic    [NUM_QUEUES-1:0] queue_push;

  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      queue_refill[q] = refill_valid_s3 && (refill_queue_s3 == queue_t'(q));
      queue_cut[q]    = queue_refill[q] && refill_lost_s3;
      queue_enq[q]    = enq_fire && (enq_queue == queue_t'(q));
      queue_push[q]   = push_fire && (push_queue == queue_t'(q));
    end
  end

  // Queue state updates. An enqueue that meets the cut of its own queue
  // becomes the only entry, because its link write went behind the lost part.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count <= '0;
      queue_busy  <= '0;
    end else begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        if (queue_cut[q]) begin
          queue_count[q] <= queue_enq[q] ? count_t'(1) : '0;
        end else if (deq_fire && (deq_queue == queue_t'(q))) begin
          queue_count[q] <= queue_count[q] - 1'b1;
        end else if (queue_enq[q] || queue_push[q]) begin
          queue_count[q] <= queue_count[q] + 1'b1;
        end

        if (deq_fire && (deq_queue == queue_t'(q)) && deq_needs_ram) begin
          queue_busy[q] <= 1'b1;
        end else if (queue_refill[q]) begin
          queue_busy[q] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      if (queue_enq[q] && (!enq_needs_ram || queue_cut[q])) begin
        queue_head[q] <= enq_head.entry;
      end else if (queue_refill[q] && !refill_lost_s3) begin
        queue_head[q] <= refill_entry_s3;
      end else if (queue_push[q]) begin
        queue_head[q] <= sched_eqm_push_entry;
      end

      if (queue_enq[q]) begin
        queue_tail[q] <= enq_head.entry.desc;
      end else if (queue_push[q] && !push_needs_ram) begin
        queue_tail[q] <= sched_eqm_push_entry.desc;
      end
    end
  end

  // Link RAM commands, a read and a write a cycle. The read is at the head
  // of one queue and the write at the tail of another or at a put-back
  // entry, and a descriptor sits in one queue only, so the two never share
  // an address.
  logic                 ram_read_s1;
  logic    [ADDR_W-1:0] ram_read_addr_s1;
  queue_t               ram_read_queue_s1;
  logic                 ram_write_s1;
  logic    [ADDR_W-1:0] ram_write_addr_s1;
  qentry_t              ram_write_entry_s1;
  logic                 ram_read_s2;
  queue_t               ram_queue_s2;
  logic    [ADDR_W-1:0] ram_addr_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_read_s1  <= 1'b0;
      ram_write_s1 <= 1'b0;
    end else begin
      ram_read_s1  <= deq_fire && deq_needs_ram;
      ram_write_s1 <= (enq_fire && enq_needs_ram) || (push_fire && push_needs_ram);
    end
  end

  always_ff @(posedge clk) begin
    if (deq_fire && deq_needs_ram) begin
      ram_read_addr_s1  <= ADDR_W'(deq_entry.desc);
      ram_read_queue_s1 <= deq_queue;
    end
    if (enq_fire && enq_needs_ram) begin
      ram_write_addr_s1  <= ADDR_W'(queue_tail_padded[enq_queue]);
      ram_write_entry_s1 <= enq_head.entry;
    end else if (push_fire && push_needs_ram) begin
      ram_write_addr_s1  <= ADDR_W'(sched_eqm_push_entry.desc);
      ram_write_entry_s1 <= queue_head_padded[push_queue];
    end
  end

  logic [LINK_CODE_W-1:0] ram_wdata;
  logic [LINK_CODE_W-1:0] ram_rdata;
  logic [LINK_CODE_W-1:0] copy_rdata;

  ptl_secded_enc #(
      .DATA_W(LINK_W)
  ) u_link_enc (
      .data(ram_write_entry_s1),
      .code(ram_wdata)
  );

  // Both link RAMs see every command
  ptl_ram_1r1w #(
      .DEPTH(DESC_DEPTH),
      .WIDTH(LINK_CODE_W)
  ) u_link_ram (
      .clk    (clk),
      .rd_en  (ram_read_s1),
      .rd_addr(ram_read_addr_s1),
      .rd_data(ram_rdata),
      .wr_en  (ram_write_s1),
      .wr_addr(ram_write_addr_s1),
      .wr_data(ram_wdata)
  );

  ptl_ram_1r1w #(
      .DEPTH(DESC_DEPTH),
      .WIDTH(LINK_CODE_W)
  ) u_copy_ram (
      .clk    (clk),
      .rd_en  (ram_read_s1),
      .rd_addr(ram_read_addr_s1),
      .rd_data(copy_rdata),
      .wr_en  (ram_write_s1),
      .wr_addr(ram_write_addr_s1),
      .wr_data(ram_wdata)
  );

  // Read data is registered before the decoders
  logic [LINK_CODE_W-1:0] ram_code_s3;
  logic [LINK_CODE_W-1:0] copy_code_s3;
  logic [     ADDR_W-1:0] ram_addr_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_read_s2     <= 1'b0;
      refill_valid_s3 <= 1'b0;
    end else begin
      ram_read_s2     <= ram_read_s1;
      refill_valid_s3 <= ram_read_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_read_s1) begin
      ram_queue_s2 <= ram_read_queue_s1;
      ram_addr_s2  <= ram_read_addr_s1;
    end
    if (ram_read_s2) begin
      ram_code_s3     <= ram_rdata;
      copy_code_s3    <= copy_rdata;
      refill_queue_s3 <= ram_queue_s2;
      ram_addr_s3     <= ram_addr_s2;
    end
  end

  qentry_t link_first_entry;
  logic    link_first_corrected;
  logic    link_first_fatal;
  qentry_t link_copy_entry;
  logic    link_copy_corrected;
  logic    link_copy_fatal;

  ptl_secded_dec #(
      .DATA_W(LINK_W)
  ) u_link_dec (
      .code     (ram_code_s3),
      .data     (link_first_entry),
      .corrected(link_first_corrected),
      .fatal    (link_first_fatal)
  );

  ptl_secded_dec #(
      .DATA_W(LINK_W)
  ) u_copy_dec (
      .code     (copy_code_s3),
      .data     (link_copy_entry),
      .corrected(link_copy_corrected),
      .fatal    (link_copy_fatal)
  );

  // Copy selection
  logic refill_recovered_s3;

  assign refill_entry_s3     = link_first_fatal ? link_copy_entry : link_first_entry;
  assign refill_recovered_s3 = link_first_fatal && !link_copy_fatal;
  assign refill_lost_s3      = link_first_fatal && link_copy_fatal;

  // Dequeue result to the scheduler
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eqm_sched_entry_valid <= 1'b0;
    end else begin
      eqm_sched_entry_valid <= sched_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_fire) begin
      eqm_sched_entry       <= deq_entry;
      eqm_sched_entry_queue <= sched_queue;
    end
  end

  // Descriptor tags and the sweep behind a cut. A check waits out a refill
  // result, so their events never meet. A put-back holds off the clear
  // drain, so a release in its cycle could find every clear slot taken, and
  // we keep the release out of that cycle.
  release_t  reclaim_release;
  logic      sweep_corrected_event;
  logic      sweep_fatal_event;
  desc_idx_t sweep_desc;

  ptl_eqm_tag #(
      .DESC_DEPTH(DESC_DEPTH)
  ) u_tag (
      .clk            (clk),
      .rst_n          (rst_n),
      .cut            (queue_cut),
      .epoch_full     (queue_epoch_full),
      .set_valid      (enq_fire || push_fire),
      .set_queue      (push_fire ? push_queue : enq_queue),
      .set_entry      (push_fire ? sched_eqm_push_entry : enq_head.entry),
      .clear_valid    (deq_fire),
      .clear_desc     (deq_entry.desc),
      .release_ready  (!deq_fire && !push_fire && !flush_fifo_full),
      .release_valid  (reclaim_fire),
      .release_copy   (reclaim_release),
      .init_busy      (init_active_q),
      .sweep_busy     (eqm_regs_sweep_busy),
      .check_hold     (refill_valid_s3),
      .check_corrected(sweep_corrected_event),
      .check_fatal    (sweep_fatal_event),
      .check_desc     (sweep_desc)
  );

  // Flushed copies
  release_t flush_release;

  always_comb begin
    flush_release         = '0;
    flush_release.desc    = deq_entry.desc;
    flush_release.head    = deq_entry.head;
    flush_release.eg_port = port_t'(deq_queue[QUEUE_W-1:CLASS_W]);
    flush_release.tclass  = deq_queue[CLASS_W-1:0];
    flush_release.cells   = cells_of(deq_entry.len);
    flush_release.flushed = 1'b1;
  end

  ptl_fifo #(
      .WIDTH($bits(release_t)),
      .DEPTH(FLUSH_DEPTH)
  ) u_flush_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (flush_fire || reclaim_fire),
      .push_data(flush_fire ? flush_release : reclaim_release),
      .full     (flush_fifo_full),
      .pop      (egress_eqm_flush_ready && !flush_fifo_empty),
      .pop_data (eqm_egress_flush),
      .empty    (flush_fifo_empty),
      .count    (flush_fifo_count)
  );

  assign eqm_egress_flush_valid = !flush_fifo_empty;

  // Status to the scheduler
  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      eqm_sched_nonempty[q] = (queue_count[q] != '0) && !queue_down[q];
      eqm_sched_head_len[q] = queue_head[q].len;
    end
  end

  assign eqm_sched_busy = queue_hold;

  // Counters and errors. A failure of either copy raises the error, so a
  // copy that went bad while the first one still reads clean is seen too.
  // Tag check results count with the link entries.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eqm_stats_drop_valid    <= 1'b0;
      eqm_stats_ecc_corrected <= 1'b0;
      eqm_stats_ecc_recovered <= 1'b0;
      eqm_stats_ecc_lost      <= 1'b0;
      eqm_irq_err_valid       <= 1'b0;
    end else begin
      eqm_stats_drop_valid <= flush_fire;
      eqm_stats_ecc_corrected <= (refill_valid_s3 && (link_first_corrected || link_copy_corrected))
          || sweep_corrected_event;
      eqm_stats_ecc_recovered <= refill_valid_s3 && refill_recovered_s3;
      eqm_stats_ecc_lost <= refill_valid_s3 && refill_lost_s3;
      eqm_irq_err_valid       <= (refill_valid_s3 && (link_first_fatal || link_copy_fatal))
          || sweep_fatal_event;
    end
  end

  always_ff @(posedge clk) begin
    if (flush_fire) begin
      eqm_stats_drop.reason       <= DROP_PORT_DOWN;
      eqm_stats_drop.port         <= flush_release.eg_port;
      eqm_stats_drop.stream_valid <= 1'b0;
      eqm_stats_drop.stream       <= '0;
    end
    if (refill_valid_s3 && (link_first_fatal || link_copy_fatal)) begin
      eqm_irq_err.kind  <= ERR_QLINK_ECC;
      eqm_irq_err.port  <= port_t'(refill_queue_s3[QUEUE_W-1:CLASS_W]);
      eqm_irq_err.index <= 16'(ram_addr_s3);
    end else if (sweep_fatal_event) begin
      eqm_irq_err.kind  <= ERR_QLINK_ECC;
      eqm_irq_err.port  <= '0;
      eqm_irq_err.index <= 16'(sweep_desc);
    end
  end

endmodule
