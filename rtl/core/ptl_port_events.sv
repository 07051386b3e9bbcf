// Port event hub. Every port's event stream lands here: started, done and
// miss reports go straight to the scheduler context they belong to, link
// state and faults become port status and the port-down flush after the
// hold-off, and the rarer events (errors, transmit stamps, counters) wait in
// one register per port for a round-robin slot. The transmit timestamp FIFO
// and its register window live here too.
module ptl_port_events
  import ptl_pkg::*;
#(
    parameter int unsigned TICK_CYCLES = 320,
    parameter int unsigned TXTS_DEPTH  = 16
) (
    input logic clk,
    input logic rst_n,

    input  logic      [NUM_PORTS-1:0] xing_core_evt_valid,
    input  port_evt_t [NUM_PORTS-1:0] xing_core_evt,
    output logic      [NUM_PORTS-1:0] core_xing_evt_ready,
    input  logic      [NUM_PORTS-1:0] xing_core_port_up,
    input  port_cfg_t [NUM_PORTS-1:0] cfg_port,
    // Only the seconds widen the compact transmit stamps
    /* verilator lint_off UNUSEDSIGNAL */
    input  ptp_time_t                 timebase_time,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic      [NUM_CTX-1:0] events_sched_valid,
    output port_evt_t [NUM_CTX-1:0] events_sched_evt,

    output logic      [NUM_LINKS-1:0] events_credit_valid,
    output port_evt_t [NUM_LINKS-1:0] events_credit_evt,

    output logic [NUM_PORTS-1:0]      events_port_ready,
    output logic [NUM_PORTS-1:0]      events_port_flush,
    output logic [NUM_PORTS-1:0][6:0] events_port_status,

    output logic     events_irq_err_valid,
    output err_evt_t events_irq_err,

    output logic        events_stats_count_valid,
    output logic [15:0] events_stats_count_index,
    output logic [15:0] events_stats_count_amount,
    input  logic        stats_events_count_ready,

    // Copies lost in a reset of a port domain
    input  logic [NUM_LINKS-1:0] sched_events_putback_kept,
    input  logic [  NUM_CTX-1:0] egress_events_handed,
    input  logic [  NUM_CTX-1:0] egress_events_poisoned,
    input  logic [  NUM_CTX-1:0] egress_events_dropped,
    input  logic [  NUM_CTX-1:0] egress_events_poison_open,
    input  logic [  NUM_CTX-1:0] egress_events_poison_dropped,
    output logic                 events_stats_loss_valid,
    output logic [         15:0] events_stats_loss_index,
    output logic [         15:0] events_stats_loss_amount,
    input  logic                 stats_events_loss_ready,

    input  reg_req_t reg_req,
    output reg_rsp_t reg_rsp
);

  localparam int unsigned TICK_W = $clog2(TICK_CYCLES);
  localparam int unsigned TXTS_W = $clog2(TXTS_DEPTH + 1);
  localparam logic [REG_ADDR_W-1:0] TXTS_STATUS = 16'h00C0;
  localparam logic [REG_ADDR_W-1:0] TXTS_INFO = 16'h00C4;
  localparam logic [REG_ADDR_W-1:0] TXTS_NS = 16'h00C8;
  localparam logic [REG_ADDR_W-1:0] TXTS_SEC = 16'h00CC;
  localparam logic [1:0] STATE_DOWN = 2'd0;
  localparam logic [1:0] STATE_UP = 2'd2;

  typedef struct packed {
    port_t            port;
    logic [7:0]       tag;
    logic [SEC_W-1:0] sec;
    logic [NS_W-1:0]  ns;
  } txts_t;

  function automatic ctx_t ctx_of(input int unsigned port, input logic express);
    if (port < NUM_LINKS) return ctx_t'(2 * port + (express ? 0 : 1));
    if (port < NUM_NET_PORTS) return ctx_t'(UPLINK_CTX_BASE + port - NUM_LINKS);
    return ctx_t'(HOST_CTX);
  endfunction

  // Microsecond tick
  logic [TICK_W-1:0] tick_count;
  logic              tick;

  assign tick = (tick_count == TICK_W'(TICK_CYCLES - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count <= '0;
    end else begin
      tick_count <= tick ? '0 : tick_count + 1'b1;
    end
  end

  // Event classes
  logic      [NUM_PORTS-1:0] evt_timing;
  logic      [NUM_PORTS-1:0] evt_state;
  logic      [NUM_PORTS-1:0] evt_shared;
  logic      [NUM_PORTS-1:0] evt_credit;
  logic      [NUM_PORTS-1:0] pending_valid;
  logic      [NUM_PORTS-1:0] pending_count;
  port_evt_t [NUM_PORTS-1:0] pending_evt;
  logic      [NUM_PORTS-1:0] pending_request;
  logic      [NUM_PORTS-1:0] pending_grant;
  logic                      shared_advance;
  logic                      count_free;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      evt_timing[p] = xing_core_evt[p].kind inside {EVT_STARTED, EVT_DONE, EVT_MISS, EVT_PUTBACK};
      evt_state[p] = (xing_core_evt[p].kind == EVT_LINK_STATE);
      evt_shared[p] = xing_core_evt[p].kind inside {EVT_ERROR, EVT_TX_TSTAMP, EVT_STAT};
      evt_credit[p] = (p < NUM_LINKS) && (xing_core_evt[p].kind inside {
          EVT_CREDIT_RETURN, EVT_CREDIT_GRANT, EVT_CREDIT_SYNC, EVT_CREDIT_GIVEBACK, EVT_RESYNC});
      // A count can wait long for the statistics unit, so timing and credit
      // events, which never use the pending register, are taken past it
      core_xing_evt_ready[p] = !pending_valid[p]
                               || (pending_count[p] && (evt_timing[p] || evt_credit[p]));
    end
  end

  // Timing reports to the scheduler
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_sched_valid <= '0;
    end else begin
      events_sched_valid <= '0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (xing_core_evt_valid[p] && core_xing_evt_ready[p] && evt_timing[p]) begin
          events_sched_valid[ctx_of(p, xing_core_evt[p].express)] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (xing_core_evt_valid[p] && evt_timing[p]) begin
        events_sched_evt[ctx_of(p, xing_core_evt[p].express)] <= xing_core_evt[p];
      end
    end
  end

  // Credit events of the endpoint links
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_credit_valid <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_LINKS; i++) begin
        events_credit_valid[i] <= xing_core_evt_valid[i] && core_xing_evt_ready[i] && evt_credit[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NUM_LINKS; i++) begin
      if (xing_core_evt_valid[i] && evt_credit[i]) events_credit_evt[i] <= xing_core_evt[i];
    end
  end

  // Link state, faults and the down hold-off
  logic [NUM_PORTS-1:0][ 1:0] link_state;
  logic [NUM_PORTS-1:0]       local_fault;
  logic [NUM_PORTS-1:0]       remote_fault;
  logic [NUM_PORTS-1:0][16:0] down_us;
  logic [NUM_PORTS-1:0]       flushed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_state   <= '0;
      local_fault  <= '0;
      remote_fault <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (!xing_core_port_up[p]) begin
          link_state[p]   <= STATE_DOWN;
          local_fault[p]  <= 1'b0;
          remote_fault[p] <= 1'b0;
        end else if (xing_core_evt_valid[p] && core_xing_evt_ready[p] && evt_state[p]) begin
          link_state[p]   <= xing_core_evt[p].value[0] ? STATE_UP : xing_core_evt[p].value[2:1];
          local_fault[p]  <= (xing_core_evt[p].code == 8'd1);
          remote_fault[p] <= (xing_core_evt[p].code == 8'd2);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (p == HOST_PORT) begin
        events_port_ready[p] = xing_core_port_up[p];
      end else begin
        events_port_ready[p] = xing_core_port_up[p] && (link_state[p] == STATE_UP);
      end
      events_port_status[p] = {
        flushed[p], 1'b0, remote_fault[p], local_fault[p], link_state[p], events_port_ready[p]
      };
    end
  end

  // The tick runs free and can come right after the port went down, so we
  // wait for one tick more and flush up to 1 us late, never early. A hold-off
  // of zero flushes at once.
  logic [NUM_PORTS-1:0] holdoff_over;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      holdoff_over[p] = (cfg_port[p].down_holdoff_us == '0)
                        || (down_us[p] > 17'(cfg_port[p].down_holdoff_us));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      down_us           <= '0;
      flushed           <= '0;
      events_port_flush <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (events_port_ready[p]) begin
          down_us[p]           <= '0;
          events_port_flush[p] <= 1'b0;
          flushed[p]           <= 1'b0;
        end else begin
          if (tick && !events_port_flush[p]) down_us[p] <= down_us[p] + 1'b1;
          if (holdoff_over[p]) begin
            events_port_flush[p] <= 1'b1;
            flushed[p]           <= 1'b1;
          end
        end
      end
    end
  end

  // Shared events wait one per port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid <= '0;
      pending_count <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (pending_grant[p]) begin
          pending_valid[p] <= 1'b0;
        end else if (xing_core_evt_valid[p] && core_xing_evt_ready[p] && evt_shared[p]) begin
          pending_valid[p] <= 1'b1;
          pending_count[p] <= (xing_core_evt[p].kind == EVT_STAT);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (xing_core_evt_valid[p] && core_xing_evt_ready[p] && evt_shared[p]) begin
        pending_evt[p] <= xing_core_evt[p];
      end
    end
  end

  // Counts sit out while the count output is held, so errors and stamps of
  // other ports still go
  assign count_free = !events_stats_count_valid || stats_events_count_ready;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      pending_request[p] = pending_valid[p] && (count_free || !pending_count[p]);
    end
  end

  ptl_rr_arb #(
      .N(NUM_PORTS)
  ) u_shared_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (pending_request),
      .advance(shared_advance),
      .grant  (pending_grant)
  );

  assign shared_advance = |pending_request;

  // Class and kind bits of a shared event go unused

  /* verilator lint_off UNUSEDSIGNAL */

  port_evt_t shared_evt;

  /* verilator lint_on UNUSEDSIGNAL */
  port_t     shared_port;

  always_comb begin
    shared_evt  = '0;
    shared_port = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (pending_grant[p]) begin
        shared_evt  = pending_evt[p];
        shared_port = port_t'(p);
      end
    end
  end

  // Port-down errors wait per port for a cycle without a port error. A port
  // that goes down again before its error is out raises it once.
  logic  [NUM_PORTS-1:0] ready_q;
  logic  [NUM_PORTS-1:0] down_pending;
  logic  [NUM_PORTS-1:0] down_sent;
  logic                  shared_error;
  logic                  shared_count;
  logic                  down_send;
  port_t                 down_port;

  assign shared_error = shared_advance && (shared_evt.kind == EVT_ERROR);
  assign shared_count = shared_advance && (shared_evt.kind == EVT_STAT);
  assign down_send = (down_pending != '0) && !shared_error;

  // Lowest port first
  always_comb begin
    down_port = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (down_pending[p]) down_port = port_t'(p);
    end
    down_sent = '0;
    down_sent[down_port] = down_send;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q      <= '0;
      down_pending <= '0;
    end else begin
      ready_q      <= events_port_ready;
      down_pending <= (down_pending & ~down_sent) | (ready_q & ~events_port_ready);
    end
  end

  // Errors and counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_irq_err_valid     <= 1'b0;
      events_stats_count_valid <= 1'b0;
    end else begin
      events_irq_err_valid     <= shared_error || down_send;
      events_stats_count_valid <= shared_count || !count_free;
    end
  end

  always_ff @(posedge clk) begin
    if (shared_error) begin
      events_irq_err.kind  <= err_kind_e'(shared_evt.code[4:0]);
      events_irq_err.port  <= shared_port;
      events_irq_err.index <= shared_evt.value[15:0];
    end else if (down_send) begin
      events_irq_err.kind  <= ERR_PORT_DOWN;
      events_irq_err.port  <= down_port;
      events_irq_err.index <= '0;
    end
    if (shared_count) begin
      events_stats_count_index  <= 16'(64 * shared_port) + 16'(shared_evt.code[5:0]);
      events_stats_count_amount <= shared_evt.value[15:0];
    end
  end

  // Copies handed to each port that it has not counted yet. Port p takes
  // contexts 2p and 2p+1, so an uplink or the host port has only the first.
  logic      [  NUM_PORTS-1:0] stat_taken;
  port_evt_t [  NUM_PORTS-1:0] stat_taken_evt;
  logic      [  NUM_PORTS-1:0] loss_down;
  logic      [  NUM_PORTS-1:0] loss_kept;
  logic      [  NUM_PORTS-1:0] report_valid;
  port_evt_t [  NUM_PORTS-1:0] report_evt;
  logic      [2*NUM_PORTS-1:0] loss_handed;
  logic      [2*NUM_PORTS-1:0] loss_poisoned;
  logic      [2*NUM_PORTS-1:0] loss_dropped;
  logic      [2*NUM_PORTS-1:0] loss_poison_open;
  logic      [2*NUM_PORTS-1:0] loss_poison_dropped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_taken <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        stat_taken[p] <= xing_core_evt_valid[p] && core_xing_evt_ready[p]
                         && (xing_core_evt[p].kind == EVT_STAT);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (xing_core_evt_valid[p] && core_xing_evt_ready[p]) stat_taken_evt[p] <= xing_core_evt[p];
    end
  end

  always_comb begin
    loss_kept           = '0;
    report_valid        = '0;
    report_evt          = '0;
    loss_handed         = '0;
    loss_poisoned       = '0;
    loss_dropped        = '0;
    loss_poison_open    = '0;
    loss_poison_dropped = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      loss_down[p] = !xing_core_port_up[p];
    end
    for (int unsigned i = 0; i < NUM_LINKS; i++) begin
      loss_kept[i]    = sched_events_putback_kept[i];
      report_valid[i] = events_sched_valid[2*i+1];
      report_evt[i]   = events_sched_evt[2*i+1];
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned e = 0; e < 2; e++) begin
        if ((p < NUM_LINKS) || (e == 0)) begin
          loss_handed[2*p+e]         = egress_events_handed[ctx_of(p, e==0)];
          loss_poisoned[2*p+e]       = egress_events_poisoned[ctx_of(p, e==0)];
          loss_dropped[2*p+e]        = egress_events_dropped[ctx_of(p, e==0)];
          loss_poison_open[2*p+e]    = egress_events_poison_open[ctx_of(p, e==0)];
          loss_poison_dropped[2*p+e] = egress_events_poison_dropped[ctx_of(p, e==0)];
        end
      end
    end
  end

  ptl_link_loss #(
      .NUM(NUM_PORTS)
  ) u_link_loss (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .port_down              (loss_down),
      .putback_kept           (loss_kept),
      .stat_valid             (stat_taken),
      .stat_evt               (stat_taken_evt),
      .report_valid           (report_valid),
      .report_evt             (report_evt),
      .egress_handed          (loss_handed),
      .egress_poisoned        (loss_poisoned),
      .egress_dropped         (loss_dropped),
      .egress_poison_open     (loss_poison_open),
      .egress_poison_dropped  (loss_poison_dropped),
      .loss_stats_count_valid (events_stats_loss_valid),
      .loss_stats_count_index (events_stats_loss_index),
      .loss_stats_count_amount(events_stats_loss_amount),
      .loss_stats_count_ready (stats_events_loss_ready)
  );

  // Transmit timestamp FIFO. The port's compact stamp is widened with the
  // seconds of core time, because a stamp is never older than a second.
  logic               txts_push;
  txts_t              txts_in;
  logic               txts_full;
  logic               txts_pop;
  txts_t              txts_head;
  logic               txts_empty;
  logic  [TXTS_W-1:0] txts_count;
  logic               txts_overflow;
  logic  [       1:0] sec_back;

  assign sec_back = timebase_time.sec[1:0] - shared_evt.value[31:30];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txts_push <= 1'b0;
    end else begin
      txts_push <= shared_advance && (shared_evt.kind == EVT_TX_TSTAMP);
    end
  end

  always_ff @(posedge clk) begin
    if (shared_advance) begin
      txts_in.port <= shared_port;
      txts_in.tag  <= shared_evt.code;
      txts_in.sec  <= timebase_time.sec - SEC_W'(sec_back);
      txts_in.ns   <= shared_evt.value[NS_W-1:0];
    end
  end

  ptl_fifo #(
      .WIDTH($bits(txts_t)),
      .DEPTH(TXTS_DEPTH)
  ) u_txts_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (txts_push && !txts_full),
      .push_data(txts_in),
      .full     (txts_full),
      .pop      (txts_pop),
      .pop_data (txts_head),
      .empty    (txts_empty),
      .count    (txts_count)
  );

  // Register window
  // Port and tag of a popped stamp are read from the head
  /* verilator lint_off UNUSEDSIGNAL */
  txts_t popped;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  reg_read;
  logic  reg_write;
  logic  known_address;

  assign reg_read = reg_req.valid && !reg_req.write;
  assign reg_write = reg_req.valid && reg_req.write;
  assign txts_pop = reg_read && (reg_req.addr == TXTS_INFO) && !txts_empty;
  assign known_address = reg_req.addr inside {TXTS_STATUS, TXTS_INFO, TXTS_NS, TXTS_SEC};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txts_overflow <= 1'b0;
      popped        <= '0;
      reg_rsp       <= '0;
    end else begin
      if (txts_push && txts_full) begin
        txts_overflow <= 1'b1;
      end else if (reg_write && (reg_req.addr == TXTS_STATUS) && reg_wbits(reg_req) [16]) begin
        txts_overflow <= 1'b0;
      end
      if (txts_pop) popped <= txts_head;
      reg_rsp.ack   <= reg_req.valid;
      reg_rsp.err   <= reg_req.valid && !known_address;
      reg_rsp.rdata <= '0;
      if (reg_read) begin
        case (reg_req.addr)
          TXTS_STATUS: reg_rsp.rdata <= 32'({txts_overflow, 11'd0, txts_count});
          TXTS_INFO:
          reg_rsp.rdata <= txts_empty ? 32'd0 : {1'b1, 19'd0, txts_head.port, txts_head.tag};
          TXTS_NS: reg_rsp.rdata <= 32'(popped.ns);
          TXTS_SEC: reg_rsp.rdata <= popped.sec[31:0];
          default: reg_rsp.rdata <= '0;
        endcase
      end
    end
  end

endmodule
