// Unit testbench for ptl_eqm
`timescale 1ns / 1ps

module tb;
  import ptl_pkg::*;

  localparam int unsigned DEPTH = NUM_DESC;
  localparam realtime PERIOD = 4ns;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(PERIOD / 2) clk = ~clk;

  // DUT connections
  logic                       enq_valid;
  enq_t                       enq;
  logic                       enq_ready;
  logic                       deq_valid;
  queue_t                     deq_queue;
  logic                       deq_ready;
  logic                       entry_valid;
  qentry_t                    entry;
  queue_t                     entry_queue;
  logic      [NUM_QUEUES-1:0] nonempty;
  len_t      [NUM_QUEUES-1:0] head_len;
  logic      [NUM_QUEUES-1:0] busy;
  logic      [ NUM_PORTS-1:0] port_down;
  logic                       flush_valid;
  release_t                   flush;
  logic                       flush_ready;
  logic                       drop_valid;
  drop_evt_t                  drop;
  logic                       ecc_corrected;
  logic                       ecc_recovered;
  logic                       ecc_lost;
  logic                       err_valid;
  err_evt_t                   err;
  logic                       push_valid;
  queue_t                     push_queue;
  qentry_t                    push_entry;
  logic                       push_ready;
  logic                       sweep_busy;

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

  // Reference model
  qentry_t         model         [NUM_QUEUES] [$];
  bit              desc_busy     [     DEPTH];
  int unsigned     desc_return   [         $];
  longint unsigned desc_return_at[         $];
  longint unsigned cycle = 0;

  // Copies cut off by a double link fault, by descriptor, with their queue.
  // Each must come back exactly once through the flush port.
  typedef struct {
    qentry_t entry;
    queue_t  qid;
  } lost_t;

  lost_t       lost                  [desc_idx_t];
  bit          fired                 [     DEPTH];
  int unsigned reclaim_count = 0;

  qentry_t     expect_entry;
  queue_t      expect_queue;
  bit          expect_pending = 1'b0;

  int unsigned enq_count = 0;
  int unsigned deq_count = 0;
  int unsigned flush_count = 0;
  int unsigned drop_count = 0;
  int unsigned corrected_count = 0;
  int unsigned recovered_count = 0;
  int unsigned lost_count = 0;
  int unsigned err_count = 0;
  int unsigned errors = 0;

  // Copies held back after their dequeue and put back at the head later,
  // newest first, as the scheduler does after a put-back
  qentry_t     held_entry            [$];
  queue_t      held_queue            [$];
  int unsigned hold_percent = 0;
  int unsigned push_percent = 0;
  int unsigned push_count = 0;
  logic        push_taken = 1'b0;
  always @(posedge clk) push_taken <= push_valid && push_ready;

  // Enqueues taken and not yet linked, oldest first. A put-back must not
  // fire while the oldest is a copy of an uplink frame.
  enq_t        enq_waiting           [$];
  int unsigned uplink_percent = 50;
  int unsigned push_wait = 0;
  int unsigned push_wait_max = 0;
  int unsigned push_uplink_waits = 0;
  int unsigned push_ahead_count = 0;

  // Link RAM faults. While injection is on, both RAM outputs are forced from
  // a testbench copy of each read, with two bits flipped for the marked
  // descriptors. The product has no way to do this.
  localparam int unsigned LINK_CODE_W = $bits(qentry_t) + 7;

  typedef logic [LINK_CODE_W-1:0] link_code_t;

  bit         damage_first[DEPTH];
  bit         damage_copy [DEPTH];
  link_code_t first_rdata;
  link_code_t copy_rdata;

  function automatic link_code_t double_flip(input int unsigned address);
    int unsigned low;
    int unsigned high;
    link_code_t  mask;
    low = address % LINK_CODE_W;
    high = (low + 1 + (address / 7) % (LINK_CODE_W - 1)) % LINK_CODE_W;
    mask = '0;
    mask[low] = 1'b1;
    mask[high] = 1'b1;
    return mask;
  endfunction

  always @(posedge clk) begin
    if (dut.u_link_ram.rd_en) begin
      automatic int unsigned address = dut.u_link_ram.rd_addr;
      first_rdata <= dut.u_link_ram.g_flops.mem[address] ^ (damage_first[address] ? double_flip(
          address
      ) : '0);
      copy_rdata <= dut.u_copy_ram.g_flops.mem[address] ^ (damage_copy[address] ? double_flip(
          address + 5
      ) : '0);
    end
  end

  task automatic inject_on();
    force dut.u_link_ram.rd_data = first_rdata;
    force dut.u_copy_ram.rd_data = copy_rdata;
  endtask

  task automatic inject_off();
    release dut.u_link_ram.rd_data;
    release dut.u_copy_ram.rd_data;
    for (int d = 0; d < DEPTH; d++) begin
      damage_first[d] = 1'b0;
      damage_copy[d]  = 1'b0;
    end
  endtask

  // Stimulus controls
  int unsigned enq_percent = 0;
  int unsigned deq_percent = 0;
  int unsigned flush_percent = 100;
  int          only_queue = -1;
  int          avoid_port = -1;
  bit          deq_enable = 1'b0;
  int          deq_limit = -1;
  int          desc_parity = -1;

  // Handshake seen at the last edge, for holding the enqueue payload
  logic        enq_ready_seen = 1'b0;
  always @(posedge clk) enq_ready_seen <= enq_valid && enq_ready;

  function automatic int unsigned popcount_model();
    int unsigned total = 0;
    for (int q = 0; q < NUM_QUEUES; q++) total += model[q].size();
    return total;
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("%0t: %s", $realtime, message);
  endtask

  // A flush taken before the port came back up may still leave the small
  // flush buffer for a few cycles
  localparam int unsigned FLUSH_DRAIN_CYCLES = 8;

  int unsigned up_cycles[NUM_PORTS];

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      up_cycles[p] = port_down[p] ? 0 : up_cycles[p] + 1;
    end
  end

  // Monitor on the clock edge, with the values before the edge
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;


      // Status against the model
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (nonempty[q] && model[q].size() == 0) begin
          fail($sformatf("queue %0d shows non-empty but the model is empty", q));
        end
      end

      // A cut loses every copy of its queue already linked in. A copy
      // enqueued in the cycle of the cut stays.
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (dut.queue_cut[q]) begin
          while (model[q].size() != 0 && fired[model[q][0].desc]) begin
            automatic qentry_t gone = model[q].pop_front();
            lost[gone.desc] = '{entry: gone, qid: queue_t'(q)};
          end
        end
      end
      if (dut.enq_fire) fired[dut.enq_head.entry.desc] = 1'b1;

      if (entry_valid) begin
        if (!expect_pending) begin
          fail("dequeue result without a dequeue");
        end else if (entry !== expect_entry || entry_queue !== expect_queue) begin
          fail($sformatf(
               "queue %0d: got desc %0d len %0d head %0d, expected desc %0d len %0d head %0d",
               expect_queue,
               entry.desc,
               entry.len,
               entry.head,
               expect_entry.desc,
               expect_entry.len,
               expect_entry.head
               ));
        end
        expect_pending = 1'b0;
      end else if (expect_pending) begin
        fail("dequeue result missing");
        expect_pending = 1'b0;
      end

      if (enq_valid && enq_ready) begin
        model[enq.qid].push_back(enq.entry);
        enq_count++;
      end

      // Put-backs against the waiting enqueues
      if (push_valid && enq_waiting.size() != 0 && enq_waiting[0].uplink) push_uplink_waits++;
      if (push_valid && push_ready) begin
        if (enq_waiting.size() != 0 && enq_waiting[0].uplink) begin
          fail($sformatf("put-back to queue %0d ahead of the uplink copy of desc %0d", push_queue,
                         enq_waiting[0].entry.desc));
        end
        if (enq_waiting.size() != 0) push_ahead_count++;
        if (push_wait > push_wait_max) push_wait_max = push_wait;
        push_wait = 0;
      end else if (push_valid) begin
        push_wait++;
      end
      if (dut.enq_fire) begin
        if (enq_waiting.size() == 0) begin
          fail("enqueue linked with none waiting");
        end else begin
          if (dut.enq_head !== enq_waiting[0]) begin
            fail($sformatf("enqueue of desc %0d linked, desc %0d waits first",
                           dut.enq_head.entry.desc, enq_waiting[0].entry.desc));
          end
          void'(enq_waiting.pop_front());
        end
      end
      if (enq_valid && enq_ready) enq_waiting.push_back(enq);

      if (deq_valid) begin
        if (!deq_ready) begin
          fail($sformatf("dequeue of eligible queue %0d refused", deq_queue));
        end else if (model[deq_queue].size() == 0) begin
          fail($sformatf("dequeue of queue %0d that the model holds empty", deq_queue));
        end else begin
          if (head_len[deq_queue] !== model[deq_queue][0].len) begin
            fail($sformatf(
                 "head length of queue %0d is %0d, expected %0d",
                 deq_queue,
                 head_len[deq_queue],
                 model[deq_queue][0].len
                 ));
          end
          expect_entry = model[deq_queue].pop_front();
          fired[expect_entry.desc] = 1'b0;
          expect_queue = deq_queue;
          expect_pending = 1'b1;
          if ($urandom_range(99) < hold_percent) begin
            held_entry.push_back(expect_entry);
            held_queue.push_back(deq_queue);
          end else begin
            desc_return.push_back(expect_entry.desc);
            desc_return_at.push_back(cycle + 8);
          end
          deq_count++;
        end
      end

      if (flush_valid && flush_ready && lost.exists(flush.desc)) begin
        automatic lost_t gone = lost[flush.desc];
        if (flush.head !== gone.entry.head || flush.cells !== cells_of(
                gone.entry.len
            ) || queue_of(
                flush.eg_port, flush.tclass
            ) !== gone.qid || flush.flushed !== 1'b1) begin
          fail($sformatf(
               "release of lost desc %0d: head %0d cells %0d queue %0d, expected %0d %0d %0d",
               flush.desc,
               flush.head,
               flush.cells,
               queue_of(
                   flush.eg_port, flush.tclass
               ),
               gone.entry.head,
               cells_of(
                   gone.entry.len
               ),
               gone.qid
               ));
        end
        lost.delete(flush.desc);
        desc_return.push_back(flush.desc);
        desc_return_at.push_back(cycle + 8);
        reclaim_count++;
      end else if (flush_valid && flush_ready) begin
        automatic queue_t  q = queue_of(flush.eg_port, flush.tclass);
        automatic qentry_t front;
        if (up_cycles[flush.eg_port] > FLUSH_DRAIN_CYCLES) begin
          fail($sformatf("flush of port %0d that is up", flush.eg_port));
        end
        if (model[q].size() == 0) begin
          fail($sformatf("flush from queue %0d that the model holds empty", q));
        end else begin
          front = model[q].pop_front();
          fired[front.desc] = 1'b0;
          if (flush.desc !== front.desc || flush.head !== front.head || flush.cells !== cells_of(
                  front.len
              ) || flush.flushed !== 1'b1) begin
            fail($sformatf(
                 "flush of queue %0d: desc %0d head %0d cells %0d, expected %0d %0d %0d",
                 q,
                 flush.desc,
                 flush.head,
                 flush.cells,
                 front.desc,
                 front.head,
                 cells_of(
                     front.len
                 )
                 ));
          end
          desc_return.push_back(front.desc);
          desc_return_at.push_back(cycle + 8);
        end
        flush_count++;
      end

      if (push_valid && push_ready) begin
        model[push_queue].push_front(push_entry);
        fired[push_entry.desc] = 1'b1;
        push_count++;
      end

      if (drop_valid) begin
        if (drop.reason !== DROP_PORT_DOWN) fail("flush drop with a wrong reason");
        drop_count++;
      end
      if (ecc_corrected) corrected_count++;
      if (ecc_recovered) recovered_count++;
      if (ecc_lost) lost_count++;
      if (err_valid) begin
        if (err.kind !== ERR_QLINK_ECC) fail("wrong error kind");
        err_count++;
      end

    end
  end

  // Driver, a moment after the edge
  always @(posedge clk) begin
    #1;
    // Descriptors come back a few cycles after they leave
    while (desc_return.size() > 0 && desc_return_at[0] <= cycle) begin
      desc_busy[desc_return.pop_front()] = 1'b0;
      void'(desc_return_at.pop_front());
    end

    // Enqueue, held until taken
    if (!enq_valid || enq_ready_seen) begin
      enq_valid = 1'b0;
      if ($urandom_range(99) < enq_percent) begin
        automatic int unsigned d;
        automatic port_t p;
        automatic class_t c;
        do
          d = $urandom_range(DEPTH - 1);
        while (desc_busy[d] || (desc_parity >= 0 && (d % 2) != desc_parity));
        desc_busy[d] = 1'b1;
        if (only_queue >= 0) begin
          enq.qid = queue_t'(only_queue);
        end else begin
          do p = port_t'($urandom_range(NUM_PORTS - 1)); while (int'(p) == avoid_port);
          c = class_t'($urandom_range(NUM_CLASSES - 1));
          // Favour a few queues so that some grow long
          if ($urandom_range(3) == 0) begin
            p = port_t'(4);
            c = class_t'($urandom_range(1));
          end
          enq.qid = queue_of(p, c);
        end
        enq.entry.desc = desc_idx_t'(d);
        enq.entry.len = len_t'($urandom_range(1, MAX_FRAME_BYTES));
        enq.entry.head = cell_t'($urandom());
        enq.uplink = ($urandom_range(99) < uplink_percent);
        enq_valid = 1'b1;
      end
    end

    // Dequeue from an eligible queue, as the scheduler would
    deq_valid = 1'b0;
    if (deq_enable && deq_limit != 0 && $urandom_range(99) < deq_percent) begin
      automatic int candidates[$];
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (nonempty[q] && !busy[q] && (only_queue < 0 || q == only_queue)) candidates.push_back(q);
      end
      if (candidates.size() > 0) begin
        deq_queue = queue_t'(candidates[$urandom_range(candidates.size()-1)]);
        deq_valid = 1'b1;
        if (deq_limit > 0) deq_limit--;
      end
    end

    flush_ready = ($urandom_range(99) < flush_percent);

    // Put-back, held until taken
    if (!push_valid || push_taken) begin
      push_valid = 1'b0;
      if (held_entry.size() > 0 && $urandom_range(99) < push_percent) begin
        push_entry = held_entry.pop_back();
        push_queue = held_queue.pop_back();
        push_valid = 1'b1;
      end
    end
  end

  // Port state changes just after an edge, before the driver picks a queue
  task automatic set_down(input port_mask_t value);
    @(posedge clk);
    #0.5;
    port_down = value;
  endtask

  task automatic run(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
    #2;
  endtask

  // Core reset in mid-traffic. The enqueue held across the reset is taken
  // in the first cycle after it ends.
  task automatic reset_mid();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    for (int q = 0; q < NUM_QUEUES; q++) model[q].delete();
    for (int d = 0; d < DEPTH; d++) begin
      desc_busy[d] = 1'b0;
      fired[d] = 1'b0;
    end
    lost.delete();
    if (enq_valid) desc_busy[enq.entry.desc] = 1'b1;
    desc_return.delete();
    desc_return_at.delete();
    held_entry.delete();
    held_queue.delete();
    enq_waiting.delete();
    push_valid = 1'b0;
    push_wait = 0;
    expect_pending = 1'b0;
    rst_n = 1'b1;
  endtask

  task automatic wait_idle();
    int unsigned guard = 0;
    while ((popcount_model() != 0 || lost.size() != 0 || sweep_busy || enq_valid || expect_pending
            || push_valid || held_entry.size() != 0) && guard < 200000) begin
      @(posedge clk);
      #2;
      guard++;
    end
    if (guard >= 200000) fail("queues did not drain");
  endtask

  initial begin
    enq_valid = 1'b0;
    deq_valid = 1'b0;
    deq_queue = '0;
    enq = '0;
    push_valid = 1'b0;
    push_queue = '0;
    push_entry = '0;
    flush_ready = 1'b1;
    port_down = '0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Random traffic on every queue, with put-backs to the heads
    enq_percent  = 70;
    deq_percent  = 50;
    deq_enable   = 1'b1;
    hold_percent = 10;
    push_percent = 30;
    run(10000);
    reset_mid();
    run(10000);
    enq_percent = 40;
    deq_percent = 90;
    run(20000);
    hold_percent = 0;
    push_percent = 100;
    while (held_entry.size() != 0 || push_valid) run(1);
    push_percent = 0;
    if (push_count < 1000) fail($sformatf("only %0d put-backs", push_count));

    // Port-down flush while traffic goes on elsewhere
    enq_percent = 60;
    deq_percent = 40;
    set_down(port_mask_t'((1 << 2) | (1 << 9)));
    run(3000);
    avoid_port = 2;
    flush_percent = 70;
    run(200);
    begin
      automatic int held = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        held += model[queue_of(2, c)].size();
        if (model[queue_of(2, c)].size() != 0) begin
          $display("class %0d: model %0d, count %0d busy %0d enq_valid %0d queue %0d", c,
                   model[queue_of(2, c)].size(), dut.queue_count[queue_of(2, c)],
                   dut.queue_busy[queue_of(2, c)], enq_valid, enq.qid);
        end
      end
      // Enqueues to port 9 continue, so only port 2 must be empty now
      if (held != 0) fail($sformatf("%0d copies of port 2 left after the flush", held));
    end
    set_down('0);
    avoid_port = -1;
    flush_percent = 100;
    run(2000);
    if (flush_count == 0 || flush_count != drop_count) begin
      fail($sformatf("flushes %0d, port-down drops %0d", flush_count, drop_count));
    end

    // Drain
    enq_percent = 0;
    deq_percent = 100;
    wait_idle();
    run(10);

    // Back-to-back dequeues of one queue
    begin
      automatic longint unsigned start;
      automatic int unsigned start_count;
      deq_enable  = 1'b0;
      only_queue  = 17;
      enq_percent = 100;
      while (model[17].size() < 200) @(posedge clk);
      enq_percent = 0;
      run(4);
      if (enq_count < 200) fail("enqueue count");
      start = cycle;
      start_count = deq_count;
      deq_enable = 1'b1;
      deq_percent = 100;
      wait_idle();
      if ((cycle - start) > 4 * (deq_count - start_count) + 10) begin
        fail($sformatf(
             "%0d dequeues of one queue took %0d cycles", deq_count - start_count, cycle - start));
      end
      $display("one queue: %0d dequeues in %0d cycles", deq_count - start_count, cycle - start);
    end

    // Enqueue at one a cycle
    begin
      automatic longint unsigned start;
      automatic int unsigned start_count = enq_count;
      deq_enable = 1'b0;
      only_queue = -1;
      enq_percent = 100;
      start = cycle;
      while (enq_count - start_count < 500) @(posedge clk);
      enq_percent = 0;
      if ((cycle - start) > 505) fail($sformatf("500 enqueues took %0d cycles", cycle - start));
      deq_enable  = 1'b1;
      deq_percent = 100;
      wait_idle();
    end

    // Enqueue at one a cycle while a port-down flush clears a tag every
    // cycle, with every descriptor even. The enqueue must not wait for the
    // clears of the flush.
    begin
      automatic longint unsigned start;
      automatic int unsigned start_count;
      automatic int unsigned flushed_before;
      deq_enable  = 1'b0;
      desc_parity = 0;
      for (int q = queue_of(2, 0); q <= queue_of(3, NUM_CLASSES - 1); q++) begin
        only_queue  = q;
        enq_percent = 100;
        while (model[q].size() < 60) @(posedge clk);
        enq_percent = 0;
        run(4);
      end
      only_queue = queue_of(5, 0);
      flushed_before = flush_count;
      set_down(port_mask_t'((1 << 2) | (1 << 3)));
      enq_percent = 100;
      start_count = enq_count;
      start = cycle;
      while (enq_count - start_count < 500) @(posedge clk);
      enq_percent = 0;
      if (flush_count - flushed_before < 200)
        fail($sformatf("only %0d copies flushed beside the enqueues", flush_count - flushed_before));
      if ((cycle - start) > 505)
        fail($sformatf("500 enqueues beside a flush took %0d cycles", cycle - start));
      $display("flush: 500 enqueues in %0d cycles beside %0d flushed copies", cycle - start,
               flush_count - flushed_before);
      for (int q = queue_of(2, 0); q <= queue_of(3, NUM_CLASSES - 1); q++)
        while (model[q].size() != 0) @(posedge clk);
      set_down('0);
      run(2000);
      desc_parity = -1;
      deq_enable  = 1'b1;
      deq_percent = 100;
      wait_idle();
      only_queue = -1;
    end

    // Queue link SECDED: one flip is corrected, two in the first RAM are
    // reported and the second RAM keeps the queue whole
    begin
      automatic desc_idx_t first;
      deq_enable  = 1'b0;
      only_queue  = 5;
      enq_percent = 100;
      while (model[5].size() < 4) @(posedge clk);
      enq_percent = 0;
      run(4);
      first = model[5][0].desc;
      dut.u_link_ram.g_flops.mem[first][3] = ~dut.u_link_ram.g_flops.mem[first][3];
      first = model[5][1].desc;
      dut.u_link_ram.g_flops.mem[first][0] = ~dut.u_link_ram.g_flops.mem[first][0];
      dut.u_link_ram.g_flops.mem[first][9] = ~dut.u_link_ram.g_flops.mem[first][9];
      deq_enable = 1'b1;
      deq_percent = 100;
      wait_idle();
      run(10);
      if (corrected_count != 1) fail($sformatf("corrected %0d, expected 1", corrected_count));
      if (err_count != 1) fail($sformatf("uncorrectable %0d, expected 1", err_count));
      if (recovered_count != 1) fail($sformatf("recovered %0d, expected 1", recovered_count));
    end

    // Double-bit errors in every first link entry of a queue of 203 copies.
    // Every copy must still leave in order, first by dequeue and then again
    // by the port-down flush.
    for (int pass = 0; pass < 2; pass++) begin
      automatic queue_t      target = queue_of(3, 6);
      automatic int unsigned err_before = err_count;
      automatic int unsigned recovered_before = recovered_count;
      automatic int unsigned flush_before = flush_count;
      automatic int unsigned deq_before = deq_count;
      automatic int unsigned length;
      deq_enable  = 1'b0;
      only_queue  = int'(target);
      enq_percent = 100;
      while (model[target].size() < 203) @(posedge clk);
      enq_percent = 0;
      run(4);
      length = model[target].size();
      for (int i = 0; i < length; i++) damage_first[model[target][i].desc] = 1'b1;
      inject_on();
      if (pass == 0) begin
        deq_enable  = 1'b1;
        deq_percent = 100;
      end else begin
        flush_percent = 100;
        set_down(port_mask_t'(1 << 3));
      end
      wait_idle();
      run(10);
      inject_off();
      set_down('0);
      if (pass == 0 && deq_count - deq_before != length) begin
        fail($sformatf(
             "%0d dequeues past the damaged links, expected %0d", deq_count - deq_before, length));
      end
      if (pass == 1 && flush_count - flush_before != length) begin
        fail($sformatf(
             "%0d flushes past the damaged links, expected %0d", flush_count - flush_before, length
             ));
      end
      if (recovered_count - recovered_before != length - 1 ||
          err_count - err_before != length - 1) begin
        fail($sformatf(
             "pass %0d: recovered %0d, errors %0d, expected %0d each",
             pass,
             recovered_count - recovered_before,
             err_count - err_before,
             length - 1
             ));
      end
      if (lost_count != 0) fail("queue cut while the second copy was good");
      $display("damaged first links, pass %0d: %0d copies, %0d recovered", pass, length,
               recovered_count - recovered_before);
    end

    // A bad second copy behind a clean first one is reported and changes
    // nothing. Both copies of one link failing end the queue at that copy,
    // and new enqueues start it again.
    begin
      automatic queue_t target = queue_of(7, 2);
      automatic int unsigned err_before = err_count;
      automatic int unsigned recovered_before = recovered_count;
      automatic int unsigned behind;
      deq_enable  = 1'b0;
      only_queue  = int'(target);
      enq_percent = 100;
      while (model[target].size() < 6) @(posedge clk);
      enq_percent = 0;
      run(4);
      behind = model[target].size() - 3;
      damage_copy[model[target][0].desc] = 1'b1;
      damage_first[model[target][2].desc] = 1'b1;
      damage_copy[model[target][2].desc] = 1'b1;
      inject_on();
      deq_limit   = 3;
      deq_enable  = 1'b1;
      deq_percent = 100;
      run(30);
      deq_enable = 1'b0;
      inject_off();
      if (lost_count != 1 || err_count - err_before != 2 || recovered_count != recovered_before) begin
        fail($sformatf(
             "bad second copies: lost %0d, errors %0d, recovered %0d",
             lost_count,
             err_count - err_before,
             recovered_count - recovered_before
             ));
      end
      if (dut.queue_count[target] != 0 || nonempty[target]) begin
        fail($sformatf(
             "queue still holds %0d after both link copies failed", dut.queue_count[target]));
      end
      // The copies behind the failed link come back through the sweep
      if (lost.size() != behind) begin
        fail($sformatf("%0d copies lost at the cut, expected %0d", lost.size(), behind));
      end
      if (!sweep_busy) fail("no tag sweep after the cut");
      enq_percent = 100;
      while (model[target].size() < 5) @(posedge clk);
      enq_percent = 0;
      run(4);
      deq_limit   = -1;
      deq_enable  = 1'b1;
      deq_percent = 100;
      wait_idle();
      only_queue = -1;
      if (reclaim_count != behind) begin
        fail($sformatf("%0d lost copies released, expected %0d", reclaim_count, behind));
      end
    end

    // Double faults in mid-traffic on all queues, with put-backs. Both link
    // words of a copy well inside a busy queue are damaged, and the copies
    // behind it must all come back once, while every other copy keeps its
    // order.
    begin
      automatic int unsigned faults = 0;
      automatic bit damaged[NUM_QUEUES];
      automatic int unsigned lost_before = lost_count;
      automatic int unsigned reclaim_before = reclaim_count;
      automatic int unsigned err_before = err_count;
      automatic int unsigned push_before = push_count;
      enq_percent  = 60;
      deq_percent  = 30;
      deq_enable   = 1'b1;
      only_queue   = -1;
      hold_percent = 60;
      push_percent = 60;
      while (faults < 6) begin
        run(400);
        for (int q = 0; q < NUM_QUEUES && faults < 6; q++) begin
          if (model[q].size() >= 6 && fired[model[q][4].desc] && !dut.queue_busy[q] &&
              !damaged[q]) begin
            automatic desc_idx_t d = model[q][2].desc;
            dut.u_link_ram.g_flops.mem[d][1]  = ~dut.u_link_ram.g_flops.mem[d][1];
            dut.u_link_ram.g_flops.mem[d][7]  = ~dut.u_link_ram.g_flops.mem[d][7];
            dut.u_copy_ram.g_flops.mem[d][2]  = ~dut.u_copy_ram.g_flops.mem[d][2];
            dut.u_copy_ram.g_flops.mem[d][11] = ~dut.u_copy_ram.g_flops.mem[d][11];
            faults++;
            damaged[q] = 1'b1;
            break;
          end
        end
      end
      run(3000);
      enq_percent  = 0;
      deq_percent  = 100;
      hold_percent = 0;
      push_percent = 100;
      wait_idle();
      push_percent = 0;
      run(10);
      $display("mid-traffic double faults: %0d cuts, %0d copies released, %0d put back",
               lost_count - lost_before, reclaim_count - reclaim_before, push_count - push_before);
      if (push_count - push_before < 100) begin
        fail($sformatf("only %0d put-backs among the faults", push_count - push_before));
      end
      if (lost_count - lost_before != faults || err_count - err_before != faults) begin
        fail($sformatf(
             "%0d double faults: lost %0d, errors %0d",
             faults,
             lost_count - lost_before,
             err_count - err_before
             ));
      end
      if (reclaim_count - reclaim_before < 3 * faults) begin
        fail($sformatf(
             "only %0d copies released after %0d cuts", reclaim_count - reclaim_before, faults));
      end
      for (int d = 0; d < DEPTH; d++) begin
        if (desc_busy[d]) fail($sformatf("descriptor %0d never came back", d));
      end
    end

    // Tag check during a sweep: a double-bit error in a free descriptor's tag
    // is reported with its index and releases nothing
    begin
      automatic queue_t target = queue_of(6, 1);
      automatic int unsigned err_before = err_count;
      automatic int unsigned reclaim_before = reclaim_count;
      automatic desc_idx_t d;
      automatic int unsigned behind;
      deq_enable  = 1'b0;
      only_queue  = int'(target);
      enq_percent = 100;
      while (model[target].size() < 5) @(posedge clk);
      enq_percent = 0;
      run(4);
      behind = model[target].size() - 2;
      d = model[target][1].desc;
      dut.u_link_ram.g_flops.mem[d][3] = ~dut.u_link_ram.g_flops.mem[d][3];
      dut.u_link_ram.g_flops.mem[d][4] = ~dut.u_link_ram.g_flops.mem[d][4];
      dut.u_copy_ram.g_flops.mem[d][5] = ~dut.u_copy_ram.g_flops.mem[d][5];
      dut.u_copy_ram.g_flops.mem[d][6] = ~dut.u_copy_ram.g_flops.mem[d][6];
      begin
        automatic int unsigned spot = 0;
        while (desc_busy[spot]) spot++;
        d = desc_idx_t'(spot);
      end
      dut.u_tag.u_tag_ram.g_flops.mem[d][0] = ~dut.u_tag.u_tag_ram.g_flops.mem[d][0];
      dut.u_tag.u_tag_ram.g_flops.mem[d][5] = ~dut.u_tag.u_tag_ram.g_flops.mem[d][5];
      deq_enable = 1'b1;
      deq_percent = 100;
      wait_idle();
      only_queue = -1;
      if (err_count - err_before != 2) begin
        fail($sformatf("tag fault: %0d errors, expected the cut and the tag", err_count - err_before
             ));
      end
      if (err.index != 16'(d)) fail($sformatf("tag error index %0d, expected %0d", err.index, d));
      if (reclaim_count - reclaim_before != behind) begin
        fail($sformatf(
             "tag fault: %0d released, expected %0d", reclaim_count - reclaim_before, behind));
      end
    end

    // A put-back behind another put-back, then a cut right behind the first.
    // Copies 0 and 1 are dequeued, held and pushed back in reverse order, so
    // the queue reads 0, 1, 2 and on again with 1 linked behind 0. Both link
    // words of 0 are then damaged, and its dequeue cuts the queue. The sweep
    // must release 1 and every copy behind it exactly once.
    begin
      automatic queue_t target = queue_of(1, 4);
      automatic int unsigned reclaim_before = reclaim_count;
      automatic int unsigned lost_before = lost_count;
      automatic int unsigned push_before = push_count;
      automatic int unsigned behind;
      automatic desc_idx_t first;
      automatic desc_idx_t second;
      deq_enable  = 1'b0;
      only_queue  = int'(target);
      enq_percent = 100;
      while (model[target].size() < 6) @(posedge clk);
      enq_percent = 0;
      run(4);
      first  = model[target][0].desc;
      second = model[target][1].desc;
      behind = model[target].size() - 1;

      hold_percent = 100;
      deq_limit    = 2;
      deq_enable   = 1'b1;
      deq_percent  = 100;
      while (deq_limit != 0) run(1);
      deq_enable = 1'b0;
      run(10);
      hold_percent = 0;
      push_percent = 100;
      while (held_entry.size() != 0 || push_valid) run(1);
      push_percent = 0;
      run(4);
      if (model[target][0].desc != first || model[target][1].desc != second ||
          push_count - push_before != 2) begin
        fail("put-backs did not return to the head in order");
      end

      dut.u_link_ram.g_flops.mem[first][1]  = ~dut.u_link_ram.g_flops.mem[first][1];
      dut.u_link_ram.g_flops.mem[first][7]  = ~dut.u_link_ram.g_flops.mem[first][7];
      dut.u_copy_ram.g_flops.mem[first][2]  = ~dut.u_copy_ram.g_flops.mem[first][2];
      dut.u_copy_ram.g_flops.mem[first][11] = ~dut.u_copy_ram.g_flops.mem[first][11];
      deq_limit  = 1;
      deq_enable = 1'b1;
      while (deq_limit != 0) run(1);
      deq_enable = 1'b0;
      run(6);
      if (lost_count - lost_before != 1) fail("no cut after the put-back's link failed");
      if (lost.size() != behind || !lost.exists(second)) begin
        fail($sformatf(
             "%0d copies lost behind the put-back, expected %0d with desc %0d",
             lost.size(),
             behind,
             second
             ));
      end
      wait_idle();
      run(10);
      deq_limit  = -1;
      only_queue = -1;
      if (reclaim_count - reclaim_before != behind) begin
        fail($sformatf(
             "put-back cut: %0d released, expected %0d", reclaim_count - reclaim_before, behind));
      end
      for (int d = 0; d < DEPTH; d++) begin
        if (desc_busy[d]) fail($sformatf("descriptor %0d never came back", d));
      end
      $display("put-back cut: %0d copies behind the put-back released", behind);
    end

    // Put-backs against uplink copies. Most enqueues are copies of uplink
    // frames, and put-backs must wait for the gaps between them. The first
    // pass has a few other enqueues, which give way to put-backs, and the
    // second only uplink copies at a higher rate.
    for (int pass = 0; pass < 2; pass++) begin
      automatic int unsigned push_before = push_count;
      automatic int unsigned waits_before = push_uplink_waits;
      automatic int unsigned ahead_before = push_ahead_count;
      automatic int unsigned deq_before = deq_count;
      automatic int unsigned guard = 0;
      only_queue     = -1;
      uplink_percent = (pass == 0) ? 80 : 100;
      enq_percent    = (pass == 0) ? 60 : 85;
      deq_percent    = 50;
      deq_enable     = 1'b1;
      hold_percent   = 30;
      push_percent   = 100;
      push_wait_max  = 0;
      run(6000);
      enq_percent  = 0;
      hold_percent = 0;
      while ((held_entry.size() != 0 || push_valid) && guard < 20000) begin
        run(1);
        guard++;
      end
      if (guard >= 20000) fail($sformatf("%0d put-backs still held", held_entry.size()));
      deq_percent = 100;
      wait_idle();
      push_percent   = 0;
      uplink_percent = 50;
      run(10);
      $display("uplink pass %0d: %0d put back, %0d dequeued, %0d cycles behind uplink copies",
               pass, push_count - push_before, deq_count - deq_before,
               push_uplink_waits - waits_before);
      $display("uplink pass %0d: %0d put-backs ahead of other enqueues, longest wait %0d cycles",
               pass, push_ahead_count - ahead_before, push_wait_max);
      if (push_count - push_before < 500) begin
        fail($sformatf("only %0d put-backs against uplink copies", push_count - push_before));
      end
      if (push_uplink_waits - waits_before < 100) begin
        fail($sformatf("put-backs waited behind uplink copies for only %0d cycles",
                       push_uplink_waits - waits_before));
      end
      if (pass == 0 && push_ahead_count == ahead_before) begin
        fail("no put-back went ahead of a waiting enqueue");
      end
      if (push_wait_max > 200) begin
        fail($sformatf("a put-back waited %0d cycles", push_wait_max));
      end
      for (int d = 0; d < DEPTH; d++) begin
        if (desc_busy[d]) fail($sformatf("descriptor %0d never came back", d));
      end
    end

    if (errors == 0 && deq_count > 10000 && flush_count > 100) begin
      $display("enqueued %0d, dequeued %0d, put back %0d, flushed %0d", enq_count, deq_count,
               push_count, flush_count);
      $display("PASS tb_eqm");
    end else begin
      $error("tb_eqm failed: %0d errors, %0d dequeues, %0d flushes", errors, deq_count,
             flush_count);
    end
    $finish;
  end

endmodule
