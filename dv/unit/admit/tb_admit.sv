// Unit testbench for ptl_admit
`timescale 1ns / 1ps

module tb;
  import ptl_pkg::*;
  import ptl_stream_pkg::*;

  localparam realtime PERIOD = 3.125ns;
  localparam int unsigned UPLINK_PAIRS = NUM_UPLINKS * NUM_CLASSES;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  // DUT connections
  port_cfg_t    [   NUM_PORTS-1:0] port_cfg;
  logic         [NUM_LINKS-1:0][31:0] fanout;
  logic         [   NUM_PORTS-1:0] port_down;
  logic                            commit_valid;
  commit_t                         commit;
  stream_side_t                    side;
  logic                            commit_ready;
  logic                            done_valid;
  logic                            done_admitted;
  logic                            desc_valid;
  desc_idx_t                       desc_free;
  logic                            desc_pop;
  logic         [        CELL_W:0] free_cells;
  logic         [        DESC_W:0] free_desc;
  logic         [        CELL_W:0] promised_cells;
  logic         [        DESC_W:0] promised_desc;
  logic                            descwr_valid;
  desc_idx_t                       descwr_idx;
  desc_t                           descwr;
  logic                            descwr_ready;
  logic                            ref_valid;
  ref_set_t                        ref_set;
  logic                            ref_ready;
  logic                            enq_valid;
  enq_t                            enq;
  logic                            enq_ready;
  logic                            learn_valid;
  learn_t                          learn;
  logic                            learn_ready;
  logic                            drop_valid;
  drop_evt_t                       drop;
  logic                            release_valid;
  release_t                        release_in;
  logic                            release_ready;
  logic                            freed_valid;
  freed_t                          freed;
  logic                            host_hold;

  // Link return releases
  logic         [   NUM_LINKS-1:0]           released_valid = '0;
  class_t       [   NUM_LINKS-1:0]           released_class;
  logic         [   NUM_LINKS-1:0][DESC_W:0] released_desc;

  threshold_t   [  NUM_QUEUES-1:0] eg_threshold;
  threshold_t   [UPLINK_PAIRS-1:0] in_threshold;

  ptl_admit dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .cfg_admit_port             (port_cfg),
      .cfg_admit_fanout           (fanout),
      .events_admit_port_down     (port_down),
      .cfg_admit_eg_threshold     (eg_threshold),
      .cfg_admit_in_threshold     (in_threshold),
      .frer_admit_commit_valid    (commit_valid),
      .frer_admit_commit          (commit),
      .frer_admit_side            (side),
      .admit_frer_commit_ready    (commit_ready),
      .admit_frer_done_valid      (done_valid),
      .admit_frer_done_admitted   (done_admitted),
      .bufmgr_admit_desc_valid    (desc_valid),
      .bufmgr_admit_desc          (desc_free),
      .admit_bufmgr_desc_pop      (desc_pop),
      .bufmgr_admit_free_cells    (free_cells),
      .bufmgr_admit_free_desc     (free_desc),
      .credit_admit_promised_cells(promised_cells),
      .credit_admit_promised_desc (promised_desc),
      .credit_admit_released_valid(released_valid),
      .credit_admit_released_class(released_class),
      .credit_admit_released_desc (released_desc),
      .admit_ingress_host_hold    (host_hold),
      .admit_bufmgr_descwr_valid  (descwr_valid),
      .admit_bufmgr_descwr_idx    (descwr_idx),
      .admit_bufmgr_descwr        (descwr),
      .bufmgr_admit_descwr_ready  (descwr_ready),
      .admit_bufmgr_ref_valid     (ref_valid),
      .admit_bufmgr_ref           (ref_set),
      .bufmgr_admit_ref_ready     (ref_ready),
      .admit_eqm_enq_valid        (enq_valid),
      .admit_eqm_enq              (enq),
      .eqm_admit_enq_ready        (enq_ready),
      .admit_fdb_learn_valid      (learn_valid),
      .admit_fdb_learn            (learn),
      .fdb_admit_learn_ready      (learn_ready),
      .admit_stats_drop_valid     (drop_valid),
      .admit_stats_drop           (drop),
      .egress_bufmgr_release_valid(release_valid),
      .egress_bufmgr_release      (release_in),
      .bufmgr_egress_release_ready(release_ready),
      .bufmgr_admit_freed_valid   (freed_valid),
      .bufmgr_admit_freed         (freed)
  );

  // Free descriptor prefetch model
  desc_idx_t desc_list[$];

  // Expected streams
  ref_set_t expect_ref[$];
  enq_t expect_enq[$];
  desc_t expect_desc[$];
  drop_evt_t expect_drop[$];
  learn_t expect_learn[$];
  bit expect_done[$];
  int unsigned model_eg_use[NUM_QUEUES];
  int unsigned model_in_use[NUM_QUEUES];
  int unsigned model_released[NUM_LINKS*NUM_CLASSES];
  int unsigned desc_taken = 0;

  // Copies waiting to be released, and frames waiting to be freed
  release_t pending_release[$];
  freed_t pending_freed[$];
  bit desc_written[desc_idx_t];
  int unsigned copies_left[NUM_CELLS];
  freed_t frame_freed[NUM_CELLS];
  int unsigned next_head = 0;

  int unsigned errors = 0;
  int unsigned frames = 0;
  int unsigned copies = 0;
  int unsigned drops = 0;
  int unsigned fanout_drops = 0;
  int unsigned down_copies = 0;
  int unsigned uplink_copies = 0;
  longint unsigned cycle = 0;

  // Stimulus controls
  int unsigned commit_percent = 0;
  int unsigned sink_percent = 100;
  int unsigned release_percent = 0;
  int unsigned gap = 0;
  bit threshold_mode = 1'b0;
  int fixed_port = -1;
  int fixed_dest = -1;
  int fixed_class = 0;

  // Reservation plus the pool times 2^(alpha - 8), rounded down
  function automatic int unsigned limit_of(input threshold_t t, input int unsigned pool);
    return int'(t.reserve) + int'((longint'(pool) << t.alpha) >> 8);
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("%0t: %s", $realtime, message);
  endtask

  // Reference decision for one frame, in commit order
  function automatic void model_frame(input commit_t c, input stream_side_t sd);
    class_t cls = c.meta.class_valid ? c.meta.tclass : c.parse.tclass;
    port_mask_t dest = c.meta.directed ? port_mask_t'(c.meta.dest_mask) : c.fdb.dest_mask;
    drop_reason_e reason = DROP_NONE;
    bit uplink = (c.in_port == 8 || c.in_port == 9);
    bit credited = (c.in_port < NUM_LINKS) && port_cfg[c.in_port].hold_classes[cls];
    int unsigned free_pool = (free_cells > promised_cells) ? free_cells - promised_cells : 0;
    int unsigned desc_pool = (free_desc > promised_desc) ? free_desc - promised_desc : 0;
    int unsigned desc_avail;
    int unsigned desc_avail_open;
    int unsigned promise = 0;
    int unsigned admitted = 0;
    ref_set_t r;
    drop_evt_t d;

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p == c.in_port || !port_cfg[p].enable || port_down[p]) dest[p] = 1'b0;
    end
    if (c.truncated) reason = DROP_TRUNCATED;
    else if (c.err == WERR_NO_SPACE) reason = DROP_NO_SPACE;
    else if (c.err == WERR_CRC) reason = DROP_CRC;
    else if (c.err == WERR_FRAMING) reason = DROP_FRAMING;
    else if (c.err == WERR_LENGTH) reason = (c.len < 60) ? DROP_RUNT : DROP_OVERSIZE;
    else if (!c.meta.directed && !c.fdb.vlan_member) reason = DROP_VLAN;
    else if (dest == '0) reason = DROP_NO_ROUTE;
    else if (sd.reason != DROP_NONE) reason = sd.reason;
    else if (uplink && model_in_use[queue_of(
            c.in_port, cls
        )] + c.cells > limit_of(
            in_threshold[8*(c.in_port-8)+cls], free_pool
        )) begin
      reason = DROP_NO_SPACE;
    end

    model_in_use[queue_of(c.in_port, cls)] += c.cells;

    // Unpromised descriptors left after a margin of four. A credited frame
    // may take them down to zero for the copies within its own promise, a
    // host frame for all its copies, and every other copy stops at the host
    // hold level.
    desc_avail = (desc_pool > 4) ? desc_pool - 4 : 0;
    desc_avail_open = (desc_avail > HOST_HOLD_DESC) ? desc_avail - HOST_HOLD_DESC : 0;
    // A link frame claims the descriptors its class's returns released, up
    // to its cells at the fan-out, and a credited frame may use its claim
    // below the floor
    if (c.in_port < NUM_LINKS) begin
      automatic int unsigned pair = NUM_CLASSES * c.in_port + cls;
      automatic int unsigned claim = c.cells * fanout[c.in_port][4*cls+:4];
      if (claim > model_released[pair]) claim = model_released[pair];
      model_released[pair] -= claim;
      if (credited) promise = claim;
    end
    if (c.in_port == HOST_PORT) promise = NUM_PORTS;

    d.stream_valid = sd.stream_valid;
    d.stream = sd.stream;
    if (reason != DROP_NONE) begin
      d.reason = reason;
      d.port   = c.in_port;
      expect_drop.push_back(d);
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (dest[p]) begin
          automatic queue_t q = queue_of(port_t'(p), cls);
          automatic
          bit
          space = port_cfg[p].hold_classes[cls] || (model_eg_use[q] + c.cells <= limit_of(
              eg_threshold[q], free_pool
          ));
          if (!space) begin
            d.reason = DROP_NO_SPACE;
            d.port   = port_t'(p);
            expect_drop.push_back(d);
          end else if (admitted < desc_avail_open || (admitted < promise && admitted < desc_avail)) begin
            automatic enq_t  e;
            automatic desc_t ds;
            admitted++;
            e.uplink = uplink;
            e.qid = q;
            e.entry.desc = '0;
            e.entry.len = c.len;
            e.entry.head = c.head;
            expect_enq.push_back(e);
            ds = '0;
            ds.ts_req = c.meta.seq_or_tag[15] && (c.in_port == HOST_PORT);
            ds.ts_tag = c.meta.seq_or_tag[7:0];
            ds.ts = c.meta.ts;
            ds.rtag_seq = c.meta.seq_or_tag;
            ds.rtag_valid = c.meta.rtag_valid;
            if (sd.rtag_set) begin
              ds.rtag_seq   = sd.rtag_seq;
              ds.rtag_valid = (p == 8) || (p == 9);
            end
            ds.express = c.parse.express;
            ds.tclass = cls;
            ds.in_port = c.in_port;
            ds.len = c.len;
            ds.head = c.head;
            expect_desc.push_back(ds);
            model_eg_use[q] += c.cells;
          end else begin
            d.reason = credited ? DROP_FANOUT : DROP_NO_DESC;
            d.port   = port_t'(p);
            expect_drop.push_back(d);
          end
        end
      end
    end

    expect_done.push_back(admitted != 0);

    r.head = c.head;
    r.count = REFCNT_W'(admitted);
    r.cells = c.cells;
    r.in_port = c.in_port;
    r.tclass = cls;
    expect_ref.push_back(r);

    if (c.err == WERR_NONE && !c.truncated && !c.parse.sa[40] && c.parse.sa != '0
        && !c.meta.directed && c.fdb.vlan_member && c.len >= 12) begin
      automatic learn_t l;
      l.sa   = c.parse.sa;
      l.vid  = c.parse.vid;
      l.port = c.in_port;
      expect_learn.push_back(l);
    end
    frames++;
  endfunction

  // Monitor
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (commit_valid && commit_ready) model_frame(commit, side);
      for (int l = 0; l < NUM_LINKS; l++) begin
        if (released_valid[l]) model_released[NUM_CLASSES*l+released_class[l]] += released_desc[l];
      end

      if (done_valid) begin
        if (expect_done.size() == 0) fail("admission report without a frame");
        else begin
          automatic bit admitted = expect_done.pop_front();
          if (done_admitted !== admitted) begin
            fail($sformatf("admission report %0d, expected %0d", done_admitted, admitted));
          end
        end
      end

      if (desc_pop) begin
        if (desc_list.size() == 0) fail("descriptor taken from an empty list");
        else void'(desc_list.pop_front());
        desc_taken++;
      end

      if (ref_valid && ref_ready) begin
        if (expect_ref.size() == 0) fail("unexpected reference count");
        else begin
          automatic ref_set_t r = expect_ref.pop_front();
          if (ref_set !== r) begin
            fail($sformatf(
                 "ref set head %0d count %0d, expected head %0d count %0d",
                 ref_set.head,
                 ref_set.count,
                 r.head,
                 r.count
                 ));
          end
          frame_freed[r.head].in_port = r.in_port;
          frame_freed[r.head].tclass = r.tclass;
          frame_freed[r.head].cells = r.cells;
          copies_left[r.head] = r.count;
          if (r.count == 0) pending_freed.push_back(frame_freed[r.head]);
        end
      end

      if (enq_valid && enq_ready && port_down[enq.qid/NUM_CLASSES]) down_copies++;

      if (enq_valid && enq_ready) begin
        if (expect_enq.size() == 0) fail("unexpected enqueue");
        else begin
          automatic enq_t e = expect_enq.pop_front();
          if (enq.qid !== e.qid || enq.entry.len !== e.entry.len || enq.entry.head !== e.entry.head) begin
            fail($sformatf(
                 "enqueue to queue %0d head %0d, expected queue %0d head %0d",
                 enq.qid,
                 enq.entry.head,
                 e.qid,
                 e.entry.head
                 ));
          end
          if (enq.uplink !== e.uplink) begin
            fail($sformatf("enqueue to queue %0d uplink flag %0d, expected %0d", enq.qid,
                           enq.uplink, e.uplink));
          end
          if (e.uplink) uplink_copies++;
          copies++;
          if (!desc_written.exists(enq.entry.desc)) fail("enqueue ahead of its descriptor write");
          else desc_written.delete(enq.entry.desc);
          begin
            automatic release_t rel = '0;
            rel.desc = enq.entry.desc;
            rel.head = enq.entry.head;
            rel.eg_port = port_t'(enq.qid[QUEUE_W-1:CLASS_W]);
            rel.tclass = enq.qid[CLASS_W-1:0];
            rel.cells = cells_of(enq.entry.len);
            pending_release.push_back(rel);
          end
        end
      end

      if (descwr_valid && descwr_ready) begin
        if (expect_desc.size() == 0) fail("unexpected descriptor write");
        else begin
          automatic desc_t ds = expect_desc.pop_front();
          if (descwr !== ds) fail("descriptor fields");
          desc_written[descwr_idx] = 1'b1;
        end
      end

      if (learn_valid && learn_ready) begin
        // Learning may skip requests when its buffer is full, never reorder
        while (expect_learn.size() > 0 && expect_learn[0] !== learn)
        void'(expect_learn.pop_front());
        if (expect_learn.size() == 0) fail("learn request not expected");
        else void'(expect_learn.pop_front());
      end

      if (drop_valid) begin
        if (expect_drop.size() == 0) fail($sformatf("unexpected drop %s", drop.reason.name()));
        else begin
          automatic drop_evt_t d = expect_drop.pop_front();
          if (drop !== d) begin
            fail($sformatf(
                 "drop %s port %0d, expected %s port %0d",
                 drop.reason.name(),
                 drop.port,
                 d.reason.name(),
                 d.port
                 ));
          end
        end
        drops++;
        if (drop.reason == DROP_FANOUT) fanout_drops++;
      end

      if (release_valid && release_ready) begin
        model_eg_use[queue_of(release_in.eg_port, release_in.tclass)] -= release_in.cells;
        copies_left[release_in.head]--;
        if (copies_left[release_in.head] == 0)
          pending_freed.push_back(frame_freed[release_in.head]);
      end
      if (freed_valid) begin
        model_in_use[queue_of(freed.in_port, freed.tclass)] -= freed.cells;
      end
    end
  end

  // Stimulus
  logic commit_taken = 1'b0;
  always @(posedge clk) commit_taken <= commit_valid && commit_ready;
  int unsigned gap_left = 0;
  int unsigned next_desc = 0;

  function automatic commit_t random_commit();
    commit_t c = '0;
    int unsigned len;
    c.in_port = (fixed_port >= 0) ? port_t'(fixed_port) : port_t'($urandom_range(NUM_PORTS - 1));
    c.ctx = ctx_t'($urandom_range(NUM_CTX - 1));
    c.head = cell_t'(next_head);
    next_head = (next_head + 1) % NUM_CELLS;
    c.gen = 4'($urandom());
    len = $urandom_range(60, MAX_FRAME_BYTES);
    c.err = WERR_NONE;
    if (!threshold_mode) begin
      case ($urandom_range(
          19
      ))
        0: c.err = WERR_CRC;
        1: c.err = WERR_FRAMING;
        2: begin
          c.err = WERR_LENGTH;
          len   = $urandom_range(1) ? $urandom_range(1, 59) : $urandom_range(1519, 1920);
        end
        3: c.truncated = 1'b1;
        4: c.err = WERR_NO_SPACE;
        default: ;
      endcase
    end
    c.len = len_t'(len);
    c.cells = cells_of(c.len);
    c.meta.directed = (c.in_port == HOST_PORT) && $urandom_range(2) == 0;
    c.meta.dest_mask = NUM_NET_PORTS'($urandom());
    c.meta.class_valid = $urandom_range(3) == 0;
    c.meta.tclass = class_t'($urandom());
    c.meta.rtag_valid = $urandom_range(1);
    c.meta.seq_or_tag = 16'($urandom());
    c.meta.ts = $urandom();
    c.parse.sa = {$urandom(), 16'($urandom())};
    if ($urandom_range(9) == 0) c.parse.sa[40] = 1'b1;
    c.parse.vid = vid_t'($urandom());
    c.parse.tclass = class_t'($urandom());
    c.parse.express = $urandom_range(1);
    c.fdb.dest_mask = port_mask_t'($urandom());
    if ($urandom_range(7) == 0) c.fdb.dest_mask = port_mask_t'(1) << c.in_port;
    if ($urandom_range(3) == 0) c.fdb.dest_mask = port_mask_t'(1) << $urandom_range(NUM_PORTS - 1);
    if (fixed_dest >= 0) begin
      c.fdb.dest_mask = port_mask_t'(1) << fixed_dest;
      c.meta.directed = 1'b0;
      c.meta.class_valid = 1'b1;
      c.meta.tclass = class_t'(fixed_class);
    end
    c.fdb.vlan_member = threshold_mode || ($urandom_range(19) != 0);
    c.fdb.stream_valid = $urandom_range(1);
    c.fdb.stream = stream_t'($urandom());
    return c;
  endfunction

  // Stream verdicts as the filter and FRER would give them
  localparam drop_reason_e STREAM_REASONS[7] = '{
      DROP_FILTER,
      DROP_GATE,
      DROP_SDU,
      DROP_METER,
      DROP_ROGUE,
      DROP_DUPLICATE,
      DROP_OUT_OF_ORDER
  };

  function automatic stream_side_t random_side(input commit_t c);
    stream_side_t sd = '0;
    sd.stream_valid = c.fdb.stream_valid && !c.meta.directed;
    sd.stream = c.fdb.stream;
    sd.early_drop = $urandom_range(1);
    if (!threshold_mode && $urandom_range(7) == 0) begin
      sd.reason = STREAM_REASONS[$urandom_range(6)];
    end
    sd.rtag_set = sd.stream_valid && $urandom_range(1);
    sd.rtag_seq = 16'($urandom());
    return sd;
  endfunction

  // A credited link frame is offered a cycle after the return that released
  // release_share percent of its cells at the fan-out, so the release is in
  // the counts when the frame is taken
  int unsigned release_share = 100;
  bit          commit_staged = 1'b0;

  always @(posedge clk) begin
    #1;
    released_valid = '0;
    if (commit_staged) begin
      commit_valid  = 1'b1;
      commit_staged = 1'b0;
    end else if (!commit_valid || commit_taken) begin
      commit_valid = 1'b0;
      if (gap_left > 0) begin
        gap_left--;
      end else if ($urandom_range(99) < commit_percent) begin
        automatic class_t cls;
        commit = random_commit();
        side = random_side(commit);
        cls = commit.meta.class_valid ? commit.meta.tclass : commit.parse.tclass;
        if (commit.in_port < NUM_LINKS && port_cfg[commit.in_port].hold_classes[cls]) begin
          released_valid[commit.in_port] = 1'b1;
          released_class[commit.in_port] = cls;
          released_desc[commit.in_port] = (DESC_W + 1)'(
              commit.cells * fanout[commit.in_port][4*cls+:4] * release_share / 100);
          commit_staged = 1'b1;
        end else begin
          commit_valid = 1'b1;
        end
        gap_left = gap;
      end
    end

    // Free descriptor prefetch
    while (desc_list.size() < 4) begin
      desc_list.push_back(desc_idx_t'(next_desc));
      next_desc = (next_desc + 1) % NUM_DESC;
    end
    desc_valid = 1'b1;
    desc_free = desc_list[0];

    descwr_ready = $urandom_range(99) < sink_percent;
    ref_ready = $urandom_range(99) < sink_percent;
    enq_ready = $urandom_range(99) < sink_percent;
    learn_ready = $urandom_range(99) < sink_percent;

    // Releases and frees, as the egress and the buffer manager would send them
    release_valid = 1'b0;
    if (pending_release.size() > 0 && $urandom_range(99) < release_percent) begin
      release_in = pending_release.pop_front();
      release_valid = 1'b1;
    end
    release_ready = 1'b1;
    freed_valid   = 1'b0;
    if (pending_freed.size() > 0 && $urandom_range(99) < release_percent) begin
      freed = pending_freed.pop_front();
      freed_valid = 1'b1;
    end
  end

  task automatic run(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
    #2;
  endtask

  // Core reset in mid-traffic. The held commit is taken in the first cycle
  // after the reset.
  task automatic reset_mid();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    expect_ref.delete();
    expect_enq.delete();
    expect_desc.delete();
    expect_drop.delete();
    expect_learn.delete();
    expect_done.delete();
    pending_release.delete();
    pending_freed.delete();
    desc_written.delete();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      model_eg_use[q] = 0;
      model_in_use[q] = 0;
    end
    for (int k = 0; k < NUM_LINKS * NUM_CLASSES; k++) model_released[k] = 0;
    commit_staged = 1'b0;
    rst_n = 1'b1;
  endtask

  task automatic drain();
    int unsigned guard = 0;
    commit_percent = 0;
    sink_percent   = 100;
    while ((commit_valid || expect_ref.size() != 0 || expect_enq.size() != 0
            || expect_desc.size() != 0 || expect_drop.size() != 0) && guard < 10000) begin
      run(1);
      guard++;
    end
    if (guard >= 10000) begin
      fail($sformatf(
           "drain stuck: ref %0d enq %0d desc %0d drop %0d",
           expect_ref.size(),
           expect_enq.size(),
           expect_desc.size(),
           expect_drop.size()
           ));
    end
    run(8);
  endtask

  initial begin
    commit_valid = 1'b0;
    commit = '0;
    side = '0;
    release_valid = 1'b0;
    release_in = '0;
    freed_valid = 1'b0;
    freed = '0;
    free_cells = (CELL_W + 1)'(NUM_CELLS);
    free_desc = (DESC_W + 1)'(NUM_DESC);
    promised_cells = '0;
    promised_desc = '0;
    port_down = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_cfg[p] = '0;
      port_cfg[p].enable = 1'b1;
      port_cfg[p].hold_classes = (p < NUM_LINKS) ? 8'hF0 : 8'h00;
    end
    for (int l = 0; l < NUM_LINKS; l++) begin
      for (int c = 0; c < NUM_CLASSES; c++) fanout[l][4*c+:4] = 4'((l + c) % 4);
    end
    port_cfg[5].enable = 1'b0;
    eg_threshold = {NUM_QUEUES{EG_THRESHOLD_RESET}};
    in_threshold = {UPLINK_PAIRS{IN_THRESHOLD_RESET}};
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    run(4);

    // Random frames with plenty of space, sinks with backpressure
    commit_percent = 80;
    sink_percent = 70;
    release_percent = 100;
    run(10000);
    reset_mid();
    run(10000);
    drain();

    // Ports down past their hold-off take no copies, and frames that had
    // only them left are dropped as routeless
    begin
      automatic int unsigned start = frames;
      port_down[2] = 1'b1;
      port_down[8] = 1'b1;
      port_down[HOST_PORT] = 1'b1;
      commit_percent = 80;
      sink_percent = 70;
      release_percent = 100;
      run(5000);
      drain();
      port_down = '0;
      $display("ports down: %0d frames, %0d copies to a down port", frames - start, down_copies);
      if (down_copies != 0) fail("copies queued to a port that is down");
      if (frames - start < 1000) fail("too few frames while ports were down");
      run(4);
    end

    // One frame a cycle with single destinations
    begin
      automatic int unsigned start = frames;
      threshold_mode = 1'b1;
      fixed_port = 0;
      fixed_dest = 3;
      commit_percent = 100;
      sink_percent = 100;
      run(2000);
      $display("single-destination frames in 2000 cycles: %0d", frames - start);
      if (frames - start < 1980) fail("commit below one frame a cycle");
      drain();
    end

    // Egress threshold: a drop class fills up to its reservation plus the pool
    begin
      automatic int unsigned start = drops;
      release_percent = 0;
      free_cells = 14'd200;
      run(4);
      fixed_port = 9;
      fixed_dest = 2;
      gap = 4;
      commit_percent = 100;
      run(3000);
      drain();
      $display("threshold phase: %0d drops, queue 16 holds %0d cells", drops - start,
               model_eg_use[queue_of(2, 0)]);
      if (drops - start == 0) fail("threshold never reached");
      release_percent = 100;
      run(2000);
    end

    // Thresholds of their own per (port, class): every entry random, then
    // two drop classes filled against theirs
    for (int round = 0; round < 2; round++) begin
      automatic int unsigned start = drops;
      automatic int dest = round == 0 ? 3 : 10;
      automatic int cls = round == 0 ? 3 : 6;
      automatic int unsigned held;
      automatic int unsigned limit;
      foreach (eg_threshold[q]) begin
        eg_threshold[q].reserve = (CELL_W + 1)'($urandom_range(0, 300));
        eg_threshold[q].alpha   = 4'($urandom_range(0, 10));
      end
      foreach (in_threshold[k]) begin
        in_threshold[k].reserve = (CELL_W + 1)'($urandom_range(1500, 3000));
        in_threshold[k].alpha   = 4'($urandom_range(0, 8));
      end
      eg_threshold[queue_of(port_t'(dest), class_t'(cls))] = '{
          reserve: (CELL_W + 1)'(round == 0 ? 40 : 0), alpha: round == 0 ? 4'd4 : 4'd10};
      release_percent = 0;
      free_cells = 14'd200;
      run(4);
      held = model_eg_use[queue_of(port_t'(dest), class_t'(cls))];
      limit = limit_of(eg_threshold[queue_of(port_t'(dest), class_t'(cls))], 200);
      fixed_port = 8 + round;
      fixed_dest = dest;
      fixed_class = cls;
      gap = 4;
      commit_percent = 100;
      run(3000);
      drain();
      $display("threshold round %0d: %0d drops, queue %0d holds %0d cells", round, drops - start,
               queue_of(port_t'(dest), class_t'(cls)), model_eg_use[queue_of(port_t'(dest),
                                                                             class_t'(cls))]);
      if (drops - start == 0) fail($sformatf("threshold of round %0d never reached", round));
      if (held <= limit && (model_eg_use[queue_of(
              port_t'(dest), class_t'(cls)
          )] > limit || model_eg_use[queue_of(
              port_t'(dest), class_t'(cls)
          )] + 24 <= limit))
        fail($sformatf(
             "queue of round %0d ends at %0d cells, threshold %0d",
             round,
             model_eg_use[queue_of(
                 port_t'(dest), class_t'(cls)
             )],
             limit
             ));
      release_percent = 100;
      run(2000);
    end
    fixed_class  = 0;
    eg_threshold = {NUM_QUEUES{EG_THRESHOLD_RESET}};
    in_threshold = {UPLINK_PAIRS{IN_THRESHOLD_RESET}};

    // Descriptor exhaustion
    begin
      automatic int unsigned start = drops;
      free_cells = (CELL_W + 1)'(NUM_CELLS);
      free_desc = 14'd6;
      gap = 16;
      run(4);
      fixed_port = -1;
      fixed_dest = -1;
      threshold_mode = 1'b0;
      commit_percent = 100;
      run(3000);
      drain();
      if (drops - start == 0) fail("no descriptor drops");
      free_desc = (DESC_W + 1)'(NUM_DESC);
      gap = 0;
    end

    // Descriptors just above the host hold level: credited frames still get
    // the copies of their own promise and host frames all of theirs, and
    // further copies stop there like copies without credit
    begin
      automatic int unsigned start = fanout_drops;
      free_desc = (DESC_W + 1)'(HOST_HOLD_DESC + 4);
      gap = 16;
      commit_percent = 100;
      sink_percent = 70;
      run(3000);
      drain();
      $display("descriptor margin: %0d fan-out drops", fanout_drops - start);
      if (fanout_drops - start == 0) fail("no copy beyond a promise dropped at the margin");
      free_desc = (DESC_W + 1)'(NUM_DESC);
      gap = 0;
    end

    // Credited frames whose returns released nothing, as after a drop class
    // became a hold class, and frames whose returns released half, as after
    // a fan-out raise, stop at the floor past what was released
    for (int share = 0; share <= 50; share += 50) begin
      automatic int unsigned start = fanout_drops;
      release_share = share;
      free_desc = (DESC_W + 1)'(HOST_HOLD_DESC + 4);
      gap = 16;
      commit_percent = 100;
      sink_percent = 70;
      run(3000);
      drain();
      $display("%0d%% released: %0d fan-out drops", share, fanout_drops - start);
      if (fanout_drops - start == 0) fail($sformatf("no fan-out drop with %0d%% released", share));
      free_desc = (DESC_W + 1)'(NUM_DESC);
      gap = 0;
      release_share = 100;
    end

    // Host hold on the unpromised descriptors, with the counts two cycles
    // late. The ingress gate holds the host on cells.
    begin
      automatic int unsigned spare_cells[4] = '{33, 0, 33, 33};
      automatic int unsigned spare_desc[4] = '{
          HOST_HOLD_DESC + 1, HOST_HOLD_DESC + 1, HOST_HOLD_DESC, 0
      };
      automatic logic expect_hold[4] = '{1'b0, 1'b0, 1'b1, 1'b1};
      commit_percent = 0;
      free_cells = (CELL_W + 1)'(NUM_CELLS);
      free_desc  = (DESC_W + 1)'(NUM_DESC);
      for (int step = 0; step < 4; step++) begin
        promised_cells = (CELL_W + 1)'(NUM_CELLS - spare_cells[step]);
        promised_desc  = (DESC_W + 1)'(NUM_DESC - spare_desc[step]);
        run(3);
        if (host_hold !== expect_hold[step])
          fail($sformatf(
               "host hold %b with %0d cells and %0d descriptors unpromised",
               host_hold,
               spare_cells[step],
               spare_desc[step]
               ));
      end
      promised_cells = '0;
      promised_desc  = '0;
      run(3);
      if (host_hold !== 1'b0) fail("host hold stays up with both pools free");
    end

    // Random frames again, with backpressure and releases
    commit_percent = 60;
    sink_percent = 50;
    release_percent = 50;
    run(10000);
    drain();

    if (expect_learn.size() > 64)
      fail($sformatf("%0d learn requests missing", expect_learn.size()));
    if (uplink_copies == 0 || uplink_copies == copies) begin
      fail($sformatf("%0d of %0d copies from the uplinks", uplink_copies, copies));
    end
    if (errors == 0 && frames > 8000 && copies > 8000) begin
      $display("frames %0d, copies %0d, %0d of them from the uplinks, drops %0d", frames, copies,
               uplink_copies, drops);
      $display("PASS tb_admit");
    end else begin
      $error("tb_admit failed: %0d errors, frames %0d copies %0d", errors, frames, copies);
    end
    $finish;
  end

endmodule
