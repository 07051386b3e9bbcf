// Egress scheduler. Every context keeps a backlog, the wire time of what has
// been dispatched to it and not yet sent by its port as projected here, which
// drains at the core clock period and grows by each frame's wire time at the
// port's rate. A context asks for a frame while its backlog is below the fetch
// lead, its reader has room and it has an eligible queue, and the highest
// eligible class wins. One context is served per cycle, express contexts first.
module ptl_sched
  import ptl_pkg::*;
#(
    // Backlog unit is 12.5 ps, which gives every port rate and the core
    // period exactly
    parameter int unsigned FETCH_LEAD_NS = 400,
    parameter int unsigned CORE_PERIOD_UNITS = 250,
    parameter int unsigned LINK_WORD_UNITS = 512,
    parameter int unsigned UPLINK_BYTE_UNITS = 64,
    parameter int unsigned HOST_WORD_UNITS = 512,
    parameter int unsigned LINK_FULL_FRAME_WORDS = 138,
    parameter int unsigned LINK_FRAME_FIXED_WORDS = 5,
    parameter int unsigned UPLINK_FRAME_OVERHEAD = 24,
    parameter int unsigned OUT_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input port_cfg_t [NUM_PORTS-1:0] cfg_sched_port,
    // Windows carry only the low seconds bit and the nanoseconds
    /* verilator lint_off UNUSEDSIGNAL */
    input ptp_time_t                 timebase_sched_time,
    /* verilator lint_on UNUSEDSIGNAL */

    // Queue status and dequeue
    input logic [NUM_QUEUES-1:0] eqm_sched_nonempty,
    input len_t [NUM_QUEUES-1:0] eqm_sched_head_len,
    input logic [NUM_QUEUES-1:0] eqm_sched_busy,

    output logic   sched_eqm_deq_valid,
    output queue_t sched_eqm_deq_queue,
    input  logic   eqm_sched_deq_ready,

    input logic    eqm_sched_entry_valid,
    input qentry_t eqm_sched_entry,
    input queue_t  eqm_sched_entry_queue,

    // Eligibility from gates, shapers and endpoint credit, and preemption hold
    input logic [NUM_QUEUES-1:0] gate_sched_eligible,
    input logic [ NUM_LINKS-1:0] link_sched_hold,

    // Port reports per context. Started, done and miss will correct the
    // projection once gated windows are dispatched.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      [NUM_CTX-1:0] port_sched_evt_valid,
    input port_evt_t [NUM_CTX-1:0] port_sched_evt,
    /* verilator lint_on UNUSEDSIGNAL */

    // Dispatch to the readers
    input  logic      [NUM_CTX-1:0] egress_sched_ctx_ready,
    output logic                    sched_egress_dispatch_valid,
    output dispatch_t               sched_egress_dispatch,
    input  logic                    egress_sched_dispatch_ready
);

  localparam int unsigned BACKLOG_W = 24;
  localparam int unsigned UNITS_PER_NS = 80;
  localparam logic [NS_W+1:0] NS_WRAP = NS_PER_SEC;
  localparam int unsigned LINK_IDX_W = $clog2(NUM_LINKS);
  // Units to ns by a multiply, x * 52429 / 2^22, within 1 ns below 2^24
  localparam int unsigned NS_SCALE = 52429;
  localparam int unsigned NS_SHIFT = 22;
  localparam int unsigned UNIT_W = 13;
  // Header, CRC and terminator bytes of a link frame, plus one to round up
  localparam logic [UNIT_W-1:0] LINK_TAIL_BYTES = 10;
  localparam int unsigned HOLD_W = 3;
  // A context is skipped for this many cycles after a dispatch, until its
  // backlog includes the frame and the pick stage has seen it.
  localparam logic [HOLD_W-1:0] HOLD_CYCLES = 3'd3;
  localparam logic [BACKLOG_W-1:0] LEAD_UNITS = BACKLOG_W'(FETCH_LEAD_NS * UNITS_PER_NS);
  localparam logic [BACKLOG_W-1:0] PERIOD_UNITS = BACKLOG_W'(CORE_PERIOD_UNITS);
  // The charge lands four cycles after the dequeue, so the frame's start
  // is taken from the backlog at the dequeue less four periods.
  localparam logic [BACKLOG_W:0] CHARGE_DRAIN = (BACKLOG_W + 1)'(4 * CORE_PERIOD_UNITS);
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef enum logic [1:0] {
    KIND_LINK   = 2'd0,
    KIND_UPLINK = 2'd1,
    KIND_HOST   = 2'd2
  } ctx_kind_e;

  typedef logic [BACKLOG_W-1:0] backlog_t;

  // Context numbering
  function automatic port_t port_of_ctx(input int unsigned c);
    if (c < UPLINK_CTX_BASE) begin
      return port_t'(c / 2);
    end
    return port_t'(c - UPLINK_CTX_BASE + NUM_LINKS);
  endfunction

  function automatic ctx_kind_e kind_of_ctx(input ctx_t c);
    if (c < ctx_t'(UPLINK_CTX_BASE)) begin
      return KIND_LINK;
    end
    if (c < ctx_t'(HOST_CTX)) begin
      return KIND_UPLINK;
    end
    return KIND_HOST;
  endfunction

  // Per-context state
  backlog_t [NUM_CTX-1:0] ctx_backlog;
  logic [NUM_CTX-1:0][HOLD_W-1:0] ctx_hold;
  logic [NUM_CTX-1:0] ctx_open;

  // Classes that feed each context
  logic [NUM_CTX-1:0][NUM_CLASSES-1:0] ctx_class_map;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      if (c < UPLINK_CTX_BASE) begin
        if ((c % 2) == 0) begin
          ctx_class_map[c] = cfg_sched_port[c/2].express_classes;
        end else begin
          ctx_class_map[c] = ~cfg_sched_port[c/2].express_classes;
        end
      end else begin
        ctx_class_map[c] = '1;
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      ctx_open[c] = egress_sched_ctx_ready[c] && (ctx_backlog[c] < LEAD_UNITS)
                    && (ctx_hold[c] == '0);
      if ((c < UPLINK_CTX_BASE) && ((c % 2) == 1)) begin
        ctx_open[c] = ctx_open[c] && !link_sched_hold[c/2];
      end
    end
  end

  // Pick stage: best class per context
  logic   [NUM_CTX-1:0] pick_valid;
  class_t [NUM_CTX-1:0] pick_class;
  logic   [NUM_CTX-1:0] pick_valid_s1;
  class_t [NUM_CTX-1:0] pick_class_s1;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      pick_valid[c] = 1'b0;
      pick_class[c] = '0;
      for (int unsigned k = 0; k < NUM_CLASSES; k++) begin
        if (ctx_class_map[c][k] && eqm_sched_nonempty[port_of_ctx(
                c
            )*NUM_CLASSES+k] && !eqm_sched_busy[port_of_ctx(
                c
            )*NUM_CLASSES+k] && gate_sched_eligible[port_of_ctx(
                c
            )*NUM_CLASSES+k]) begin
          pick_valid[c] = ctx_open[c];
          pick_class[c] = class_t'(k);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_s1 <= '0;
    end else begin
      pick_valid_s1 <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    pick_class_s1 <= pick_class;
  end

  // Serve stage: one context a cycle, express contexts first
  logic   [NUM_CTX-1:0] serve_request;
  logic   [NUM_CTX-1:0] serve_express;
  logic   [NUM_CTX-1:0] serve_masked;
  logic   [NUM_CTX-1:0] serve_grant;
  ctx_t                 serve_ctx;
  class_t               serve_class;
  queue_t               serve_queue;
  logic                 serve_any;
  logic                 serve_room;
  logic                 deq_fire;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      serve_request[c] = pick_valid_s1[c] && (ctx_hold[c] == '0);
      serve_express[c] = serve_request[c] && (c < UPLINK_CTX_BASE) && ((c % 2) == 0);
    end
  end

  assign serve_masked = (serve_express != '0) ? serve_express : serve_request;

  ptl_rr_arb #(
      .N(NUM_CTX)
  ) u_serve_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (serve_masked),
      .advance(deq_fire),
      .grant  (serve_grant)
  );

  always_comb begin
    serve_ctx   = '0;
    serve_class = '0;
    serve_queue = '0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      if (serve_grant[c]) begin
        serve_ctx   = ctx_t'(c);
        serve_class = pick_class_s1[c];
        serve_queue = queue_of(port_of_ctx(c), pick_class_s1[c]);
      end
    end
  end

  // Output buffer room for everything already in flight
  logic                   dispatch_valid_s2;
  logic                   dispatch_valid_s3;
  logic [OUT_COUNT_W-1:0] out_count;
  logic                   out_empty;

  assign serve_room = (32'(out_count) + 32'(dispatch_valid_s2) + 32'(dispatch_valid_s3)) < OUT_DEPTH;

  // The queue is checked again against the current status, since the pick
  // is a cycle old and a refill, flush, gate change or hold may have come
  // since.
  logic serve_held;

  assign serve_held = (serve_ctx < ctx_t'(UPLINK_CTX_BASE)) && serve_ctx[0]
                      && link_sched_hold[serve_ctx[LINK_IDX_W:1]];
  assign serve_any = (serve_grant != '0) && serve_room;
  assign sched_eqm_deq_valid = serve_any && eqm_sched_nonempty[serve_queue]
                               && !eqm_sched_busy[serve_queue] && gate_sched_eligible[serve_queue]
                               && !serve_held;
  assign sched_eqm_deq_queue = serve_queue;
  assign deq_fire = sched_eqm_deq_valid && eqm_sched_deq_ready;

  // Stage 2: wire size and window base
  ctx_t                ctx_s2;
  class_t              class_s2;
  len_t                len_s2;
  backlog_t            backlog_s2;
  logic                express_s2;
  logic                sec_s2;
  logic     [NS_W-1:0] ns_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_valid_s2 <= 1'b0;
    end else begin
      dispatch_valid_s2 <= deq_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (deq_fire) begin
      ctx_s2     <= serve_ctx;
      class_s2   <= serve_class;
      len_s2     <= eqm_sched_head_len[serve_queue];
      backlog_s2 <= ctx_backlog[serve_ctx];
      sec_s2     <= timebase_sched_time.sec[0];
      ns_s2      <= timebase_sched_time.ns;
      if (kind_of_ctx(serve_ctx) == KIND_LINK) begin
        express_s2 <= !serve_ctx[0];
      end else begin
        express_s2 <= cfg_sched_port[port_of_ctx(32'(serve_ctx))].express_classes[serve_class];
      end
    end
  end

  // Wire size in link words, uplink bytes or host words. A link frame of P
  // payload bytes takes 1 + ceil((P + 9) / 2) words, and a control block slot
  // of 4 words is counted ahead of every link frame whether or not it is used.
  logic [UNIT_W-1:0] wire_count;
  logic [UNIT_W-1:0] link_frames;
  logic [UNIT_W-1:0] link_last_payload;
  logic [UNIT_W-1:0] link_words;
  logic [UNIT_W-1:0] padded_len;

  always_comb begin
    link_frames = UNIT_W'((32'(len_s2) + LINK_MAX_PAYLOAD - 1) >> $clog2(LINK_MAX_PAYLOAD));
    link_last_payload = UNIT_W'((32'(len_s2) - 1) & (LINK_MAX_PAYLOAD - 1)) + 1'b1;
    link_words = (link_frames - 1'b1) * UNIT_W'(LINK_FULL_FRAME_WORDS)
                 + UNIT_W'(LINK_FRAME_FIXED_WORDS) + ((link_last_payload + LINK_TAIL_BYTES) >> 1);
    padded_len = (len_s2 < len_t'(MIN_FRAME_BYTES)) ? UNIT_W'(MIN_FRAME_BYTES) : UNIT_W'(len_s2);
    case (kind_of_ctx(
        ctx_s2
    ))
      KIND_LINK:   wire_count = link_words;
      KIND_UPLINK: wire_count = padded_len + UNIT_W'(UPLINK_FRAME_OVERHEAD);
      KIND_HOST:   wire_count = UNIT_W'((32'(len_s2) + 7) >> 3);
      default:     wire_count = UNIT_W'((32'(len_s2) + 7) >> 3);
    endcase
  end

  // Stage 3: wire time and window open
  ctx_t                    ctx_s3;
  class_t                  class_s3;
  queue_t                  queue_s3;
  logic                    express_s3;
  logic      [ UNIT_W-1:0] wire_count_s3;
  ctx_kind_e               kind_s3;
  logic      [   NS_W-1:0] ns_s3;
  logic                    sec_s3;
  logic      [   NS_W-1:0] backlog_ns_s3;
  logic      [BACKLOG_W:0] charge_base_s3;
  qentry_t                 entry_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_valid_s3 <= 1'b0;
    end else begin
      dispatch_valid_s3 <= dispatch_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch_valid_s2) begin
      ctx_s3         <= ctx_s2;
      class_s3       <= class_s2;
      express_s3     <= express_s2;
      wire_count_s3  <= wire_count;
      kind_s3        <= kind_of_ctx(ctx_s2);
      ns_s3          <= ns_s2;
      sec_s3         <= sec_s2;
      backlog_ns_s3  <= NS_W'((48'(backlog_s2) * 48'(NS_SCALE)) >> NS_SHIFT);
      charge_base_s3 <= {1'b0, backlog_s2} - CHARGE_DRAIN;
    end
  end

  // The dequeued entry arrives one cycle after the dequeue, with stage 2
  always_ff @(posedge clk) begin
    if (eqm_sched_entry_valid) begin
      queue_s3 <= eqm_sched_entry_queue;
      entry_s3 <= eqm_sched_entry;
    end
  end

  logic [BACKLOG_W-1:0] wire_units;
  logic [   UNIT_W-1:0] unit_time;
  logic [       NS_W:0] open_wrapped;
  logic [     NS_W-1:0] open_sum;
  logic [     NS_W+1:0] open_sum_wrapped;

  always_comb begin
    case (kind_s3)
      KIND_LINK:   unit_time = UNIT_W'(LINK_WORD_UNITS);
      KIND_UPLINK: unit_time = UNIT_W'(UPLINK_BYTE_UNITS);
      KIND_HOST:   unit_time = UNIT_W'(HOST_WORD_UNITS);
      default:     unit_time = UNIT_W'(HOST_WORD_UNITS);
    endcase
    wire_units = BACKLOG_W'(wire_count_s3) * BACKLOG_W'(unit_time);
  end

  // Nanoseconds wrap at one second, and the seconds bit follows
  always_comb begin
    open_sum         = ns_s3 + backlog_ns_s3;
    open_sum_wrapped = {2'b0, ns_s3} + {2'b0, backlog_ns_s3} - NS_WRAP;
    if (open_sum_wrapped[NS_W+1]) begin
      open_wrapped = {sec_s3, open_sum};
    end else begin
      open_wrapped = {!sec_s3, open_sum_wrapped[NS_W-1:0]};
    end
  end

  dispatch_t dispatch_s3;

  always_comb begin
    dispatch_s3               = '0;
    dispatch_s3.ctx           = ctx_s3;
    dispatch_s3.qid         = queue_s3;
    dispatch_s3.entry         = entry_s3;
    dispatch_s3.meta.gated    = 1'b0;
    dispatch_s3.meta.win_open = open_wrapped;
    dispatch_s3.meta.win_span = '1;
    dispatch_s3.meta.tclass   = class_s3;
    dispatch_s3.meta.express  = express_s3;
  end

  // Room is checked against the count before each dequeue
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_full;
  /* verilator lint_on UNUSEDSIGNAL */

  ptl_fifo #(
      .WIDTH($bits(dispatch_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (dispatch_valid_s3),
      .push_data(dispatch_s3),
      .full     (out_full),
      .pop      (egress_sched_dispatch_ready && !out_empty),
      .pop_data (sched_egress_dispatch),
      .empty    (out_empty),
      .count    (out_count)
  );

  assign sched_egress_dispatch_valid = !out_empty;

  // Stage 4: backlog charge
  logic                   charge_valid_s4;
  ctx_t                   charge_ctx_s4;
  backlog_t               charge_units_s4;
  logic     [BACKLOG_W:0] charge_base_s4;
  logic     [BACKLOG_W:0] charge_sum;
  backlog_t               charged_backlog;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_valid_s4 <= 1'b0;
    end else begin
      charge_valid_s4 <= dispatch_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch_valid_s3) begin
      charge_ctx_s4   <= ctx_s3;
      charge_units_s4 <= wire_units;
      charge_base_s4  <= charge_base_s3;
    end
  end

  // A negative sum means the frame ends before the charge lands
  assign charge_sum      = charge_base_s4 + {1'b0, charge_units_s4};
  assign charged_backlog = charge_sum[BACKLOG_W] ? '0 : charge_sum[BACKLOG_W-1:0];

  // Backlog drains by one core period a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_backlog <= '0;
      ctx_hold    <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        if (charge_valid_s4 && (charge_ctx_s4 == ctx_t'(c))) begin
          ctx_backlog[c] <= charged_backlog;
        end else begin
          ctx_backlog[c] <= (ctx_backlog[c] > PERIOD_UNITS) ? (ctx_backlog[c] - PERIOD_UNITS) : '0;
        end
        if (deq_fire && (serve_ctx == ctx_t'(c))) begin
          ctx_hold[c] <= HOLD_CYCLES;
        end else if (ctx_hold[c] != '0) begin
          ctx_hold[c] <= ctx_hold[c] - 1'b1;
        end
      end
    end
  end

endmodule
