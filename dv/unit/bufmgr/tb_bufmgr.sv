`timescale 1ns / 1ps
// Buffer manager unit testbench

`define FAIL(text) begin failures++; $error text; end

module tb;
  import ptl_pkg::*;
  import ptl_bufmgr_pkg::*;

  parameter int unsigned NUM_CELLS = 256;
  parameter int unsigned NUM_DESC = 128;
  parameter int unsigned FRAMES = 600;

  localparam int unsigned CONTEXTS = 3;
  localparam int unsigned POOL_TARGET = 4;
  localparam int unsigned MAX_FANOUT = 4;
  localparam int unsigned INIT_COUNT = (NUM_CELLS > NUM_DESC) ? NUM_CELLS : NUM_DESC;
  localparam int unsigned LONG_FRAMES = 6;
  localparam int unsigned SHORT_FRAMES = 30;

  typedef struct {
    cell_t            head;
    logic [GEN_W-1:0] gen;
    int unsigned      cells;
    port_t            in_port;
    class_t           tclass;
  } frame_t;

  typedef struct {
    desc_idx_t   desc;
    cell_t       head;
    int unsigned cells;
    int unsigned frame_id;
  } copy_t;

  typedef struct {
    cell_t                idx;
    ctx_t                 tag;
    logic [CELL_BITS-1:0] data;
    cell_t                next;
    logic                 check_next;
    logic [1:0]           flip_beat0;
    logic [1:0]           flip_beat1;
  } read_t;

  typedef struct {
    logic             active;
    logic             has_spare;
    cell_t            spare;
    cell_t            head;
    int unsigned      cells;
    int unsigned      done;
    logic [GEN_W-1:0] gen;
    logic             leak;
  } context_t;

  int unsigned failures = 0;
  int unsigned epoch = 0;
  int unsigned cycle = 0;
  int unsigned release_stalls = 0;
  int unsigned walk_idle = 0;
  int unsigned sweep_start = 0;
  int unsigned sweep_seen = 0;
  int unsigned sweep_longest = 0;
  int unsigned sweeps;
  int unsigned burst_cells;
  int unsigned burst_copies;
  int unsigned burst_start;
  int unsigned burst_cycles;
  int unsigned free_before;
  int unsigned stalled_frames = 0;
  int unsigned early_releases = 0;
  logic        ref_done             [NUM_CELLS];
  int unsigned burst_bound;
  int          last_copy            [NUM_CELLS];
  int unsigned walk_full_cycles = 0;

  // Clock and reset
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;

  always #1.5625 clk = !clk;

  // Design ports
  logic                 bufmgr_ingress_cell_valid;
  cell_t                bufmgr_ingress_cell;
  logic                 ingress_bufmgr_cell_pop;
  logic                 filler_pop = 1'b0;
  logic                 drain_pop = 1'b0;
  logic                 ingress_bufmgr_spare_valid = 1'b0;
  cell_t                ingress_bufmgr_spare = '0;
  logic                 bufmgr_ingress_spare_ready;
  logic                 ingress_bufmgr_cellwr_valid = 1'b0;
  cell_wr_t             ingress_bufmgr_cellwr = '0;
  logic                 bufmgr_ingress_cellwr_ready;
  logic                 bufmgr_ingress_init_done;
  logic                 bufmgr_admit_desc_valid;
  desc_idx_t            bufmgr_admit_desc;
  logic                 admit_bufmgr_desc_pop = 1'b0;
  logic                 admit_bufmgr_descwr_valid = 1'b0;
  desc_idx_t            admit_bufmgr_descwr_idx = '0;
  desc_t                admit_bufmgr_descwr = '0;
  logic                 bufmgr_admit_descwr_ready;
  logic                 admit_bufmgr_ref_valid = 1'b0;
  ref_set_t             admit_bufmgr_ref = '0;
  logic                 bufmgr_admit_ref_ready;
  logic                 bufmgr_admit_freed_valid;
  freed_t               bufmgr_admit_freed;
  logic      [CELL_W:0] bufmgr_admit_free_cells;
  logic      [DESC_W:0] bufmgr_admit_free_desc;
  logic                 egress_bufmgr_descrd_valid = 1'b0;
  desc_idx_t            egress_bufmgr_descrd_idx = '0;
  ctx_t                 egress_bufmgr_descrd_tag = '0;
  logic                 bufmgr_egress_descrd_ready;
  logic                 bufmgr_egress_desc_valid;
  desc_t                bufmgr_egress_desc;
  ctx_t                 bufmgr_egress_desc_tag;
  logic                 bufmgr_egress_desc_fatal;
  logic                 egress_bufmgr_cellrd_valid = 1'b0;
  cell_rd_t             egress_bufmgr_cellrd = '0;
  logic                 bufmgr_egress_cellrd_ready;
  logic                 bufmgr_egress_cellrsp_valid;
  cell_rsp_t            bufmgr_egress_cellrsp;
  logic                 egress_bufmgr_release_valid = 1'b0;
  release_t             egress_bufmgr_release = '0;
  logic                 bufmgr_egress_release_ready;
  logic                 regs_bufmgr_audit_enable = 1'b1;
  logic      [    15:0] regs_bufmgr_audit_gap = '0;
  logic                 bufmgr_irq_err_valid;
  err_evt_t             bufmgr_irq_err;
  logic      [    31:0] bufmgr_regs_ecc_corrected;
  logic      [    31:0] bufmgr_regs_ecc_fatal;
  logic      [    31:0] bufmgr_regs_leak_cells;
  logic      [    31:0] bufmgr_regs_audit_sweeps;

  ptl_bufmgr #(
      .NUM_CELLS(NUM_CELLS),
      .NUM_DESC (NUM_DESC)
  ) dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .bufmgr_ingress_cell_valid  (bufmgr_ingress_cell_valid),
      .bufmgr_ingress_cell        (bufmgr_ingress_cell),
      .ingress_bufmgr_cell_pop    (ingress_bufmgr_cell_pop),
      .ingress_bufmgr_spare_valid (ingress_bufmgr_spare_valid),
      .ingress_bufmgr_spare       (ingress_bufmgr_spare),
      .bufmgr_ingress_spare_ready (bufmgr_ingress_spare_ready),
      .ingress_bufmgr_cellwr_valid(ingress_bufmgr_cellwr_valid),
      .ingress_bufmgr_cellwr      (ingress_bufmgr_cellwr),
      .bufmgr_ingress_cellwr_ready(bufmgr_ingress_cellwr_ready),
      .bufmgr_ingress_init_done   (bufmgr_ingress_init_done),
      .bufmgr_admit_desc_valid    (bufmgr_admit_desc_valid),
      .bufmgr_admit_desc          (bufmgr_admit_desc),
      .admit_bufmgr_desc_pop      (admit_bufmgr_desc_pop),
      .admit_bufmgr_descwr_valid  (admit_bufmgr_descwr_valid),
      .admit_bufmgr_descwr_idx    (admit_bufmgr_descwr_idx),
      .admit_bufmgr_descwr        (admit_bufmgr_descwr),
      .bufmgr_admit_descwr_ready  (bufmgr_admit_descwr_ready),
      .admit_bufmgr_ref_valid     (admit_bufmgr_ref_valid),
      .admit_bufmgr_ref           (admit_bufmgr_ref),
      .bufmgr_admit_ref_ready     (bufmgr_admit_ref_ready),
      .bufmgr_admit_freed_valid   (bufmgr_admit_freed_valid),
      .bufmgr_admit_freed         (bufmgr_admit_freed),
      .bufmgr_admit_free_cells    (bufmgr_admit_free_cells),
      .bufmgr_admit_free_desc     (bufmgr_admit_free_desc),
      .egress_bufmgr_descrd_valid (egress_bufmgr_descrd_valid),
      .egress_bufmgr_descrd_idx   (egress_bufmgr_descrd_idx),
      .egress_bufmgr_descrd_tag   (egress_bufmgr_descrd_tag),
      .bufmgr_egress_descrd_ready (bufmgr_egress_descrd_ready),
      .bufmgr_egress_desc_valid   (bufmgr_egress_desc_valid),
      .bufmgr_egress_desc         (bufmgr_egress_desc),
      .bufmgr_egress_desc_tag     (bufmgr_egress_desc_tag),
      .bufmgr_egress_desc_fatal   (bufmgr_egress_desc_fatal),
      .egress_bufmgr_cellrd_valid (egress_bufmgr_cellrd_valid),
      .egress_bufmgr_cellrd       (egress_bufmgr_cellrd),
      .bufmgr_egress_cellrd_ready (bufmgr_egress_cellrd_ready),
      .bufmgr_egress_cellrsp_valid(bufmgr_egress_cellrsp_valid),
      .bufmgr_egress_cellrsp      (bufmgr_egress_cellrsp),
      .egress_bufmgr_release_valid(egress_bufmgr_release_valid),
      .egress_bufmgr_release      (egress_bufmgr_release),
      .bufmgr_egress_release_ready(bufmgr_egress_release_ready),
      .regs_bufmgr_audit_enable   (regs_bufmgr_audit_enable),
      .regs_bufmgr_audit_gap      (regs_bufmgr_audit_gap),
      .bufmgr_irq_err_valid       (bufmgr_irq_err_valid),
      .bufmgr_irq_err             (bufmgr_irq_err),
      .bufmgr_regs_ecc_corrected  (bufmgr_regs_ecc_corrected),
      .bufmgr_regs_ecc_fatal      (bufmgr_regs_ecc_fatal),
      .bufmgr_regs_leak_cells     (bufmgr_regs_leak_cells),
      .bufmgr_regs_audit_sweeps   (bufmgr_regs_audit_sweeps)
  );

  bind ptl_bufmgr ptl_bufmgr_chk #(
      .NUM_CELLS(NUM_CELLS),
      .NUM_DESC (NUM_DESC)
  ) u_chk (.*);

  // Cycle count, releases ahead of their count, and walk and sweep activity
  initial begin
    for (int unsigned k = 0; k < NUM_CELLS; k++) ref_done[k] = 1'b0;
    forever begin
      @(posedge clk);
      cycle++;
      if (egress_bufmgr_release_valid && bufmgr_egress_release_ready) begin
        if (!ref_done[egress_bufmgr_release.head]) early_releases++;
      end
      if (admit_bufmgr_ref_valid && bufmgr_admit_ref_ready) begin
        ref_done[admit_bufmgr_ref.head] = 1'b1;
      end
      if (egress_bufmgr_release_valid && !bufmgr_egress_release_ready) release_stalls++;
      if (!dut.walk_busy) walk_idle++;
      if (dut.u_walk.walk_frame_slots == 0) walk_full_cycles++;
      if (!rst_n || !bufmgr_ingress_init_done) begin
        sweep_start = cycle;
        sweep_seen  = bufmgr_regs_audit_sweeps;
      end else if (bufmgr_regs_audit_sweeps != sweep_seen) begin
        if (cycle - sweep_start > sweep_longest) sweep_longest = cycle - sweep_start;
        sweep_start = cycle;
        sweep_seen  = bufmgr_regs_audit_sweeps;
      end
      if (ingress_bufmgr_cellwr_valid && bufmgr_ingress_cellwr_ready &&
          ingress_bufmgr_cellwr.idx == ingress_bufmgr_cellwr.head) begin
        ref_done[ingress_bufmgr_cellwr.idx] = 1'b0;
      end
    end
  end

  // Model state
  logic        [CELL_BITS-1:0] cell_data              [NUM_CELLS];
  cell_t                       cell_next              [NUM_CELLS];
  desc_t                       desc_model             [ NUM_DESC];
  logic                        cell_lost              [NUM_CELLS];
  cell_t                       pool                   [        $];
  cell_t                       spare_returns          [        $];
  frame_t                      commits                [        $];
  copy_t                       copies                 [        $];
  read_t                       reads                  [        $];
  err_evt_t                    errors                 [        $];
  context_t                    contexts               [ CONTEXTS];
  int unsigned                 frames_to_start;
  int unsigned                 frame_count;
  int unsigned                 frames_freed_cells;
  int unsigned                 cells_read;
  logic                        traffic_on;
  logic                        hold_spares;
  logic                        leak_next_frame;
  logic                        pool_drain;
  logic                        small_frames;
  int unsigned                 planned_cells          [        $];
  logic                        single_copy;
  desc_idx_t                   desc_fatal_reads       [        $];
  logic                        admit_busy = 1'b0;
  logic                        egress_busy = 1'b0;
  logic                        egress_hold;
  int unsigned                 leak_head;
  int unsigned                 lost_count;

  // Fault plans, each taken by the next matching access
  logic        [          1:0] plan_cell_flips;
  logic                        plan_cell_beat;
  logic                        plan_cell_armed;
  logic        [          1:0] plan_desc_flips;
  logic                        plan_desc_armed;
  int unsigned                 plan_link_cell;
  logic                        plan_link_armed;
  logic                        plan_fetch_armed;
  int unsigned                 plan_frame_head;
  logic                        plan_frame_armed;
  logic        [          1:0] descrd_flips = '0;
  logic        [          1:0] cellrd_flips0 = '0;
  logic        [          1:0] cellrd_flips1 = '0;
  int unsigned                 link_hits;
  int unsigned                 fetch_hits;
  int unsigned                 frame_hits;
  logic        [          1:0] plan_list_flips;
  logic                        plan_list_armed = 1'b0;
  int unsigned                 list_hits = 0;

  function automatic logic [CELL_BITS-1:0] random_cell();
    logic [CELL_BITS-1:0] value;
    for (int k = 0; k < CELL_BITS / 32; k++) begin
      value[k*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic int unsigned pick_cells();
    int unsigned roll;
    if (planned_cells.size() > 0) return planned_cells.pop_front();
    if (small_frames) return $urandom_range(1, 4);
    roll = $urandom_range(0, 99);
    if (roll < 40) return 1;
    if (roll < 70) return 2;
    if (roll < 90) return $urandom_range(3, 6);
    return $urandom_range(7, 24);
  endfunction

  // Two distinct bit positions within one 72-bit lane
  function automatic logic [BEAT_CODE_W-1:0] lane_mask(input int unsigned flips);
    logic [BEAT_CODE_W-1:0] mask;
    int unsigned lane;
    int unsigned first;
    int unsigned second;
    mask = '0;
    lane = $urandom_range(0, LANES_PER_BEAT - 1);
    first = $urandom_range(0, LANE_CODE_W - 1);
    second = (first + $urandom_range(1, LANE_CODE_W - 1)) % LANE_CODE_W;
    mask[lane*LANE_CODE_W+first] = 1'b1;
    if (flips > 1) mask[lane*LANE_CODE_W+second] = 1'b1;
    return mask;
  endfunction

  // Free cells for ingress
  assign ingress_bufmgr_cell_pop = filler_pop || drain_pop;

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n) begin
        if (filler_pop && bufmgr_ingress_cell_valid) begin
          pool.push_back(bufmgr_ingress_cell);
        end
        filler_pop <= bufmgr_ingress_cell_valid && !filler_pop && !pool_drain &&
            (pool.size() < POOL_TARGET) && ($urandom_range(
            0, 3
        ) != 0);
      end else begin
        filler_pop <= 1'b0;
      end
    end
  end

  // Spare returns
  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        ingress_bufmgr_spare_valid <= 1'b0;
      end else begin
        if (ingress_bufmgr_spare_valid && bufmgr_ingress_spare_ready) begin
          ingress_bufmgr_spare_valid <= 1'b0;
          void'(spare_returns.pop_front());
        end else if (!ingress_bufmgr_spare_valid && spare_returns.size() > 0) begin
          ingress_bufmgr_spare_valid <= 1'b1;
          ingress_bufmgr_spare       <= spare_returns[0];
        end
      end
    end
  end

  // Cell writer: contexts build frames cell by cell, interleaved
  task automatic start_write(input int unsigned c);
    cell_wr_t write;
    cell_t    next;
    next                 = pool.pop_front();
    write                = '0;
    write.idx            = contexts[c].spare;
    write.next           = next;
    write.head           = contexts[c].head;
    write.gen            = contexts[c].gen;
    write.first          = (contexts[c].done == 0) && !contexts[c].leak;
    write.last           = (contexts[c].done == contexts[c].cells - 1);
    write.express        = 1'b0;
    write.data           = random_cell();
    cell_data[write.idx] = write.data;
    cell_next[write.idx] = next;
    ingress_bufmgr_cellwr_valid <= 1'b1;
    ingress_bufmgr_cellwr       <= write;
  endtask

  int unsigned write_context;

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        ingress_bufmgr_cellwr_valid <= 1'b0;
      end else begin
        if (ingress_bufmgr_cellwr_valid && bufmgr_ingress_cellwr_ready) begin
          ingress_bufmgr_cellwr_valid <= 1'b0;
          contexts[write_context].spare = ingress_bufmgr_cellwr.next;
          contexts[write_context].done++;
          if (contexts[write_context].done == contexts[write_context].cells) begin
            contexts[write_context].active = 1'b0;
            if (!contexts[write_context].leak) begin
              commits.push_back('{head: contexts[write_context].head,
                                gen: contexts[write_context].gen,
                                cells: contexts[write_context].cells,
                                in_port: port_t'($urandom_range(0, NUM_PORTS - 1)),
                                tclass: class_t'($urandom_range(0, NUM_CLASSES - 1))});
            end
            contexts[write_context].leak = 1'b0;
          end
        end else if (!ingress_bufmgr_cellwr_valid && traffic_on) begin
          write_context = $urandom_range(0, CONTEXTS - 1);
          if (!contexts[write_context].has_spare) begin
            if (pool.size() > 0 && !pool_drain) begin
              contexts[write_context].spare     = pool.pop_front();
              contexts[write_context].has_spare = 1'b1;
            end
          end else if (!contexts[write_context].active) begin
            if (frames_to_start > 0 && commits.size() < 8) begin
              frames_to_start--;
              contexts[write_context].active = 1'b1;
              contexts[write_context].head   = contexts[write_context].spare;
              contexts[write_context].cells  = pick_cells();
              contexts[write_context].done   = 0;
              contexts[write_context].gen++;
              if (leak_next_frame) begin
                leak_next_frame               = 1'b0;
                contexts[write_context].leak  = 1'b1;
                contexts[write_context].cells = 3;
                leak_head                     = contexts[write_context].spare;
              end
            end else if (!hold_spares && $urandom_range(0, 63) == 0) begin
              spare_returns.push_back(contexts[write_context].spare);
              contexts[write_context].has_spare = 1'b0;
            end
          end else if (pool.size() > 0) begin
            start_write(write_context);
          end
        end
      end
    end
  end

  // Admission: descriptors, copies and the reference count
  initial begin
    frame_t      frame;
    int unsigned fanout;
    desc_idx_t   desc;
    desc_t       value;
    int unsigned item_epoch;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        admit_bufmgr_desc_pop     <= 1'b0;
        admit_bufmgr_descwr_valid <= 1'b0;
        admit_bufmgr_ref_valid    <= 1'b0;
      end else if (commits.size() > 0) begin : admit_item
        item_epoch = epoch;
        admit_busy = 1'b1;
        frame = commits.pop_front();
        fanout = ($urandom_range(0, 9) == 0) ? 0 : $urandom_range(1, MAX_FANOUT);
        if (single_copy) fanout = 1;
        for (int unsigned k = 0; k < fanout; k++) begin
          while (!bufmgr_admit_desc_valid) begin
            @(posedge clk);
            if (!rst_n || epoch != item_epoch) disable admit_item;
          end
          desc = bufmgr_admit_desc;
          admit_bufmgr_desc_pop <= 1'b1;
          @(posedge clk);
          admit_bufmgr_desc_pop <= 1'b0;
          if (!rst_n || epoch != item_epoch) disable admit_item;
          value = {$urandom, $urandom, $urandom, $urandom};
          value.head = frame.head;
          value.in_port = frame.in_port;
          value.tclass = frame.tclass;
          desc_model[desc] = value;
          admit_bufmgr_descwr_valid <= 1'b1;
          admit_bufmgr_descwr_idx   <= desc;
          admit_bufmgr_descwr       <= value;
          do begin
            @(posedge clk);
            if (!rst_n || epoch != item_epoch) disable admit_item;
          end while (!bufmgr_admit_descwr_ready);
          admit_bufmgr_descwr_valid <= 1'b0;
          copies.push_back('{desc: desc, head: frame.head, cells: frame.cells,
                           frame_id: frame_count});
        end
        repeat ($urandom_range(
            0, 6
        )) begin
          @(posedge clk);
          if (!rst_n || epoch != item_epoch) disable admit_item;
        end
        admit_bufmgr_ref_valid <= 1'b1;
        admit_bufmgr_ref <= '{
            head: frame.head,
            count: REFCNT_W'(fanout),
            cells: CELL_CNT_W'(frame.cells),
            in_port: frame.in_port,
            tclass: frame.tclass
        };
        do begin
          @(posedge clk);
          if (!rst_n || epoch != item_epoch) disable admit_item;
        end while (!bufmgr_admit_ref_ready);
        admit_bufmgr_ref_valid <= 1'b0;
        frame_count++;
      end
      admit_busy = 1'b0;
    end
  end

  // Egress: read the descriptor, every cell, then release the copy
  initial begin
    copy_t             copy;
    int unsigned       pick;
    cell_t             read_cell;
    read_t             read;
    ctx_t              tag;
    logic        [1:0] desc_flips;
    int unsigned       item_epoch;
    tag = '0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        egress_bufmgr_descrd_valid  <= 1'b0;
        egress_bufmgr_cellrd_valid  <= 1'b0;
        egress_bufmgr_release_valid <= 1'b0;
      end else if (copies.size() > 0 && !egress_hold) begin : egress_item
        item_epoch = epoch;
        egress_busy = 1'b1;
        pick = $urandom_range(0, copies.size() - 1);
        copy = copies[pick];
        copies.delete(pick);
        tag++;

        // Descriptor
        // Descriptor 0 is passed over, so that an error event naming it
        // cannot match by chance
        desc_flips = 2'd0;
        if (plan_desc_armed && copy.desc != '0) begin
          plan_desc_armed = 1'b0;
          desc_flips = plan_desc_flips;
          if (desc_flips == 2) desc_fatal_reads.push_back(copy.desc);
        end
        egress_bufmgr_descrd_valid <= 1'b1;
        descrd_flips               <= desc_flips;
        egress_bufmgr_descrd_idx   <= copy.desc;
        egress_bufmgr_descrd_tag   <= tag;
        do begin
          @(posedge clk);
          if (!rst_n || epoch != item_epoch) disable egress_item;
        end while (!bufmgr_egress_descrd_ready);
        egress_bufmgr_descrd_valid <= 1'b0;
        do begin
          @(posedge clk);
          if (!rst_n || epoch != item_epoch) disable egress_item;
        end while (!bufmgr_egress_desc_valid);
        if (bufmgr_egress_desc_tag != tag) begin
          `FAIL(("descriptor tag %0d, expected %0d", bufmgr_egress_desc_tag, tag));
        end
        if (bufmgr_egress_desc_fatal != (desc_flips == 2)) begin
          `FAIL(
              ("descriptor %0d fatal %0b with %0d flips", copy.desc, bufmgr_egress_desc_fatal,
                 desc_flips));
        end
        if (desc_flips != 2 && bufmgr_egress_desc != desc_model[copy.desc]) begin
          `FAIL(
              ("descriptor %0d read %h, expected %h", copy.desc, bufmgr_egress_desc,
                 desc_model[copy.desc]));
        end

        // Cells, using the head and chain of the copy
        read_cell = copy.head;
        for (int unsigned k = 0; k < copy.cells; k++) begin
          read            = '{default: '0};
          read.idx        = read_cell;
          read.tag        = tag;
          read.data       = cell_data[read_cell];
          read.next       = cell_next[read_cell];
          read.check_next = 1'b1;
          if (plan_cell_armed) begin
            plan_cell_armed = 1'b0;
            if (plan_cell_beat) read.flip_beat1 = plan_cell_flips;
            else read.flip_beat0 = plan_cell_flips;
          end
          egress_bufmgr_cellrd_valid <= 1'b1;
          cellrd_flips0              <= read.flip_beat0;
          cellrd_flips1              <= read.flip_beat1;
          egress_bufmgr_cellrd       <= '{idx: read_cell, tag: tag, express: 1'b0};
          do begin
            @(posedge clk);
            if (!rst_n || epoch != item_epoch) disable egress_item;
          end while (!bufmgr_egress_cellrd_ready);
          reads.push_back(read);
          read_cell = cell_next[read_cell];

          // Valid stays up between back-to-back reads, so it is assigned once
          // per time step
          if (k == copy.cells - 1) begin
            egress_bufmgr_cellrd_valid <= 1'b0;
          end else if ($urandom_range(0, 3) == 0) begin
            egress_bufmgr_cellrd_valid <= 1'b0;
            @(posedge clk);
            if (!rst_n || epoch != item_epoch) disable egress_item;
          end
        end

        // Release
        egress_bufmgr_release_valid <= 1'b1;
        egress_bufmgr_release <= '{
            desc: copy.desc,
            head: copy.head,
            eg_port: '0,
            tclass: '0,
            cells: CELL_CNT_W'(copy.cells),
            flushed: 1'b0
        };
        do begin
          @(posedge clk);
          if (!rst_n || epoch != item_epoch) disable egress_item;
        end while (!bufmgr_egress_release_ready);
        egress_bufmgr_release_valid <= 1'b0;
      end
      egress_busy = 1'b0;
    end
  end

  // Cell responses against the data written
  initial begin
    read_t read;
    forever begin
      @(posedge clk);
      if (rst_n && bufmgr_egress_cellrsp_valid) begin
        if (reads.size() == 0) begin
          `FAIL(("cell response with no read outstanding"));
        end else begin
          read = reads[0];
          if (bufmgr_egress_cellrsp.tag != read.tag) begin
            `FAIL(
                ("cell %0d response tag %0d, expected %0d", read.idx,
                   bufmgr_egress_cellrsp.tag, read.tag));
          end
          if (!bufmgr_egress_cellrsp.beat) begin
            if (read.flip_beat0 != 2 && bufmgr_egress_cellrsp.data != read.data[0+:BEAT_BITS]) begin
              `FAIL(("cell %0d beat 0 data mismatch", read.idx));
            end
            if (bufmgr_egress_cellrsp.next != read.next) begin
              `FAIL(
                  ("cell %0d next %0d, expected %0d", read.idx, bufmgr_egress_cellrsp.next,
                     read.next));
            end
            if (bufmgr_egress_cellrsp.ecc_corrected != (read.flip_beat0 == 1) ||
                bufmgr_egress_cellrsp.ecc_fatal != (read.flip_beat0 == 2)) begin
              `FAIL(
                  ("cell %0d beat 0 check flags %0b %0b with %0d flips", read.idx,
                     bufmgr_egress_cellrsp.ecc_corrected, bufmgr_egress_cellrsp.ecc_fatal,
                     read.flip_beat0));
            end
          end else begin
            if (read.flip_beat1 != 2 &&
                bufmgr_egress_cellrsp.data != read.data[BEAT_BITS+:BEAT_BITS]) begin
              `FAIL(("cell %0d beat 1 data mismatch", read.idx));
            end
            if (bufmgr_egress_cellrsp.ecc_corrected != (read.flip_beat1 == 1) ||
                bufmgr_egress_cellrsp.ecc_fatal != (read.flip_beat1 == 2)) begin
              `FAIL(
                  ("cell %0d beat 1 check flags %0b %0b with %0d flips", read.idx,
                     bufmgr_egress_cellrsp.ecc_corrected, bufmgr_egress_cellrsp.ecc_fatal,
                     read.flip_beat1));
            end
            void'(reads.pop_front());
            cells_read++;
          end
        end
      end
    end
  end

  // Error events and freed reports
  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && bufmgr_irq_err_valid) begin
        errors.push_back(bufmgr_irq_err);
      end
      if (rst_n && bufmgr_admit_freed_valid) begin
        frames_freed_cells += bufmgr_admit_freed.cells;
      end
    end
  end

  // Fault injection on RAM outputs, timed from the accepted request
  logic [BEAT_CODE_W+CELL_CODE_W-1:0] forced_bank0;
  logic [BEAT_CODE_W-1:0] forced_bank1;
  logic [2*LANE_CODE_W-1:0] forced_desc;
  logic [CELL_CODE_W-1:0] forced_link;
  logic [BEAT_CODE_W+CELL_CODE_W-1:0] forced_fetch;
  logic [FRAME_CODE_W-1:0] forced_frame;
  logic [CELL_CODE_W-1:0] forced_list;
  cell_t walk_cell;

  task automatic flip_bank(input logic bank, input logic [BEAT_CODE_W-1:0] mask);
    #0.2;
    if (!bank) begin
      forced_bank0 = dut.u_cellram.bank0_rdata ^ {{CELL_CODE_W{1'b0}}, mask};
      force dut.u_cellram.bank0_rdata = forced_bank0;
    end else begin
      forced_bank1 = dut.u_cellram.bank1_rdata ^ mask;
      force dut.u_cellram.bank1_rdata = forced_bank1;
    end
    @(posedge clk);
    #0.2;
    if (!bank) release dut.u_cellram.bank0_rdata;
    else release dut.u_cellram.bank1_rdata;
  endtask

  task automatic inject_cell(input logic [1:0] flips0, input logic [1:0] flips1);
    @(posedge clk);
    if (flips0 != 0) flip_bank(1'b0, lane_mask(flips0));
    else @(posedge clk);
    if (flips1 != 0) flip_bank(1'b1, lane_mask(flips1));
  endtask

  task automatic inject_desc(input logic [1:0] flips);
    logic        [2*LANE_CODE_W-1:0] mask;
    int unsigned                     first;
    int unsigned                     lane;
    mask = '0;
    lane = $urandom_range(0, 1);
    first = $urandom_range(0, LANE_CODE_W - 1);
    mask[lane*LANE_CODE_W+first] = 1'b1;
    if (flips > 1) begin
      mask[lane*LANE_CODE_W+(first+$urandom_range(1, LANE_CODE_W-1))%LANE_CODE_W] = 1'b1;
    end
    #0.2;
    forced_desc = dut.u_desc.desc_rdata ^ mask;
    force dut.u_desc.desc_rdata = forced_desc;
    @(posedge clk);
    #0.2;
    release dut.u_desc.desc_rdata;
  endtask

  // Faults follow the accepted requests, the walk and the frame pipeline

  initial begin
    link_hits  = 0;
    fetch_hits = 0;
    frame_hits = 0;
    forever begin
      @(posedge clk);
      if (egress_bufmgr_descrd_valid && bufmgr_egress_descrd_ready && descrd_flips != 0) begin
        fork
          inject_desc(descrd_flips);
        join_none
      end
      if (egress_bufmgr_cellrd_valid && bufmgr_egress_cellrd_ready &&
          (cellrd_flips0 != 0 || cellrd_flips1 != 0)) begin
        fork
          inject_cell(cellrd_flips0, cellrd_flips1);
        join_none
      end
      if (plan_list_armed && dut.u_freelist.read_issue) begin
        plan_list_armed = 1'b0;
        list_hits++;
        fork
          begin
            #0.2;
            if (plan_list_flips == 2) begin
              walk_cell = dut.u_freelist.ram_rdata[CELL_W-1:0];
              cell_lost[walk_cell] = 1'b1;
              lost_count++;
              forced_list = dut.u_freelist.ram_rdata ^ {{(CELL_CODE_W - 2) {1'b0}}, 2'b11};
            end else begin
              forced_list = dut.u_freelist.ram_rdata ^ {1'b1, {(CELL_CODE_W - 1) {1'b0}}};
            end
            force dut.u_freelist.ram_rdata = forced_list;
            @(posedge clk);
            #0.2;
            release dut.u_freelist.ram_rdata;
          end
        join_none
      end
      if (plan_link_armed && dut.u_walk.link_read && dut.u_walk.state_q == 3'd1 &&
          dut.u_walk.remaining_q >= 3) begin
        plan_link_armed = 1'b0;
        link_hits++;
        fork
          begin
            #0.2;
            forced_link = dut.u_walk.link_rdata ^ {{(CELL_CODE_W - 2) {1'b0}}, 2'b11};
            force dut.u_walk.link_rdata = forced_link;
            @(posedge clk);
            #0.2;
            release dut.u_walk.link_rdata;
          end
        join_none
      end
      if (plan_fetch_armed && dut.u_walk.walk_cellram_fetch_valid &&
          dut.u_walk.cellram_walk_fetch_ready) begin
        plan_fetch_armed = 1'b0;
        fetch_hits++;
        fork
          begin
            @(posedge clk);
            #0.2;
            forced_fetch = dut.u_cellram.bank0_rdata ^
                {2'b11, {(BEAT_CODE_W + CELL_CODE_W - 2) {1'b0}}};
            force dut.u_cellram.bank0_rdata = forced_fetch;
            @(posedge clk);
            #0.2;
            release dut.u_cellram.bank0_rdata;
          end
        join_none
      end
    end
  end

  // A frame state fault is aimed at a count set that reads the RAM rather
  // than the bypass. It goes on the registered read word and is released
  // before the next edge, because a forced RAM output stays forced past its
  // release in some simulators and then spoils the next read as well.
  initial begin
    cell_t lost_cell;
    forever begin
      @(posedge clk);
      #0.2;
      if (plan_frame_armed && dut.u_frame.stage_c_valid_q && dut.u_frame.stage_c_q.op == FOP_REF
          && !dut.u_frame.bypass && dut.u_frame.stage_c_q.cells >= 2) begin
        plan_frame_armed = 1'b0;
        frame_hits++;
        lost_cell = dut.u_frame.stage_c_q.head;
        for (int unsigned k = 0; k < dut.u_frame.stage_c_q.cells; k++) begin
          cell_lost[lost_cell] = 1'b1;
          lost_count++;
          lost_cell = cell_next[lost_cell];
        end
        forced_frame = dut.u_frame.frame_raw_q ^ {{(FRAME_CODE_W - 2) {1'b0}}, 2'b11};
        force dut.u_frame.frame_raw_q = forced_frame;
        #2.7;
        release dut.u_frame.frame_raw_q;
      end
    end
  end

  // Scenario helpers
  task automatic run_frames(input int unsigned count);
    frames_to_start = count;
    traffic_on = 1'b1;
    while (frames_to_start > 0) @(posedge clk);
  endtask

  task automatic wait_quiet();
    int unsigned guard;
    guard = 0;
    while (guard < 200000) begin
      @(posedge clk);
      guard++;
      if (commits.size() == 0 && copies.size() == 0 && reads.size() == 0 && !admit_busy &&
          !egress_busy &&
          !admit_bufmgr_ref_valid && !egress_bufmgr_release_valid && !ingress_bufmgr_cellwr_valid
          && !dut.walk_busy && !contexts[0].active && !contexts[1].active &&
          !contexts[2].active) begin
        break;
      end
    end
    if (guard >= 200000) $fatal(1, "traffic did not drain");
    repeat (40) @(posedge clk);
  endtask

  task automatic return_spares();
    traffic_on = 1'b0;
    @(posedge clk);
    pool_drain = 1'b1;
    repeat (4) @(posedge clk);
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      if (contexts[c].has_spare) begin
        spare_returns.push_back(contexts[c].spare);
        contexts[c].has_spare = 1'b0;
      end
    end
    while (pool.size() > 0) spare_returns.push_back(pool.pop_front());
    while (spare_returns.size() > 0 || ingress_bufmgr_spare_valid) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  // Every cell and descriptor must be free, and each cell listed exactly once
  task automatic check_all_free(input string where);
    logic        seen   [NUM_CELLS];
    int unsigned taken;
    int unsigned idle;
    cell_t       drained[        $];
    if (int'(bufmgr_admit_free_cells) != int'(NUM_CELLS - lost_count)) begin
      `FAIL(
          ("%s: %0d free cells, expected %0d", where, bufmgr_admit_free_cells,
             NUM_CELLS - lost_count));
      for (int unsigned k = 0; k < NUM_CELLS; k++) begin
        if (dut.u_chk.cell_state[k] != 1 && !cell_lost[k]) begin
          $display("%s: cell %0d held, state %0d", where, k, dut.u_chk.cell_state[k]);
        end
      end
    end
    if (int'(bufmgr_admit_free_desc) != int'(NUM_DESC)) begin
      `FAIL(("%s: %0d free descriptors, expected %0d", where, bufmgr_admit_free_desc, NUM_DESC));
    end
    for (int unsigned k = 0; k < NUM_CELLS; k++) seen[k] = 1'b0;
    taken = 0;
    idle  = 0;

    // Take every cell off the list, then give them all back as spares
    while (taken < NUM_CELLS - lost_count && idle < 64) begin
      @(posedge clk);
      idle++;
      if (drain_pop && bufmgr_ingress_cell_valid) begin
        if (seen[bufmgr_ingress_cell] || cell_lost[bufmgr_ingress_cell]) begin
          `FAIL(("%s: cell %0d listed twice or quarantined", where, bufmgr_ingress_cell));
        end
        seen[bufmgr_ingress_cell] = 1'b1;
        drained.push_back(bufmgr_ingress_cell);
        taken++;
        idle = 0;
      end
      drain_pop <= bufmgr_ingress_cell_valid && !drain_pop;
    end
    drain_pop <= 1'b0;
    if (taken != NUM_CELLS - lost_count) begin
      `FAIL(("%s: %0d cells on the free list, expected %0d", where, taken, NUM_CELLS - lost_count));
    end
    @(posedge clk);
    if (drain_pop && bufmgr_ingress_cell_valid) drained.push_back(bufmgr_ingress_cell);
    while (drained.size() > 0) spare_returns.push_back(drained.pop_front());
    while (spare_returns.size() > 0 || ingress_bufmgr_spare_valid) @(posedge clk);
    repeat (20) @(posedge clk);
    pool_drain = 1'b0;
    $display("%s: %0d cells free, %0d lost to check failures", where, taken, lost_count);
  endtask

  task automatic expect_errors(input err_kind_e kind, input int unsigned count, input string where);
    int unsigned found;
    found = 0;
    foreach (errors[k]) if (errors[k].kind == kind) found++;
    if (found != count) begin
      `FAIL(("%s: %0d error events of kind %s, expected %0d", where, found, kind.name(), count));
    end
  endtask

  task automatic clear_model();
    pool.delete();
    spare_returns.delete();
    commits.delete();
    copies.delete();
    reads.delete();
    errors.delete();
    planned_cells.delete();
    desc_fatal_reads.delete();
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      contexts[c] = '{default: '0};
    end
    for (int unsigned k = 0; k < NUM_CELLS; k++) cell_lost[k] = 1'b0;
    frames_to_start = 0;
    lost_count      = 0;
    small_frames    = 1'b0;
    single_copy     = 1'b0;
    egress_hold     = 1'b0;
    traffic_on      = 1'b0;
    pool_drain      = 1'b0;
  endtask

  task automatic wait_init(input string where);
    int unsigned cycles;
    cycles = 0;
    while (!bufmgr_ingress_init_done) begin
      @(posedge clk);
      cycles++;
      if (cycles > INIT_COUNT + 100) $fatal(1, "%s: init sweep did not end", where);
    end
    if (cycles < INIT_COUNT) `FAIL(("%s: init sweep took %0d cycles", where, cycles));
  endtask

  // Wait until three sweeps in a row find no new leak
  task automatic wait_leaks_settled();
    int unsigned last;
    int unsigned calm;
    calm = 0;
    while (calm < 3) begin
      last   = bufmgr_regs_leak_cells;
      sweeps = bufmgr_regs_audit_sweeps;
      while (bufmgr_regs_audit_sweeps == sweeps) @(posedge clk);
      repeat (20) @(posedge clk);
      calm = (bufmgr_regs_leak_cells == last) ? calm + 1 : 0;
    end
  endtask

  // Scenarios
  int unsigned leaks_before;

  initial begin
    clear_model();
    hold_spares        = 1'b0;
    leak_next_frame    = 1'b0;
    plan_cell_armed    = 1'b0;
    plan_desc_armed    = 1'b0;
    plan_link_armed    = 1'b0;
    plan_fetch_armed   = 1'b0;
    plan_frame_armed   = 1'b0;
    frame_count        = 0;
    cells_read         = 0;
    frames_freed_cells = 0;

    repeat (5) @(posedge clk);
    #0.7 rst_n = 1'b1;
    wait_init("init");

    // Random traffic with random fan-out
    run_frames(FRAMES);
    wait_quiet();
    return_spares();
    check_all_free("random");
    if (errors.size() != 0) `FAIL(("random: %0d unexpected error events", errors.size()));

    // Single-bit errors are corrected
    for (int unsigned k = 0; k < 4; k++) begin
      plan_cell_flips = 2'd1;
      plan_cell_beat  = k[0];
      plan_cell_armed = 1'b1;
      plan_desc_flips = 2'd1;
      plan_desc_armed = 1'b1;
      run_frames(6);
      wait_quiet();
    end
    if (errors.size() != 0) `FAIL(("single: %0d unexpected error events", errors.size()));
    if (bufmgr_regs_ecc_corrected < 8)
      `FAIL(("single: %0d corrections", bufmgr_regs_ecc_corrected));

    // Free list entries: one flip is corrected, two lose the cell with an error
    for (int unsigned k = 1; k <= 2; k++) begin
      plan_list_flips = k[1:0];
      plan_list_armed = 1'b1;
      run_frames(10);
      wait_quiet();
      if (list_hits != k) `FAIL(("free list fault %0d was not applied", k));
    end
    expect_errors(ERR_LINK_ECC, 1, "list");
    errors.delete();

    // Double-bit cell and descriptor errors are flagged, and cells still return
    for (int unsigned k = 0; k < 2; k++) begin
      plan_cell_flips = 2'd2;
      plan_cell_beat  = k[0];
      plan_cell_armed = 1'b1;
      plan_desc_flips = 2'd2;
      plan_desc_armed = 1'b1;
      run_frames(6);
      wait_quiet();
    end
    expect_errors(ERR_CELL_ECC, 2, "double");
    expect_errors(ERR_DESC_ECC, 2, "double");
    foreach (errors[k]) begin
      if (errors[k].kind == ERR_DESC_ECC) begin
        if (desc_fatal_reads.size() == 0) begin
          `FAIL(("double: descriptor error event %0d with no read", errors[k].index));
        end else if (errors[k].index != 16'(desc_fatal_reads[0])) begin
          `FAIL(
              ("double: descriptor error event names %0d, the read was of %0d", errors[k].index,
                 desc_fatal_reads[0]));
          void'(desc_fatal_reads.pop_front());
        end else begin
          void'(desc_fatal_reads.pop_front());
        end
      end
    end
    return_spares();
    check_all_free("double");
    errors.delete();

    // A link entry failing its check falls back to the pointer in the cell RAM,
    // and a chain broken in both leaves its tail to the audit
    for (int unsigned k = 0; k < 2; k++) begin
      link_hits        = 0;
      plan_link_armed  = 1'b1;
      plan_fetch_armed = (k == 1);
      frames_to_start  = 1000;
      traffic_on       = 1'b1;
      while (link_hits == 0) @(posedge clk);
      frames_to_start = 0;
      wait_quiet();
    end
    if (fetch_hits != 1) `FAIL(("fetch fault was not applied"));
    wait_leaks_settled();
    expect_errors(ERR_LINK_ECC, 3, "link");
    leaks_before = 0;
    foreach (errors[k]) if (errors[k].kind == ERR_LEAK) leaks_before++;
    if (leaks_before < 2) `FAIL(("link: broken chain left %0d leak reports", leaks_before));
    return_spares();
    check_all_free("link");
    errors.delete();

    // A frame state double error quarantines the frame
    frame_hits       = 0;
    plan_frame_armed = 1'b1;
    frames_to_start  = 1000;
    traffic_on       = 1'b1;
    while (frame_hits == 0) @(posedge clk);
    frames_to_start = 0;
    wait_quiet();
    expect_errors(ERR_FRAME_ECC, 1, "quarantine");
    sweeps = bufmgr_regs_audit_sweeps;
    while (bufmgr_regs_audit_sweeps < sweeps + 3) @(posedge clk);
    expect_errors(ERR_LEAK, 0, "quarantine");
    return_spares();
    check_all_free("quarantine");
    errors.delete();

    // A frame written without its first-cell mark is leaked and recovered
    leaks_before    = bufmgr_regs_leak_cells;
    leak_next_frame = 1'b1;
    run_frames(1);
    wait_quiet();
    sweeps = bufmgr_regs_audit_sweeps;
    while (bufmgr_regs_audit_sweeps < sweeps + 3) @(posedge clk);
    repeat (100) @(posedge clk);
    expect_errors(ERR_LEAK, 3, "leak");
    if (bufmgr_regs_leak_cells != leaks_before + 3) begin
      `FAIL(("leak: %0d cells counted", bufmgr_regs_leak_cells - leaks_before));
    end
    return_spares();
    check_all_free("leak");
    errors.delete();

    // An owner word that fails its check is skipped and reported with its
    // cell, in every sweep until it is written again
    begin
      automatic int unsigned owner_cell = 7;
      automatic int unsigned owner_found = 0;
      dut.u_frame.u_owner.g_flops.mem[owner_cell][0] = ~dut.u_frame.u_owner.g_flops.mem[owner_cell][0];
      dut.u_frame.u_owner.g_flops.mem[owner_cell][3] = ~dut.u_frame.u_owner.g_flops.mem[owner_cell][3];
      sweeps = bufmgr_regs_audit_sweeps;
      while (bufmgr_regs_audit_sweeps < sweeps + 2) @(posedge clk);
      dut.u_frame.u_owner.g_flops.mem[owner_cell][0] = ~dut.u_frame.u_owner.g_flops.mem[owner_cell][0];
      dut.u_frame.u_owner.g_flops.mem[owner_cell][3] = ~dut.u_frame.u_owner.g_flops.mem[owner_cell][3];
      repeat (100) @(posedge clk);
      foreach (errors[k]) begin
        if (errors[k].kind != ERR_OWNER_ECC) begin
          `FAIL(("owner: unexpected error event of kind %s", errors[k].kind.name()));
        end else if (errors[k].index != 16'(owner_cell)) begin
          `FAIL(
              ("owner: error event names cell %0d, the damaged one is %0d", errors[k].index,
                 owner_cell));
        end else begin
          owner_found++;
        end
      end
      if (owner_found == 0) `FAIL(("owner: no error event for the damaged owner word"));
      return_spares();
      check_all_free("owner");
      errors.delete();
    end

    // Spares held through idle gaps longer than two sweeps are never taken
    hold_spares = 1'b1;
    for (int unsigned k = 0; k < 3; k++) begin
      run_frames(20);
      wait_quiet();
      traffic_on = 1'b0;
      sweeps = bufmgr_regs_audit_sweeps;
      while (bufmgr_regs_audit_sweeps < sweeps + 3) @(posedge clk);
    end
    expect_errors(ERR_LEAK, 0, "spare");

    // Frames stalled part-written for three sweeps are never taken
    for (int unsigned k = 0; k < 3; k++) begin
      frames_to_start = 1000;
      traffic_on      = 1'b1;
      repeat ($urandom_range(100, 300)) @(posedge clk);
      while (!(contexts[0].active || contexts[1].active || contexts[2].active)) @(posedge clk);
      traffic_on = 1'b0;
      sweeps = bufmgr_regs_audit_sweeps;
      while (bufmgr_regs_audit_sweeps < sweeps + 3) @(posedge clk);
      stalled_frames += int'(contexts[0].active) + int'(contexts[1].active) +
          int'(contexts[2].active);
      traffic_on = 1'b1;
      frames_to_start = 0;
      wait_quiet();
    end
    expect_errors(ERR_LEAK, 0, "stall");
    if (bufmgr_regs_leak_cells != leaks_before + 3) `FAIL(("spare: audit took a cell"));
    hold_spares = 1'b0;
    return_spares();
    check_all_free("spare");
    errors.delete();

    // Releases back to back, grouped by frame half of the time: the walk must
    // free a cell every two cycles and lose nothing
    for (int unsigned round = 0; round < 2; round++) begin
      small_frames = 1'b1;
      egress_hold  = 1'b1;
      run_frames(30);
      while (commits.size() > 0 || admit_bufmgr_ref_valid || admit_bufmgr_descwr_valid ||
             ingress_bufmgr_cellwr_valid || contexts[0].active || contexts[1].active ||
             contexts[2].active)
      @(posedge clk);
      repeat (20) @(posedge clk);
      pool_drain = 1'b1;
      repeat (4) @(posedge clk);
      burst_cells = 0;
      free_before = bufmgr_admit_free_cells;
      begin
        copy_t burst  [        $];
        logic  counted[NUM_CELLS];
        for (int unsigned k = 0; k < NUM_CELLS; k++) counted[k] = 1'b0;
        if (round == 0) copies.sort(x) with (x.head);
        else copies.shuffle();
        while (copies.size() > 0) begin
          burst.push_back(copies.pop_front());
          if (!counted[burst[$].head]) begin
            counted[burst[$].head] = 1'b1;
            burst_cells += burst[$].cells;
          end
        end
        burst_copies = burst.size();

        // Bound: a frame's walk starts after its last copy is released and
        // takes two cycles per cell
        for (int unsigned k = 0; k < NUM_CELLS; k++) last_copy[k] = -1;
        foreach (burst[k]) last_copy[burst[k].head] = k;
        burst_bound = 0;
        for (int unsigned k = 0; k < burst.size(); k++) begin
          if (last_copy[burst[k].head] == int'(k)) begin
            burst_bound = ((burst_bound > k + 1) ? burst_bound : k + 1) + 2 * burst[k].cells;
          end
        end
        burst_bound += 12;
        burst_start = cycle;
        release_stalls = 0;
        walk_idle = 0;
        while (burst.size() > 0) begin
          egress_bufmgr_release_valid <= 1'b1;
          egress_bufmgr_release <= '{
              desc: burst[0].desc,
              head: burst[0].head,
              eg_port: '0,
              tclass: '0,
              cells: CELL_CNT_W'(burst[0].cells),
              flushed: 1'b0
          };
          do @(posedge clk); while (!bufmgr_egress_release_ready);
          void'(burst.pop_front());
        end
        egress_bufmgr_release_valid <= 1'b0;
      end
      while (int'(bufmgr_admit_free_cells) < int'(free_before) + int'(burst_cells) &&
             cycle < burst_start + 20 * burst_cells + 1000)
      @(posedge clk);
      burst_cycles = cycle - burst_start;
      $display("burst: %0d copies of %0d cells freed in %0d cycles, bound %0d", burst_copies,
               burst_cells, burst_cycles, burst_bound);
      if (int'(bufmgr_admit_free_cells) != int'(free_before) + int'(burst_cells)) begin
        `FAIL(
            ("burst: %0d cells freed, expected %0d", bufmgr_admit_free_cells - free_before,
               burst_cells));
      end
      if (burst_cycles > burst_bound) begin
        `FAIL(
            ("burst: %0d cycles for %0d cells, bound %0d, %0d release stalls, walk idle %0d",
               burst_cycles, burst_cells, burst_bound, release_stalls, walk_idle));
      end
      pool_drain   = 1'b0;
      egress_hold  = 1'b0;
      small_frames = 1'b0;
    end
    return_spares();
    check_all_free("burst");

    // Long walks queued ahead of one-cell frames keep the walk queue full
    // while releases come back to back. A release let in past the last free
    // slot loses its walk job, and its cells never return.
    for (int unsigned k = 0; k < LONG_FRAMES; k++) planned_cells.push_back(24);
    for (int unsigned k = 0; k < SHORT_FRAMES; k++) planned_cells.push_back(1);
    single_copy = 1'b1;
    egress_hold = 1'b1;
    run_frames(LONG_FRAMES + SHORT_FRAMES);
    while (commits.size() > 0 || admit_busy || admit_bufmgr_ref_valid ||
           admit_bufmgr_descwr_valid || ingress_bufmgr_cellwr_valid || contexts[0].active ||
           contexts[1].active || contexts[2].active)
    @(posedge clk);
    repeat (20) @(posedge clk);
    pool_drain = 1'b1;
    repeat (4) @(posedge clk);
    free_before = bufmgr_admit_free_cells;
    burst_cells = 0;
    foreach (copies[k]) burst_cells += copies[k].cells;
    copies.rsort(x) with (x.cells);
    walk_full_cycles = 0;
    burst_start = cycle;
    while (copies.size() > 0) begin
      egress_bufmgr_release_valid <= 1'b1;
      egress_bufmgr_release <= '{
          desc: copies[0].desc,
          head: copies[0].head,
          eg_port: '0,
          tclass: '0,
          cells: CELL_CNT_W'(copies[0].cells),
          flushed: 1'b0
      };
      do @(posedge clk); while (!bufmgr_egress_release_ready);
      void'(copies.pop_front());
    end
    egress_bufmgr_release_valid <= 1'b0;
    // The walk frees a cell every two cycles, so leaked cells that only the
    // audit would find again are counted as missing here
    while (int'(bufmgr_admit_free_cells) < int'(free_before) + int'(burst_cells) &&
           cycle < burst_start + 3 * burst_cells + 200)
    @(posedge clk);
    $display("walk queue full for %0d cycles, %0d cells freed in %0d cycles", walk_full_cycles,
             bufmgr_admit_free_cells - free_before, cycle - burst_start);
    if (int'(bufmgr_admit_free_cells) != int'(free_before) + int'(burst_cells)) begin
      `FAIL(
          ("walk: %0d cells freed, expected %0d", bufmgr_admit_free_cells - free_before,
             burst_cells));
    end
    if (walk_full_cycles < 100) `FAIL(("walk: queue full for only %0d cycles", walk_full_cycles));
    pool_drain  = 1'b0;
    egress_hold = 1'b0;
    single_copy = 1'b0;
    return_spares();
    check_all_free("walk");

    // Core reset in mid-traffic, then an access in the first cycle after init
    frames_to_start = FRAMES;
    traffic_on = 1'b1;
    repeat (NUM_CELLS * 2) @(posedge clk);
    #0.9 rst_n = 1'b0;
    epoch++;
    clear_model();
    repeat (3) @(posedge clk);
    #0.7 rst_n = 1'b1;
    wait_init("reset");
    admit_bufmgr_descwr_valid <= 1'b1;
    admit_bufmgr_descwr_idx   <= '0;
    admit_bufmgr_descwr       <= '{default: '0, head: cell_t'(5)};
    @(posedge clk);
    if (!bufmgr_admit_descwr_ready) `FAIL(("reset: descriptor write refused after init"));
    admit_bufmgr_descwr_valid <= 1'b0;
    run_frames(FRAMES / 2);
    wait_quiet();
    return_spares();
    check_all_free("reset");
    if (errors.size() != 0) `FAIL(("reset: %0d unexpected error events", errors.size()));

    $display("%0d frames, %0d cells read, %0d cells freed by walks, %0d sweeps", frame_count,
             cells_read, frames_freed_cells, bufmgr_regs_audit_sweeps);
    $display("%0d releases ahead of their count, %0d frames stalled across sweeps", early_releases,
             stalled_frames);
    $display("longest audit sweep %0d cycles", sweep_longest);
    if (sweep_longest > 7 * NUM_CELLS + 16) begin
      `FAIL(("audit sweep took %0d cycles", sweep_longest));
    end
    if (early_releases == 0 || stalled_frames == 0) begin
      `FAIL(("a scenario was not reached"));
    end
    if (failures == 0 && dut.u_chk.failures == 0) $display("PASS tb_bufmgr");
    else $fatal(1, "%0d testbench and %0d checker failures", failures, dut.u_chk.failures);
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "timeout");
  end

endmodule
