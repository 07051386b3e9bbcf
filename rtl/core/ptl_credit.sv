// Credit manager of the endpoint links. Toward each endpoint it keeps the
// cumulative granted and consumed counts per class, charges a frame in the
// cycle the scheduler dequeues it and tells the scheduler which link queues
// have credit for their head frame. Toward the hub it grants the endpoints
// credit for the hub's own receive space and reports that credit to
// admission as promised. Errors of the credit rules go to the interrupt unit
// and the port counters.
module ptl_credit
  import ptl_pkg::*;
  import ptl_credit_pkg::*;
#(
    parameter credit_t SPACE_RESET = 16'd32,
    parameter logic [WINDOW_W-1:0] WINDOW_RESET = 14'd32,
    parameter logic [REG_ADDR_W-1:0] WINDOW_BASE = 16'h11C0
) (
    input logic clk,
    input logic rst_n,

    // Credit events of the links, one per link and cycle, always taken
    input logic      [NUM_LINKS-1:0] events_credit_valid,
    input port_evt_t [NUM_LINKS-1:0] events_credit_evt,
    input logic      [NUM_LINKS-1:0] events_credit_link_up,

    // Grants and syncs toward the links
    output logic      [NUM_LINKS-1:0] credit_xing_evt_valid,
    output port_evt_t [NUM_LINKS-1:0] credit_xing_evt,
    input  logic      [NUM_LINKS-1:0] xing_credit_evt_ready,

    // Dequeue snoop and eligibility
    input  logic                    sched_eqm_deq_valid,
    input  queue_t                  sched_eqm_deq_queue,
    input  logic                    eqm_sched_deq_ready,
    // Only the heads of link queues are charged
    /* verilator lint_off UNUSEDSIGNAL */
    input  len_t   [NUM_QUEUES-1:0] eqm_sched_head_len,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic   [NUM_QUEUES-1:0] credit_sched_eligible,

    // Hub grant policy
    input port_cfg_t  [NUM_LINKS-1:0]       cfg_credit_port,
    input logic       [NUM_LINKS-1:0][31:0] cfg_credit_fanout,
    input logic       [     NS_W-1:0]       cfg_credit_sync_period,
    input threshold_t [NUM_PAIRS-1:0]       cfg_credit_in_threshold,
    input logic       [     CELL_W:0]       bufmgr_credit_free_cells,
    input logic       [     DESC_W:0]       bufmgr_credit_free_desc,

    // Cells in use by ingress pair
    input logic    ingress_admit_commit_valid,
    // Only the port, class and cell count of a commit matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input commit_t ingress_admit_commit,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    admit_ingress_commit_ready,
    input logic    bufmgr_admit_freed_valid,
    input freed_t  bufmgr_admit_freed,

    output logic [CELL_W:0] credit_admit_promised_cells,
    output logic [DESC_W:0] credit_admit_promised_desc,

    // Promise descriptors released by link returns
    output logic   [NUM_LINKS-1:0]           credit_admit_released_valid,
    output class_t [NUM_LINKS-1:0]           credit_admit_released_class,
    output logic   [NUM_LINKS-1:0][DESC_W:0] credit_admit_released_desc,

    input  reg_req_t reg_req,
    output reg_rsp_t reg_rsp,

    output logic     credit_irq_err_valid,
    output err_evt_t credit_irq_err,

    output logic        credit_stats_count_valid,
    output logic [15:0] credit_stats_count_index,
    output logic [15:0] credit_stats_count_amount,
    input  logic        stats_credit_count_ready
);

  // A link gains at most one clamp a cycle, so its count wraps only after
  // 65,535 cycles without a take, far longer than the statistics unit holds a
  // waiting source
  localparam int unsigned PENDING_W = 16;

  // Link events by kind
  logic    [NUM_LINKS-1:0] link_grant;
  logic    [NUM_LINKS-1:0] link_sync;
  logic    [NUM_LINKS-1:0] link_giveback;
  logic    [NUM_LINKS-1:0] link_return;
  logic    [NUM_LINKS-1:0] link_restart;
  class_t  [NUM_LINKS-1:0] link_class;
  credit_t [NUM_LINKS-1:0] link_value;

  // Grants and syncs of an endpoint that reach the core while its link is
  // not up were received before the link went down. We drop them, because
  // after a core reset or a re-sync without state they would be checked
  // against the new counts, and a kept-state resume sends a sync anyway.
  always_comb begin
    for (int unsigned l = 0; l < NUM_LINKS; l++) begin
      link_grant[l] = events_credit_valid[l] && events_credit_link_up[l]
                      && (events_credit_evt[l].kind == EVT_CREDIT_GRANT);
      link_sync[l] = events_credit_valid[l] && events_credit_link_up[l]
                     && (events_credit_evt[l].kind == EVT_CREDIT_SYNC);
      link_giveback[l] = events_credit_valid[l]
                         && (events_credit_evt[l].kind == EVT_CREDIT_GIVEBACK);
      link_return[l] = events_credit_valid[l] && (events_credit_evt[l].kind == EVT_CREDIT_RETURN);
      link_restart[l] = events_credit_valid[l] && (events_credit_evt[l].kind == EVT_RESYNC);
      link_class[l] = events_credit_evt[l].tclass;
      link_value[l] = events_credit_evt[l].value[CREDIT_W-1:0];
    end
  end

  // Dequeue snoop, charged in the cycle of the dequeue
  logic [NUM_PAIRS-1:0] deq_hit;

  always_comb begin
    for (int unsigned k = 0; k < NUM_PAIRS; k++) begin
      deq_hit[k] = sched_eqm_deq_valid && eqm_sched_deq_ready
                   && (sched_eqm_deq_queue == queue_t'(k));
    end
  end

  // Committed and freed cells of link ingress
  logic                    commit_valid_s1;
  pair_t                   commit_pair_s1;
  logic   [CELL_CNT_W-1:0] commit_cells_s1;
  logic                    freed_valid_s1;
  pair_t                   freed_pair_s1;
  logic   [CELL_CNT_W-1:0] freed_cells_s1;
  class_t                  commit_class;

  assign commit_class = ingress_admit_commit.meta.class_valid ? ingress_admit_commit.meta.tclass :
      ingress_admit_commit.parse.tclass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_valid_s1 <= 1'b0;
      freed_valid_s1  <= 1'b0;
    end else begin
      commit_valid_s1 <= ingress_admit_commit_valid && admit_ingress_commit_ready
          && (ingress_admit_commit.in_port < port_t'(NUM_LINKS));
      freed_valid_s1 <= bufmgr_admit_freed_valid
          && (bufmgr_admit_freed.in_port < port_t'(NUM_LINKS));
    end
  end

  always_ff @(posedge clk) begin
    if (ingress_admit_commit_valid) begin
      commit_pair_s1  <= pair_of(link_t'(ingress_admit_commit.in_port), commit_class);
      commit_cells_s1 <= ingress_admit_commit.cells;
    end
    if (bufmgr_admit_freed_valid) begin
      freed_pair_s1  <= pair_of(link_t'(bufmgr_admit_freed.in_port), bufmgr_admit_freed.tclass);
      freed_cells_s1 <= bufmgr_admit_freed.cells;
    end
  end

  // Copies dispatched to each link context, counted modulo 256. The counts
  // of a link are taken when it restarts and sent back with the restart
  // marker, so the link knows how many copies charged to the old counts it
  // still has to drop.
  logic [NUM_LINKS-1:0][1:0][7:0] dispatch_count;
  logic [NUM_LINKS-1:0][1:0][7:0] dispatch_next;
  logic [NUM_LINKS-1:0][   15:0]  marker_count;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LINKS; l++) begin
      dispatch_next[l] = dispatch_count[l];
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        if (deq_hit[l*NUM_CLASSES+c]) begin
          if (cfg_credit_port[l].express_classes[c]) begin
            dispatch_next[l][0] = dispatch_count[l][0] + 1'b1;
          end else begin
            dispatch_next[l][1] = dispatch_count[l][1] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_count <= '0;
      marker_count   <= '0;
    end else begin
      dispatch_count <= dispatch_next;
      for (int unsigned l = 0; l < NUM_LINKS; l++) begin
        if (link_restart[l]) begin
          marker_count[l] <= dispatch_next[l];
        end
      end
    end
  end

  // Register window
  credit_t [NUM_PAIRS-1:0]               tx_granted;
  credit_t [NUM_PAIRS-1:0]               tx_consumed;
  credit_t [NUM_PAIRS-1:0]               hub_granted;
  credit_t [NUM_PAIRS-1:0]               cfg_space;
  logic    [NUM_PAIRS-1:0][WINDOW_W-1:0] cfg_window;

  ptl_credit_window #(
      .BASE        (WINDOW_BASE),
      .SPACE_RESET (SPACE_RESET),
      .WINDOW_RESET(WINDOW_RESET)
  ) u_window (
      .clk        (clk),
      .rst_n      (rst_n),
      .reg_req    (reg_req),
      .reg_rsp    (reg_rsp),
      .tx_granted (tx_granted),
      .tx_consumed(tx_consumed),
      .hub_granted(hub_granted),
      .cfg_space  (cfg_space),
      .cfg_window (cfg_window)
  );

  // Credit toward the endpoints
  logic        [NUM_PAIRS-1:0] pair_eligible;
  credit_err_t [NUM_LINKS-1:0] tx_err;

  ptl_credit_tx u_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .link_restart (link_restart),
      .link_grant   (link_grant),
      .link_sync    (link_sync),
      .link_giveback(link_giveback),
      .link_class   (link_class),
      .link_value   (link_value),
      .deq_hit      (deq_hit),
      .cfg_space    (cfg_space),
      .head_len     (eqm_sched_head_len[NUM_PAIRS-1:0]),
      .tx_granted   (tx_granted),
      .tx_consumed  (tx_consumed),
      .pair_eligible(pair_eligible),
      .tx_err       (tx_err)
  );

  always_comb begin
    credit_sched_eligible = '1;
    credit_sched_eligible[NUM_PAIRS-1:0] = pair_eligible;
  end

  // Hub grants toward the endpoints, and the restart marker that ends the
  // link's drop of copies charged before a re-sync without state
  logic    [NUM_LINKS-1:0][NUM_CLASSES-1:0] cfg_hold;
  fanout_t [NUM_LINKS-1:0][NUM_CLASSES-1:0] cfg_fanout;
  logic                                     config_err_valid;
  config_flags_t                            config_err_flags;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LINKS; l++) begin
      cfg_hold[l] = cfg_credit_port[l].hold_classes;
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        cfg_fanout[l][c] = cfg_credit_fanout[l][FANOUT_W*c+:FANOUT_W];
      end
    end
  end

  // A pair never promises more than NUM_DESC descriptors, so the clamp to the
  // port width never acts
  promise_desc_t [NUM_LINKS-1:0] released_desc;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LINKS; l++) begin
      credit_admit_released_desc[l] = (released_desc[l] > PROMISE_DESC_W'(NUM_DESC)) ?
          (DESC_W + 1)'(NUM_DESC) : (DESC_W + 1)'(released_desc[l]);
    end
  end

  ptl_credit_grant u_grant (
      .clk            (clk),
      .rst_n          (rst_n),
      .link_up        (events_credit_link_up),
      .cfg_sync_period(cfg_credit_sync_period),
      .link_restart   (link_restart),
      .marker_count   (marker_count),
      .return_valid   (link_return),
      .return_class   (link_class),
      .return_cells   (link_value),
      .commit_valid   (commit_valid_s1),
      .commit_pair    (commit_pair_s1),
      .commit_cells   (commit_cells_s1),
      .freed_valid    (freed_valid_s1),
      .freed_pair     (freed_pair_s1),
      .freed_cells    (freed_cells_s1),
      .cfg_hold       (cfg_hold),
      .cfg_fanout     (cfg_fanout),
      .cfg_threshold  (cfg_credit_in_threshold),
      .cfg_window     (cfg_window),
      .free_cells     (bufmgr_credit_free_cells),
      .free_desc      (bufmgr_credit_free_desc),
      .grant_evt_valid(credit_xing_evt_valid),
      .grant_evt      (credit_xing_evt),
      .grant_evt_ready(xing_credit_evt_ready),
      .hub_granted    (hub_granted),
      .promised_cells  (credit_admit_promised_cells),
      .promised_desc   (credit_admit_promised_desc),
      .released_valid  (credit_admit_released_valid),
      .released_class  (credit_admit_released_class),
      .released_desc   (released_desc),
      .config_err_valid(config_err_valid),
      .config_err_flags(config_err_flags)
  );

  // Error reports. The first error of a link waits for its turn and later
  // ones only count, since the status bit is sticky anyway. The
  // configuration error takes the last requester of the arbiter.
  localparam int unsigned ERR_SOURCES = NUM_LINKS + 1;
  localparam int unsigned CONFIG_SOURCE = NUM_LINKS;

  logic          [ERR_SOURCES-1:0]                err_pending;
  err_kind_e     [  NUM_LINKS-1:0]                err_kind;
  class_t        [  NUM_LINKS-1:0]                err_class;
  logic          [ERR_SOURCES-1:0]                err_grant;
  config_flags_t                                  config_pending_flags;
  logic          [  NUM_LINKS-1:0][PENDING_W-1:0] count_pending;
  logic          [  NUM_LINKS-1:0]                count_request;
  logic          [  NUM_LINKS-1:0]                count_pick;
  logic          [  NUM_LINKS-1:0]                count_grant;
  logic                                           count_free;

  ptl_rr_arb #(
      .N(ERR_SOURCES)
  ) u_err_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (err_pending),
      .advance(1'b1),
      .grant  (err_grant)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_pending <= '0;
    end else begin
      for (int unsigned l = 0; l < NUM_LINKS; l++) begin
        if (err_grant[l]) begin
          err_pending[l] <= 1'b0;
        end else if (tx_err[l].over || tx_err[l].under) begin
          err_pending[l] <= 1'b1;
        end
      end
      if (config_err_valid) begin
        err_pending[CONFIG_SOURCE] <= 1'b1;
      end else if (err_grant[CONFIG_SOURCE]) begin
        err_pending[CONFIG_SOURCE] <= 1'b0;
      end
    end
  end

  // A configuration error that meets a waiting one reports the flags of both
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_pending_flags <= '0;
    end else if (config_err_valid) begin
      config_pending_flags <= err_pending[CONFIG_SOURCE] && !err_grant[CONFIG_SOURCE] ?
          config_pending_flags | config_err_flags : config_err_flags;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < NUM_LINKS; l++) begin
      if (!err_pending[l] && (tx_err[l].over || tx_err[l].under)) begin
        err_kind[l]  <= tx_err[l].over ? ERR_CREDIT_OVER : ERR_CREDIT_UNDER;
        err_class[l] <= tx_err[l].tclass;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_irq_err_valid <= 1'b0;
      credit_irq_err       <= '0;
    end else begin
      credit_irq_err_valid <= err_pending != '0;
      for (int unsigned l = 0; l < NUM_LINKS; l++) begin
        if (err_grant[l]) begin
          credit_irq_err <= '{kind: err_kind[l], port: port_t'(l), index: 16'(err_class[l])};
        end
      end
      if (err_grant[CONFIG_SOURCE]) begin
        credit_irq_err <= '{kind: ERR_CONFIG, port: '0, index: 16'(config_pending_flags)};
      end
    end
  end

  // Counter increments accumulate per link until the link's turn, and no
  // turn is taken while the count output is held
  always_comb begin
    for (int unsigned l = 0; l < NUM_LINKS; l++) begin
      count_request[l] = (count_pending[l] != '0);
    end
  end

  assign count_free = !credit_stats_count_valid || stats_credit_count_ready;

  ptl_rr_arb #(
      .N(NUM_LINKS)
  ) u_count_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (count_request),
      .advance(count_free),
      .grant  (count_pick)
  );

  assign count_grant = count_free ? count_pick : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_pending             <= '0;
      credit_stats_count_valid  <= 1'b0;
      credit_stats_count_index  <= '0;
      credit_stats_count_amount <= '0;
    end else begin
      credit_stats_count_valid <= (count_grant != '0) || !count_free;
      for (int unsigned l = 0; l < NUM_LINKS; l++) begin
        logic increment;
        increment = tx_err[l].over || tx_err[l].under;
        if (count_grant[l]) begin
          count_pending[l]          <= PENDING_W'(increment);
          credit_stats_count_index  <= stats_port_index(port_t'(l), STATS_CREDIT_CLAMPS);
          credit_stats_count_amount <= count_pending[l];
        end else if (increment && (count_pending[l] != '1)) begin
          count_pending[l] <= count_pending[l] + 1'b1;
        end
      end
    end
  end

endmodule
