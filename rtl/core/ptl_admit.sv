// Commit pipeline. A frame is checked in the first stage: bad or routeless
// frames and frames the stream units refused are dropped whole, and every
// destination is tested in parallel against the dynamic threshold of its
// egress (port, class) and against the free descriptors. The copy stage then
// hands out one destination a cycle, writing a copy descriptor and
// enqueueing it, or counting the dropped copy, with the frame's reference
// count set on its first step. FRER learns for every frame whether any copy
// was admitted, as it leaves the first stage.
module ptl_admit
  import ptl_pkg::*;
  import ptl_stream_pkg::*;
#(
    parameter int unsigned DESC_MARGIN      = 4,
    parameter int unsigned OUT_DEPTH        = 2,
    // Unpromised descriptors below which a network copy outside a promise
    // is dropped, and below which the host takes no new cell
    parameter int unsigned DESC_FLOOR       = HOST_HOLD_DESC,
    parameter int unsigned HOST_DESC_MARGIN = HOST_HOLD_DESC
) (
    input logic clk,
    input logic rst_n,

    input port_cfg_t [NUM_PORTS-1:0] cfg_admit_port,

    // Descriptors promised per credit cell, per class of each endpoint link
    input logic [NUM_LINKS-1:0][31:0] cfg_admit_fanout,

    // Ports whose queues were flushed after the hold-off, until they are up
    input logic [NUM_PORTS-1:0] events_admit_port_down,

    // Egress thresholds of every (port, class), ingress ones of the uplinks
    input threshold_t [             NUM_QUEUES-1:0] cfg_admit_eg_threshold,
    input threshold_t [NUM_UPLINKS*NUM_CLASSES-1:0] cfg_admit_in_threshold,

    // Frames from the stream units, with their stream verdict
    input  logic         frer_admit_commit_valid,
    input  commit_t      frer_admit_commit,
    input  stream_side_t frer_admit_side,
    output logic         admit_frer_commit_ready,

    // One report per frame, in commit order
    output logic admit_frer_done_valid,
    output logic admit_frer_done_admitted,

    // Free descriptors and buffer counts
    input  logic                 bufmgr_admit_desc_valid,
    input  desc_idx_t            bufmgr_admit_desc,
    output logic                 admit_bufmgr_desc_pop,
    input  logic      [CELL_W:0] bufmgr_admit_free_cells,
    input  logic      [DESC_W:0] bufmgr_admit_free_desc,

    // Space promised to credited traffic
    input logic [CELL_W:0] credit_admit_promised_cells,
    input logic [DESC_W:0] credit_admit_promised_desc,

    // Promise descriptors released by link returns
    input logic   [NUM_LINKS-1:0]           credit_admit_released_valid,
    input class_t [NUM_LINKS-1:0]           credit_admit_released_class,
    input logic   [NUM_LINKS-1:0][DESC_W:0] credit_admit_released_desc,

    // Host held back for space
    output logic admit_ingress_host_hold,

    // Copy descriptors and reference counts
    output logic      admit_bufmgr_descwr_valid,
    output desc_idx_t admit_bufmgr_descwr_idx,
    output desc_t     admit_bufmgr_descwr,
    input  logic      bufmgr_admit_descwr_ready,

    output logic     admit_bufmgr_ref_valid,
    output ref_set_t admit_bufmgr_ref,
    input  logic     bufmgr_admit_ref_ready,

    // Enqueue
    output logic admit_eqm_enq_valid,
    output enq_t admit_eqm_enq,
    input  logic eqm_admit_enq_ready,

    // Learning
    output logic   admit_fdb_learn_valid,
    output learn_t admit_fdb_learn,
    input  logic   fdb_admit_learn_ready,

    // Drops
    output logic      admit_stats_drop_valid,
    output drop_evt_t admit_stats_drop,

    // Accounting from the release bus and the free walk
    input logic     egress_bufmgr_release_valid,
    // Only the queue and cell count of a release matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input release_t egress_bufmgr_release,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     bufmgr_egress_release_ready,
    input logic     bufmgr_admit_freed_valid,
    input freed_t   bufmgr_admit_freed
);

  localparam int unsigned USE_W = CELL_W + 1;
  localparam int unsigned THR_W = USE_W + 8;
  localparam int unsigned SCALE_W = USE_W + 15;
  localparam int unsigned RANK_W = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned UPLINK_PAIRS = NUM_UPLINKS * NUM_CLASSES;
  localparam logic [DESC_W+1:0] DESC_RANK_MAX = (DESC_W + 2)'((1 << RANK_W) - 1);
  localparam int unsigned SA_END_BYTES = 12;

  typedef logic [USE_W-1:0] use_t;
  typedef logic [THR_W-1:0] thr_t;

  // The share of the pool is under 2^21 cells, so its upper bits stay zero
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic thr_t threshold_of(input threshold_t cfg, input use_t pool);
    logic [SCALE_W-1:0] scaled;
    scaled = (SCALE_W'(pool) << cfg.alpha) >> ALPHA_EXP_ONE;
    return thr_t'(cfg.reserve) + thr_t'(scaled);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Unpromised pool and thresholds, one cycle behind the counts. Each
  // threshold reads its whole entry in one cycle.
  use_t free_pool;
  thr_t [NUM_QUEUES-1:0] eg_threshold;
  thr_t [UPLINK_PAIRS-1:0] in_threshold;
  logic [DESC_W:0] desc_pool;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_pool    <= '0;
      desc_pool    <= '0;
      eg_threshold <= '0;
      in_threshold <= '0;
    end else begin
      free_pool <= (bufmgr_admit_free_cells > credit_admit_promised_cells) ?
                   (bufmgr_admit_free_cells - credit_admit_promised_cells) : '0;
      desc_pool <= (bufmgr_admit_free_desc > credit_admit_promised_desc) ?
                   (bufmgr_admit_free_desc - credit_admit_promised_desc) : '0;
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        eg_threshold[q] <= threshold_of(cfg_admit_eg_threshold[q], free_pool);
      end
      for (int unsigned k = 0; k < UPLINK_PAIRS; k++) begin
        in_threshold[k] <= threshold_of(cfg_admit_in_threshold[k], free_pool);
      end
    end
  end

  // The host has no credit. Its cells are checked by the ingress pick, but
  // its descriptors are taken only in the copy stage, so the hold covers the
  // host frames already past their last cell.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_ingress_host_hold <= 1'b1;
    end else begin
      admit_ingress_host_hold <= desc_pool <= (DESC_W + 1)'(HOST_DESC_MARGIN);
    end
  end

  // Cells per egress and ingress (port, class)
  use_t [NUM_QUEUES-1:0] eg_use;
  use_t [NUM_QUEUES-1:0] in_use;

  // Stage 1: frame checks
  logic    frame_valid_s1;
  commit_t frame_s1;
  logic    frame_advance_s1;
  logic    copy_take;

  stream_side_t side_s1;

  assign admit_frer_commit_ready = !frame_valid_s1 || frame_advance_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid_s1 <= 1'b0;
    end else if (admit_frer_commit_ready) begin
      frame_valid_s1 <= frer_admit_commit_valid;
    end
  end

  // Descriptors released by the returns of each link class and not yet
  // claimed by its frames. A frame claims its cells at the fan-out, as far as
  // the released descriptors go, whether it is credited or not. Only the
  // copies of a credited frame within its claim may go below the floor, so
  // every such take lowers the need of a frame that the margin counts.
  localparam int unsigned LINK_PAIRS = NUM_LINKS * NUM_CLASSES;
  localparam int unsigned LINK_PAIR_W = $clog2(LINK_PAIRS);

  logic [ LINK_PAIRS-1:0][DESC_W:0] released;
  logic [LINK_PAIR_W-1:0]           pair_in;
  logic                             link_in;
  logic [     DESC_W:0]             released_in;
  logic [     DESC_W:0]             released_s1;
  logic [LINK_PAIR_W-1:0]           pair_s1;
  logic                             link_s1;
  logic [            8:0]           claim_s1;
  logic                             claim_fire;

  always_comb begin
    class_t class_in;
    class_in = frer_admit_commit.meta.class_valid ? frer_admit_commit.meta.tclass :
        frer_admit_commit.parse.tclass;
    link_in = frer_admit_commit.in_port < port_t'(NUM_LINKS);
    pair_in = {frer_admit_commit.in_port[LINK_PAIR_W-CLASS_W-1:0], class_in};
    // The frame ahead may claim from the same class in this cycle
    released_in = released[pair_in];
    if (claim_fire && (pair_s1 == pair_in)) begin
      released_in = released_in - (DESC_W + 1)'(claim_s1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released <= '0;
    end else begin
      for (int unsigned k = 0; k < LINK_PAIRS; k++) begin
        logic [DESC_W+1:0] next;
        int unsigned link;
        link = k >> CLASS_W;
        next = (DESC_W + 2)'(released[k]);
        if (claim_fire && (pair_s1 == LINK_PAIR_W'(k))) begin
          next = next - (DESC_W + 2)'(claim_s1);
        end
        if (credit_admit_released_valid[link]
            && (credit_admit_released_class[link] == class_t'(k))) begin
          next = next + (DESC_W + 2)'(credit_admit_released_desc[link]);
        end
        if ((claim_fire && (pair_s1 == LINK_PAIR_W'(k))) || credit_admit_released_valid[link]) begin
          released[k] <= (next > (DESC_W + 2)'(NUM_DESC)) ? (DESC_W + 1)'(NUM_DESC) :
              (DESC_W + 1)'(next);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (admit_frer_commit_ready && frer_admit_commit_valid) begin
      frame_s1    <= frer_admit_commit;
      side_s1     <= frer_admit_side;
      pair_s1     <= pair_in;
      link_s1     <= link_in;
      released_s1 <= link_in ? released_in : '0;
    end
  end

  class_t                                  class_s1;
  port_mask_t                              dest_s1;
  drop_reason_e                            frame_reason_s1;
  logic                                    uplink_s1;
  logic                                    credited_s1;
  queue_t                                  in_queue_s1;
  logic         [$clog2(UPLINK_PAIRS)-1:0] uplink_pair_s1;

  always_comb begin
    class_s1 = frame_s1.meta.class_valid ? frame_s1.meta.tclass : frame_s1.parse.tclass;
    in_queue_s1 = queue_of(frame_s1.in_port, class_s1);
    uplink_s1 = (frame_s1.in_port >= port_t'(UPLINK_PORT_BASE))
                && (frame_s1.in_port < port_t'(HOST_PORT));
    uplink_pair_s1 = $bits(uplink_pair_s1)'(in_queue_s1 - queue_of(port_t'(UPLINK_PORT_BASE), '0));
    credited_s1 = (frame_s1.in_port < port_t'(NUM_LINKS))
                  && cfg_admit_port[frame_s1.in_port].hold_classes[class_s1];

    if (frame_s1.meta.directed) begin
      dest_s1 = port_mask_t'(frame_s1.meta.dest_mask);
    end else begin
      dest_s1 = frame_s1.fdb.dest_mask;
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if ((frame_s1.in_port == port_t'(p)) || !cfg_admit_port[p].enable
          || events_admit_port_down[p]) begin
        dest_s1[p] = 1'b0;
      end
    end

    if (frame_s1.truncated || (frame_s1.err == WERR_TRUNCATED)) begin
      frame_reason_s1 = DROP_TRUNCATED;
    end else if (frame_s1.err == WERR_NO_SPACE) begin
      frame_reason_s1 = DROP_NO_SPACE;
    end else if (frame_s1.err == WERR_CRC) begin
      frame_reason_s1 = DROP_CRC;
    end else if (frame_s1.err == WERR_FRAMING) begin
      frame_reason_s1 = DROP_FRAMING;
    end else if (frame_s1.err == WERR_OVERFLOW) begin
      frame_reason_s1 = DROP_FIFO_OVERFLOW;
    end else if (frame_s1.err == WERR_LENGTH) begin
      frame_reason_s1 = (frame_s1.len < len_t'(MIN_FRAME_BYTES)) ? DROP_RUNT : DROP_OVERSIZE;
    end else if (!frame_s1.meta.directed && !frame_s1.fdb.vlan_member) begin
      frame_reason_s1 = DROP_VLAN;
    end else if (dest_s1 == '0) begin
      frame_reason_s1 = DROP_NO_ROUTE;
    end else if (side_s1.reason != DROP_NONE) begin
      frame_reason_s1 = side_s1.reason;
    end else if (uplink_s1
                 && (thr_t'(in_use[in_queue_s1]) + thr_t'(frame_s1.cells) > in_threshold[uplink_pair_s1])) begin
      frame_reason_s1 = DROP_NO_SPACE;
    end else begin
      frame_reason_s1 = DROP_NONE;
    end
  end

  // Per destination: threshold, then descriptors in port order
  logic [NUM_PORTS-1:0] space_ok_s1;
  logic [NUM_PORTS-1:0] admit_s1;
  logic [NUM_PORTS-1:0] space_drop_s1;
  logic [NUM_PORTS-1:0] desc_drop_s1;
  logic [   RANK_W-1:0] desc_avail_s1;
  logic [   RANK_W-1:0] rank;
  logic [   DESC_W+1:0] desc_in_flight;
  logic [   DESC_W+1:0] desc_spare;
  logic [   DESC_W+1:0] desc_spare_open;
  logic [   RANK_W-1:0] desc_avail_open_s1;
  logic [   RANK_W-1:0] promise_s1;
  logic [          8:0] promise_full_s1;
  logic [          3:0] fanout_s1;
  logic [   RANK_W-1:0] admitted_s1;

  // Copies still to be handed out, and descriptors the counts may not show yet
  logic [NUM_PORTS-1:0] remaining_admit_s2;
  logic [          1:0] desc_popped_recent;

  // Every copy comes out of the unpromised descriptors. The copies of a
  // credited frame within its claim and every copy of a host frame may take
  // them down to zero, and every other copy down to the floor. Below the
  // floor lie the descriptors of the credited and host frames that already
  // have their cells, which may come in either order.
  always_comb begin
    fanout_s1 = '0;
    for (int unsigned l = 0; l < NUM_LINKS; l++) begin
      if (frame_s1.in_port == port_t'(l)) begin
        fanout_s1 = cfg_admit_fanout[l][4*class_s1+:4];
      end
    end
    claim_s1 = 9'(frame_s1.cells) * 9'(fanout_s1);
    if ((DESC_W + 1)'(claim_s1) > released_s1) begin
      claim_s1 = 9'(released_s1);
    end
    promise_full_s1 = credited_s1 ? claim_s1 : '0;
    if (frame_s1.in_port == port_t'(HOST_PORT)) begin
      promise_full_s1 = 9'(DESC_RANK_MAX);
    end
    promise_s1 = (promise_full_s1 > 9'(DESC_RANK_MAX)) ? RANK_W'(DESC_RANK_MAX) :
        RANK_W'(promise_full_s1);

    desc_in_flight = (DESC_W + 2)'($unsigned($countones(remaining_admit_s2))) + (DESC_W + 2)'(
        desc_popped_recent[0]) + (DESC_W + 2)'(desc_popped_recent[1]) + (DESC_W + 2)'(DESC_MARGIN);
    desc_spare = ((DESC_W + 2)'(desc_pool) > desc_in_flight) ?
        ((DESC_W + 2)'(desc_pool) - desc_in_flight) : '0;
    desc_spare_open = (desc_spare > (DESC_W + 2)'(DESC_FLOOR)) ?
        (desc_spare - (DESC_W + 2)'(DESC_FLOOR)) : '0;
    desc_avail_s1 = (desc_spare > DESC_RANK_MAX) ? RANK_W'(DESC_RANK_MAX) : RANK_W'(desc_spare);
    desc_avail_open_s1 = (desc_spare_open > DESC_RANK_MAX) ? RANK_W'(DESC_RANK_MAX) :
        RANK_W'(desc_spare_open);

    rank = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      space_ok_s1[p] = cfg_admit_port[p].hold_classes[class_s1] ||
          (thr_t'(eg_use[queue_of(port_t'(p), class_s1)]) + thr_t'(frame_s1.cells) <=
           eg_threshold[queue_of(port_t'(p), class_s1)]);
      admit_s1[p] = 1'b0;
      space_drop_s1[p] = 1'b0;
      desc_drop_s1[p] = 1'b0;
      if (dest_s1[p] && (frame_reason_s1 == DROP_NONE)) begin
        if (!space_ok_s1[p]) begin
          space_drop_s1[p] = 1'b1;
        end else if ((rank < desc_avail_open_s1) || ((rank < promise_s1) && (rank < desc_avail_s1))) begin
          admit_s1[p] = 1'b1;
          rank = rank + 1'b1;
        end else begin
          desc_drop_s1[p] = 1'b1;
        end
      end
    end
    admitted_s1 = rank;
  end

  // Admission report to FRER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_frer_done_valid    <= 1'b0;
      admit_frer_done_admitted <= 1'b0;
    end else begin
      admit_frer_done_valid    <= frame_advance_s1;
      admit_frer_done_admitted <= frame_advance_s1 && (admitted_s1 != '0);
    end
  end

  // Stage 2: one destination a cycle
  logic                         frame_valid_s2;
  logic                         first_step_s2;
  logic                         first_copy_s2;
  logic         [NUM_PORTS-1:0] remaining_drop_s2;
  logic         [NUM_PORTS-1:0] space_drop_s2;
  drop_reason_e                 frame_reason_s2;
  drop_reason_e                 desc_reason_s2;
  logic         [   RANK_W-1:0] admitted_s2;
  class_t                       class_s2;
  // Lookup and parse fields other than those copied out are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  commit_t                      frame_s2;
  // The early drop flag is only used by the stream units
  stream_side_t                 side_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         learn_s2;

  logic         [NUM_PORTS-1:0] remaining_s2;
  logic         [NUM_PORTS-1:0] step_onehot;
  port_t                        step_port;
  logic                         step_admit;
  logic                         step_last;
  logic                         step_fire;
  logic                         step_ready;

  assign remaining_s2 = remaining_admit_s2 | remaining_drop_s2;

  always_comb begin
    step_onehot = remaining_s2 & (~remaining_s2 + 1'b1);
    step_port   = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (step_onehot[p]) begin
        step_port = port_t'(p);
      end
    end
    step_admit = (remaining_admit_s2 & step_onehot) != '0;
    // A frame dropped whole has no destination left and takes one step
    step_last  = ((remaining_s2 & ~step_onehot) == '0);
  end

  // Output buffers
  logic ref_full;
  logic ref_empty;
  logic descwr_full;
  logic descwr_empty;
  logic enq_full;
  logic enq_empty;
  logic learn_full;
  logic learn_empty;

  always_comb begin
    step_ready = 1'b1;
    if (first_step_s2 && ref_full) begin
      step_ready = 1'b0;
    end
    if (step_admit && (descwr_full || enq_full || !bufmgr_admit_desc_valid)) begin
      step_ready = 1'b0;
    end
  end

  assign step_fire = frame_valid_s2 && step_ready;
  assign copy_take = !frame_valid_s2 || (step_fire && step_last);
  assign frame_advance_s1 = frame_valid_s1 && copy_take;
  assign claim_fire = frame_advance_s1 && link_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid_s2     <= 1'b0;
      first_step_s2      <= 1'b0;
      first_copy_s2      <= 1'b0;
      remaining_admit_s2 <= '0;
      remaining_drop_s2  <= '0;
      desc_popped_recent <= '0;
    end else begin
      desc_popped_recent <= {desc_popped_recent[0], step_fire && step_admit};
      if (copy_take) begin
        frame_valid_s2     <= frame_valid_s1;
        first_step_s2      <= frame_valid_s1;
        first_copy_s2      <= frame_valid_s1;
        remaining_admit_s2 <= frame_valid_s1 ? admit_s1 : '0;
        remaining_drop_s2  <= frame_valid_s1 ? (space_drop_s1 | desc_drop_s1) : '0;
      end else if (step_fire) begin
        first_step_s2      <= 1'b0;
        first_copy_s2      <= first_copy_s2 && !step_admit;
        remaining_admit_s2 <= remaining_admit_s2 & ~step_onehot;
        remaining_drop_s2  <= remaining_drop_s2 & ~step_onehot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (copy_take && frame_valid_s1) begin
      frame_s2 <= frame_s1;
      side_s2 <= side_s1;
      class_s2 <= class_s1;
      frame_reason_s2 <= frame_reason_s1;
      desc_reason_s2 <= credited_s1 ? DROP_FANOUT : DROP_NO_DESC;
      space_drop_s2 <= space_drop_s1;
      admitted_s2 <= admitted_s1;
      // A host frame under 12 bytes reaches the parser with zeros in place
      // of its missing source bytes, which can read as another station's
      // address, so it is not learned.
      learn_s2        <= (frame_s1.err == WERR_NONE) && !frame_s1.truncated
                         && !frame_s1.parse.sa[40] && (frame_s1.parse.sa != '0)
                         && !frame_s1.meta.directed && frame_s1.fdb.vlan_member
                         && (frame_s1.len >= len_t'(SA_END_BYTES));
    end
  end

  // Reference count. A frame dropped at its start word holds no cell and
  // gets none.
  ref_set_t ref_set;

  always_comb begin
    ref_set         = '0;
    ref_set.head    = frame_s2.head;
    ref_set.count   = admitted_s2;
    ref_set.cells   = frame_s2.cells;
    ref_set.in_port = frame_s2.in_port;
    ref_set.tclass  = class_s2;
  end

  // Occupancy of the output buffers is not needed, only full and empty
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OUT_COUNT_W-1:0] ref_fifo_count;
  wire [OUT_COUNT_W-1:0] descwr_fifo_count;
  wire [  OUT_COUNT_W:0] enq_fifo_count;
  wire [OUT_COUNT_W-1:0] learn_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ptl_fifo #(
      .WIDTH($bits(ref_set_t)),
      .DEPTH(OUT_DEPTH)
  ) u_ref_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (step_fire && first_step_s2 && (frame_s2.cells != '0)),
      .push_data(ref_set),
      .full     (ref_full),
      .pop      (bufmgr_admit_ref_ready && !ref_empty),
      .pop_data (admit_bufmgr_ref),
      .empty    (ref_empty),
      .count    (ref_fifo_count)
  );

  assign admit_bufmgr_ref_valid = !ref_empty;

  // Copy descriptor
  typedef struct packed {
    desc_idx_t idx;
    desc_t     desc;
  } descwr_t;

  descwr_t descwr;
  descwr_t descwr_head;

  always_comb begin
    descwr = '0;
    descwr.idx = bufmgr_admit_desc;
    descwr.desc.ts_req = frame_s2.meta.seq_or_tag[15] && (frame_s2.in_port == port_t'(HOST_PORT));
    descwr.desc.ts_tag = frame_s2.meta.seq_or_tag[7:0];
    descwr.desc.ts = frame_s2.meta.ts;
    descwr.desc.rtag_seq = frame_s2.meta.seq_or_tag;
    descwr.desc.rtag_valid = frame_s2.meta.rtag_valid;
    // A stream's R-tag goes only on copies to the uplinks
    if (side_s2.rtag_set) begin
      descwr.desc.rtag_seq = side_s2.rtag_seq;
      descwr.desc.rtag_valid = (step_port >= port_t'(UPLINK_PORT_BASE))
                               && (step_port < port_t'(HOST_PORT));
    end
    descwr.desc.express = frame_s2.parse.express;
    descwr.desc.tclass = class_s2;
    descwr.desc.in_port = frame_s2.in_port;
    descwr.desc.len = frame_s2.len;
    descwr.desc.head = frame_s2.head;
  end

  ptl_fifo #(
      .WIDTH($bits(descwr_t)),
      .DEPTH(OUT_DEPTH)
  ) u_descwr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (step_fire && step_admit),
      .push_data(descwr),
      .full     (descwr_full),
      .pop      (bufmgr_admit_descwr_ready && !descwr_empty),
      .pop_data (descwr_head),
      .empty    (descwr_empty),
      .count    (descwr_fifo_count)
  );

  // Enqueue
  typedef struct packed {
    logic first;
    enq_t enq;
  } copy_enq_t;

  copy_enq_t copy_enq;
  copy_enq_t copy_enq_head;
  logic      enq_allowed;
  logic      enq_fire;

  // The wait for the reference count goes with the first admitted copy, not
  // the first step. A frame whose lowest destination is dropped writes its
  // count on that drop step, and ref_ahead would otherwise drift up and wrap.
  always_comb begin
    copy_enq                = '0;
    copy_enq.first          = first_copy_s2;
    copy_enq.enq.uplink     = (frame_s2.in_port >= port_t'(UPLINK_PORT_BASE))
                              && (frame_s2.in_port < port_t'(HOST_PORT));
    copy_enq.enq.qid        = queue_of(step_port, class_s2);
    copy_enq.enq.entry.desc = bufmgr_admit_desc;
    copy_enq.enq.entry.len  = frame_s2.len;
    copy_enq.enq.entry.head = frame_s2.head;
  end

  // Two more entries cover the cycles an enqueue waits behind its writes
  ptl_fifo #(
      .WIDTH($bits(copy_enq_t)),
      .DEPTH(OUT_DEPTH + 2)
  ) u_enq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (step_fire && step_admit),
      .push_data(copy_enq),
      .full     (enq_full),
      .pop      (enq_fire),
      .pop_data (copy_enq_head),
      .empty    (enq_empty),
      .count    (enq_fifo_count)
  );

  // A copy is enqueued only after its descriptor write, and the first copy
  // of a frame only after its reference count, has been accepted. Each
  // counter holds the writes accepted and not yet matched by an enqueue.
  logic [OUT_COUNT_W:0] desc_ahead;
  logic [OUT_COUNT_W:0] ref_ahead;
  logic                 descwr_fire;
  logic                 ref_fire;

  assign descwr_fire = admit_bufmgr_descwr_valid && bufmgr_admit_descwr_ready;
  assign ref_fire    = admit_bufmgr_ref_valid && bufmgr_admit_ref_ready
                       && (admit_bufmgr_ref.count != '0);
  assign enq_allowed = !enq_empty && (desc_ahead != '0) && (!copy_enq_head.first || (ref_ahead != '0));
  assign enq_fire = enq_allowed && eqm_admit_enq_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_ahead <= '0;
      ref_ahead  <= '0;
    end else begin
      if (descwr_fire != enq_fire) begin
        desc_ahead <= descwr_fire ? desc_ahead + 1'b1 : desc_ahead - 1'b1;
      end
      if (ref_fire != (enq_fire && copy_enq_head.first)) begin
        ref_ahead <= ref_fire ? ref_ahead + 1'b1 : ref_ahead - 1'b1;
      end
    end
  end

  assign admit_eqm_enq = copy_enq_head.enq;

  // Learning is best effort and never stalls a frame
  learn_t learn;

  always_comb begin
    learn      = '0;
    learn.sa   = frame_s2.parse.sa;
    learn.vid  = frame_s2.parse.vid;
    learn.port = frame_s2.in_port;
  end

  ptl_fifo #(
      .WIDTH($bits(learn_t)),
      .DEPTH(OUT_DEPTH)
  ) u_learn_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (step_fire && first_step_s2 && learn_s2 && !learn_full),
      .push_data(learn),
      .full     (learn_full),
      .pop      (fdb_admit_learn_ready && !learn_empty),
      .pop_data (admit_fdb_learn),
      .empty    (learn_empty),
      .count    (learn_fifo_count)
  );

  assign admit_bufmgr_descwr_valid = !descwr_empty;
  assign admit_bufmgr_descwr_idx   = descwr_head.idx;
  assign admit_bufmgr_descwr       = descwr_head.desc;
  assign admit_eqm_enq_valid       = enq_allowed;
  assign admit_fdb_learn_valid     = !learn_empty;
  assign admit_bufmgr_desc_pop     = step_fire && step_admit;

  // Drop events, one a step
  logic step_drop;

  assign step_drop = step_fire && ((frame_reason_s2 != DROP_NONE) || !step_admit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_stats_drop_valid <= 1'b0;
    end else begin
      admit_stats_drop_valid <= step_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (step_drop) begin
      admit_stats_drop.stream_valid <= side_s2.stream_valid;
      admit_stats_drop.stream       <= side_s2.stream;
      if (frame_reason_s2 != DROP_NONE) begin
        admit_stats_drop.reason <= frame_reason_s2;
        admit_stats_drop.port   <= frame_s2.in_port;
      end else begin
        admit_stats_drop.reason <= (space_drop_s2 & step_onehot) != '0 ? DROP_NO_SPACE
                                                                          : desc_reason_s2;
        admit_stats_drop.port <= step_port;
      end
    end
  end

  // Accounting
  logic   release_fire;
  queue_t release_queue;
  queue_t copy_queue;
  queue_t freed_queue;
  logic   commit_count;

  assign release_fire  = egress_bufmgr_release_valid && bufmgr_egress_release_ready;
  assign release_queue = queue_of(egress_bufmgr_release.eg_port, egress_bufmgr_release.tclass);
  assign copy_queue    = queue_of(step_port, class_s2);
  assign freed_queue   = queue_of(bufmgr_admit_freed.in_port, bufmgr_admit_freed.tclass);
  assign commit_count  = copy_take && frame_valid_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eg_use <= '0;
      in_use <= '0;
    end else begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        if ((step_fire && step_admit && (copy_queue == queue_t'(q)))
            || (release_fire && (release_queue == queue_t'(q)))) begin
          eg_use[q] <= eg_use[q]
                       + ((step_fire && step_admit && (copy_queue == queue_t'(q))) ?
                          use_t'(frame_s2.cells) : '0)
                       - ((release_fire && (release_queue == queue_t'(q))) ?
                          use_t'(egress_bufmgr_release.cells) : '0);
        end
        if ((commit_count && (in_queue_s1 == queue_t'(q)))
            || (bufmgr_admit_freed_valid && (freed_queue == queue_t'(q)))) begin
          in_use[q] <= in_use[q]
                       + ((commit_count && (in_queue_s1 == queue_t'(q))) ?
                          use_t'(frame_s1.cells) : '0)
                       - ((bufmgr_admit_freed_valid && (freed_queue == queue_t'(q))) ?
                          use_t'(bufmgr_admit_freed.cells) : '0);
        end
      end
    end
  end

endmodule
