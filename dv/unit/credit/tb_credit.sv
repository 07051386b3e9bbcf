// Credit manager: directed rule cases and random link credit traffic
module tb;

  timeunit 1ns; timeprecision 1ps;

  import ptl_pkg::*;

  localparam int NL = NUM_LINKS;
  localparam int NC = NUM_CLASSES;
  localparam int NP = NL * NC;
  localparam int SPACE_RESET = 32;
  localparam int WINDOW_RESET = 32;
  localparam int FREE_TOTAL = 1500;
  // Fewer descriptors than the cells at the default fan-out, so that the
  // descriptors bind the grants before the cells do (688 above the reserve)
  localparam int FREE_DESC = GRANT_DESC_RESERVE + 688;
  localparam int DESC_SLACK = 16 * 15;
  localparam int DESC_RESERVE = GRANT_DESC_RESERVE;
  localparam int QUANTUM_CELLS = GRANT_QUANTUM;
  localparam int RESERVE = 20;
  localparam int ALPHA_EXP = 6;
  localparam int SHARE_MAX = (FREE_TOTAL << ALPHA_EXP) >> 8;
  localparam int FANOUT_DEFAULT = 2;
  localparam int SYNC_PERIOD = 400;
  localparam int HUB_SYNC_PERIOD_NS = 3000;
  localparam int DEQ_SPACING = 5;
  localparam int MAX_ERRORS = 20;
  localparam int fit_fanout[2] = '{10, 8};
  // Floors of one long packet and the limits of their sums
  localparam int FLOOR_CELLS = LONG_PACKET_CELLS;
  localparam int CELL_FLOOR_LIMIT = NUM_CELLS - POOL_CELL_MARGIN;
  localparam int DESC_FLOOR_LIMIT = NUM_DESC - GRANT_DESC_RESERVE;
  localparam int FLOOR_GUARD = 150;
  // Cycles from a changed setting to its error
  localparam int CONFIG_SETTLE = 40;

  // Credit window
  localparam logic [15:0] WIN = 16'h11C0;
  localparam logic [15:0] WIN_CMD = WIN + 16'h00;
  localparam logic [15:0] WIN_WSTATUS = WIN + 16'h04;
  localparam logic [15:0] WIN_DATA0 = WIN + 16'h10;
  localparam logic [15:0] WIN_DATA1 = WIN + 16'h14;
  localparam logic [15:0] WIN_DATA2 = WIN + 16'h18;
  localparam logic [15:0] WIN_DATA3 = WIN + 16'h1C;
  localparam logic [15:0] WIN_DATA4 = WIN + 16'h20;
  localparam int OP_READ = 0;
  localparam int OP_WRITE = 1;

  // Design under test
  logic                              clk;
  logic                              rst_n;
  logic       [        NL-1:0]       ev_valid;
  port_evt_t  [        NL-1:0]       ev;
  logic       [        NL-1:0]       link_up;
  logic       [        NL-1:0]       xevt_valid;
  port_evt_t  [        NL-1:0]       xevt;
  logic       [        NL-1:0]       xevt_ready;
  logic                              deq_valid;
  queue_t                            deq_queue;
  logic                              deq_ready;
  len_t       [NUM_QUEUES-1:0]       head_len;
  logic       [NUM_QUEUES-1:0]       eligible;
  port_cfg_t  [        NL-1:0]       port_cfg;
  logic       [        NL-1:0][31:0] fanout;
  threshold_t [        NP-1:0]       thresholds;
  logic       [      CELL_W:0]       free_cells;
  logic       [      DESC_W:0]       free_desc;
  logic       [      NS_W-1:0]       sync_period;
  logic                              commit_valid;
  commit_t                           commit;
  logic                              commit_ready;
  logic                              freed_valid;
  freed_t                            freed;
  logic       [      CELL_W:0]       promised_cells;
  logic       [      DESC_W:0]       promised_desc;
  reg_req_t                          reg_req;
  reg_rsp_t                          reg_rsp;
  logic                              err_valid;
  err_evt_t                          err;
  logic                              count_valid;
  logic       [          15:0]       count_index;
  logic       [          15:0]       count_amount;
  logic                              count_ready;

  ptl_credit dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .events_credit_valid        (ev_valid),
      .events_credit_evt          (ev),
      .events_credit_link_up      (link_up),
      .credit_xing_evt_valid      (xevt_valid),
      .credit_xing_evt            (xevt),
      .xing_credit_evt_ready      (xevt_ready),
      .sched_eqm_deq_valid        (deq_valid),
      .sched_eqm_deq_queue        (deq_queue),
      .eqm_sched_deq_ready        (deq_ready),
      .eqm_sched_head_len         (head_len),
      .credit_sched_eligible      (eligible),
      .cfg_credit_port            (port_cfg),
      .cfg_credit_fanout          (fanout),
      .cfg_credit_sync_period     (sync_period),
      .cfg_credit_in_threshold    (thresholds),
      .bufmgr_credit_free_cells   (free_cells),
      .bufmgr_credit_free_desc    (free_desc),
      .ingress_admit_commit_valid (commit_valid),
      .ingress_admit_commit       (commit),
      .admit_ingress_commit_ready (commit_ready),
      .bufmgr_admit_freed_valid   (freed_valid),
      .bufmgr_admit_freed         (freed),
      .credit_admit_promised_cells(promised_cells),
      .credit_admit_promised_desc (promised_desc),
      .reg_req                    (reg_req),
      .reg_rsp                    (reg_rsp),
      .credit_irq_err_valid       (err_valid),
      .credit_irq_err             (err),
      .credit_stats_count_valid   (count_valid),
      .credit_stats_count_index   (count_index),
      .credit_stats_count_amount  (count_amount),
      .stats_credit_count_ready   (count_ready)
  );

  initial begin
    clk = 1'b0;
    forever #1.5625ns clk = ~clk;
  end

  int errors;
  longint cyc;

  function automatic void fail(input string text);
    errors++;
    $error("%0d: %s", cyc, text);
    if (errors >= MAX_ERRORS) $fatal(1, "too many errors");
  endfunction

  function automatic int s16(input longint value);
    int v;
    v = int'(value & 64'hFFFF);
    return (v >= 32768) ? v - 65536 : v;
  endfunction

  function automatic int cells_of_len(input int len);
    return (len + 63) / 64;
  endfunction

  // Reference model of the counts toward the endpoints
  int m_g[NP];
  int m_c[NP];
  int m_space[NP];
  int m_window[NP];
  int m_data[4];

  // Errors the rules predict, oldest first, and counter increments
  typedef struct {
    err_kind_e kind;
    int        tclass;
  } err_pred_t;
  err_pred_t pred_err[NL][$];
  int pred_count[NL];
  int seen_count[NL];
  int seen_err[NL];
  int count_low_left;

  // Endpoint side of the counts toward the endpoints
  typedef struct {
    int     pair;
    int     cells;
    longint due;
    bit     abort;
  } flight_t;
  flight_t              inflight       [ $];
  flight_t              core_back      [ $];
  int                   ep_g           [NP];
  int                   ep_inc         [NP];
  int                   ep_occ         [NP];
  int                   ep_space       [NP];
  longint               last_deq       [NP];
  bit                   new_head       [NP];
  port_evt_t            link_q         [NL] [$];

  // Hub grants as the links see them
  int                   h_tb           [NP];
  int                   r_sent         [NP];
  int                   r_deliv        [NP];
  bit                   synced         [NP];
  int                   window_allowed [NP];
  int                   late_window    [NP];
  bit                   late_grant     [NP];
  int                   in_use_tb      [NP];
  int                   in_buffer;
  int                   transit_total;
  int                   transit_peak;
  int                   other_use;
  // Pairs whose class mode or fan-out changed while they held credit, so
  // their promise no longer follows from the credit outstanding
  bit                   promise_unknown        [NP];
  int                   grant_events;
  // Floor sums of the settings and the configuration errors seen
  logic        [2:0]    config_over;
  longint               config_changed;
  int                   config_errors;
  int                   config_index;
  int                   syncs_seen     [NP];
  // Copies dispatched to each link context and the restart marker they give
  int unsigned          disp_count     [NL] [2];
  int unsigned          marker_expect  [NL];
  bit                   marker_owed    [NL];
  int unsigned          markers;
  int                   n_deq;
  int                   n_abort;
  int                   n_core_back;
  int                   n_lost;
  flight_t              transit        [ $];
  flight_t              commit_q       [ $];
  flight_t              free_q         [ $];

  // Traffic switches
  bit          [NC-1:0] hold_random    [NL];
  bit                   traffic;
  bit                   endpoints_on;
  bit                   hub_traffic;
  bit          [NL-1:0] sched_on;
  bit                   quiet_hub;
  bit                   links_paused;
  bit                   frees_paused;
  int                   loss_pct;
  int                   abort_pct;

  // Snapshot of what the design takes at the coming edge
  bit                   snap_ev_valid  [NL];
  bit                   snap_link_up   [NL];
  port_evt_t            snap_ev        [NL];
  bit                   snap_deq;
  int                   snap_deq_pair;
  int                   snap_deq_cells;
  reg_req_t             snap_req;

  function automatic int pair_of(input int link, input int tclass);
    return link * NC + tclass;
  endfunction

  function automatic int floor_cells(input int k);
    int reserve;
    reserve = int'(thresholds[k].reserve);
    return reserve > FLOOR_CELLS ? reserve : FLOOR_CELLS;
  endfunction

  function automatic int floor_desc(input int k);
    return FLOOR_CELLS * int'(fanout[k/NC][4*(k%NC)+:4]);
  endfunction

  // Bit 0: cell floors past their limit, bit 1: descriptor floors, bit 2: a
  // hold class at fan-out 0. The buffer of the bench is too small for the
  // credit in use and outstanding to pass the limits on its own.
  function automatic logic [2:0] floors_over();
    int cells;
    int desc;
    bit zero;
    cells = 0;
    desc  = 0;
    zero  = 0;
    for (int k = 0; k < NP; k++) begin
      if (port_cfg[k/NC].hold_classes[k%NC]) begin
        cells += floor_cells(k);
        desc += floor_desc(k);
        if (fanout[k/NC][4*(k%NC)+:4] == 0) zero = 1;
      end
    end
    return {zero, desc > DESC_FLOOR_LIMIT, cells > CELL_FLOOR_LIMIT};
  endfunction

  function automatic void reset_models();
    for (int k = 0; k < NP; k++) begin
      m_g[k] = 0;
      m_c[k] = 0;
      m_space[k] = SPACE_RESET;
      m_window[k] = WINDOW_RESET;
      ep_g[k] = 0;
      ep_inc[k] = 0;
      ep_occ[k] = 0;
      ep_space[k] = SPACE_RESET;
      last_deq[k] = -100;
      new_head[k] = 1;
      h_tb[k] = 0;
      r_sent[k] = 0;
      r_deliv[k] = 0;
      synced[k] = 0;
      window_allowed[k] = WINDOW_RESET;
      late_grant[k] = 0;
      in_use_tb[k] = 0;
    end
    for (int i = 0; i < 4; i++) m_data[i] = 0;
    for (int l = 0; l < NL; l++) begin
      pred_err[l].delete();
      link_q[l].delete();
    end
    inflight.delete();
    core_back.delete();
    transit.delete();
    commit_q.delete();
    free_q.delete();
    in_buffer = 0;
    transit_total = 0;
  endfunction

  // Counts of one pair after the events of one cycle, applied together
  function automatic void apply_pair(input int k, input int delta, input bit grant, input bit sync,
                                     input bit giveback, input int value, input int link);
    int c_new;
    int hand;
    int ahead;
    int above;
    c_new = (m_c[k] + delta) & 'hFFFF;
    if (giveback && s16(m_g[k] - c_new) > m_space[k]) begin
      m_g[k] = (c_new + m_space[k]) & 'hFFFF;
      pred_err[link].push_back('{ERR_CREDIT_OVER, k % NC});
      pred_count[link]++;
    end
    if (grant) begin
      hand = s16(m_g[k] - m_c[k]) - delta + value;
      if (hand > m_space[k]) begin
        m_g[k] = (c_new + m_space[k]) & 'hFFFF;
        pred_err[link].push_back('{ERR_CREDIT_OVER, k % NC});
        pred_count[link]++;
      end else begin
        m_g[k] = (m_g[k] + value) & 'hFFFF;
      end
    end
    if (sync) begin
      ahead = s16(value - m_g[k]);
      above = s16(value - c_new);
      if (ahead < 0 || above < 0) begin
        pred_err[link].push_back('{ERR_CREDIT_UNDER, k % NC});
        pred_count[link]++;
      end else if (above > m_space[k]) begin
        m_g[k] = (c_new + m_space[k]) & 'hFFFF;
        pred_err[link].push_back('{ERR_CREDIT_OVER, k % NC});
        pred_count[link]++;
      end else begin
        m_g[k] = value;
      end
    end
    m_c[k] = c_new;
  endfunction

  // The design took the snapshot at the edge just passed
  function automatic void absorb();
    int delta  [NP];
    bit restart[NL];
    int op;
    int index;

    // A window read sees the counts base_g this edge's update
    if (snap_req.valid && snap_req.write && snap_req.addr == WIN_CMD) begin
      op = int'(snap_req.wdata[19:16]);
      index = int'(snap_req.wdata[15:0]);
      if (index < NP && op == OP_READ) begin
        m_data[0] = m_space[index];
        m_data[1] = (m_c[index] << 16) | m_g[index];
        m_data[3] = m_window[index];
      end
    end

    for (int k = 0; k < NP; k++) delta[k] = 0;
    if (snap_deq) delta[snap_deq_pair] += snap_deq_cells;
    if (snap_deq) begin
      int l;
      int c;
      l = snap_deq_pair / NC;
      c = snap_deq_pair % NC;
      if (port_cfg[l].express_classes[c]) disp_count[l][0]++;
      else disp_count[l][1]++;
    end
    for (int l = 0; l < NL; l++) begin
      restart[l] = snap_ev_valid[l] && snap_ev[l].kind == EVT_RESYNC;
      if (restart[l]) begin
        marker_expect[l] = ((disp_count[l][1] % 256) << 8) | (disp_count[l][0] % 256);
        marker_owed[l]   = 1;
      end
      if (snap_ev_valid[l] && snap_ev[l].kind == EVT_CREDIT_GIVEBACK)
        delta[pair_of(l, snap_ev[l].tclass)] -= int'(snap_ev[l].value[15:0]);
    end
    for (int k = 0; k < NP; k++) begin
      int l;
      bit grant;
      bit sync;
      bit giveback;
      l = k / NC;
      giveback = snap_ev_valid[l] && snap_ev[l].kind == EVT_CREDIT_GIVEBACK
                 && snap_ev[l].tclass == k % NC;
      // Grants and syncs of a link that is down are dropped
      grant = snap_ev_valid[l] && snap_link_up[l] && snap_ev[l].kind == EVT_CREDIT_GRANT
              && snap_ev[l].tclass == k % NC;
      sync = snap_ev_valid[l] && snap_link_up[l] && snap_ev[l].kind == EVT_CREDIT_SYNC
             && snap_ev[l].tclass == k % NC;
      if (restart[l]) begin
        m_g[k] = 0;
        m_c[k] = 0;
        h_tb[k] = 0;
        r_sent[k] = 0;
        r_deliv[k] = 0;
        synced[k] = 0;
      end else begin
        int g0;
        int c0;
        g0 = m_g[k];
        c0 = m_c[k];
        apply_pair(k, delta[k], grant, sync, giveback, int'(snap_ev[l].value[15:0]), l);
        if (s16(m_g[k] - m_c[k]) < 0)
          fail($sformatf(
               "pair %0d G %0d C %0d -> G %0d C %0d (delta %0d grant %0b sync %0b value %0d space %0d)",
               k,
               g0,
               c0,
               m_g[k],
               m_c[k],
               delta[k],
               grant,
               sync,
               snap_ev[l].value[15:0],
               m_space[k]
               ));
      end
    end

    // Window write and data registers
    if (snap_req.valid && snap_req.write) begin
      logic [31:0] mask;
      for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{snap_req.wstrb[b]}};
      op = int'((snap_req.wdata & mask) >> 16) & 'hF;
      index = int'(snap_req.wdata & mask & 32'hFFFF);
      case (snap_req.addr)
        WIN_CMD:
        if (index < NP && op == OP_WRITE) begin
          // One grant of the link decided before the write may still come
          late_window[index] = m_window[index];
          late_grant[index] = 1;
          m_space[index]  = m_data[0] & 'hFFFF;
          m_window[index] = m_data[3] & 'h3FFF;
        end
        WIN_DATA0: m_data[0] = int'((m_data[0] & ~mask) | (snap_req.wdata & mask));
        WIN_DATA1: m_data[1] = int'((m_data[1] & ~mask) | (snap_req.wdata & mask));
        WIN_DATA2: m_data[2] = int'((m_data[2] & ~mask) | (snap_req.wdata & mask));
        WIN_DATA3: m_data[3] = int'((m_data[3] & ~mask) | (snap_req.wdata & mask));
        default:   ;
      endcase
    end
  endfunction

  // Outputs taken at the edge: events to the links, errors, counters
  function automatic void take_outputs();
    for (int l = 0; l < NL; l++) begin
      if (xevt_valid[l] && xevt_ready[l]) begin
        int k;
        k = pair_of(l, xevt[l].tclass);
        if (xevt[l].kind == EVT_CREDIT_GRANT) begin
          grant_events++;
          for (int c = 0; c < NC; c++) begin
            if (late_grant[pair_of(l, c)]) begin
              if (c == int'(xevt[l].tclass)
                  && window_allowed[pair_of(l, c)] < late_window[pair_of(l, c)])
                window_allowed[pair_of(l, c)] = late_window[pair_of(l, c)];
              late_grant[pair_of(l, c)] = 0;
            end
          end
          if (xevt[l].value[15:0] == 0) fail($sformatf("empty grant to pair %0d", k));
          h_tb[k] = (h_tb[k] + int'(xevt[l].value[15:0])) & 'hFFFF;
          if (int'(xevt[l].value[31:16]) != h_tb[k])
            fail($sformatf(
                 "grant to pair %0d carries total %0d, sum of grants %0d",
                 k,
                 xevt[l].value[31:16],
                 h_tb[k]
                 ));
        end else if (xevt[l].kind == EVT_CREDIT_SYNC) begin
          synced[k] = 1;
          syncs_seen[k]++;
          if (int'(xevt[l].value[15:0]) != h_tb[k])
            fail($sformatf(
                 "sync to pair %0d carries %0d, sum of grants %0d", k, xevt[l].value[15:0], h_tb[k]
                 ));
        end else if (xevt[l].kind == EVT_RESYNC) begin
          markers++;
          if (!marker_owed[l]) fail($sformatf("restart marker to link %0d without a restart", l));
          else if (int'(xevt[l].value) != int'(marker_expect[l]))
            fail($sformatf(
                 "restart marker to link %0d carries %04x, dispatch counts %04x",
                 l,
                 xevt[l].value,
                 marker_expect[l]
                 ));
          marker_owed[l] = 0;
        end else begin
          fail($sformatf("event kind %0d to link %0d", xevt[l].kind, l));
        end
      end
    end
    if (err_valid) begin
      int l;
      int found;
      l = int'(err.port);
      found = -1;
      if (err.kind == ERR_CONFIG) begin
        config_errors++;
        config_index = int'(err.index);
        if (l != 0 || err.index[15:3] != '0 || err.index[2:0] == 3'b000)
          fail($sformatf("configuration error on port %0d with index %0h", l, err.index));
        else if (cyc - config_changed > CONFIG_SETTLE)
          fail($sformatf("configuration error %0b long after the last change", err.index[2:0]));
        else if (err.index[2:0] != config_over)
          fail($sformatf("configuration error %0b with limits past %0b", err.index[2:0],
                         config_over));
      end else if (l >= NL) begin
        fail($sformatf("error for port %0d", l));
      end else begin
        for (int i = 0; i < pred_err[l].size(); i++) begin
          if (found < 0 && pred_err[l][i].kind == err.kind && pred_err[l][i].tclass == int'(err.index))
            found = i;
        end
        if (found < 0) begin
          fail($sformatf("unexpected %s on link %0d class %0d", err.kind.name(), l, err.index));
        end else begin
          for (int i = 0; i <= found; i++) void'(pred_err[l].pop_front());
          seen_err[l]++;
        end
      end
    end
    if (count_valid && count_ready) begin
      int l;
      l = int'(count_index) / 64;
      if (l >= NL || int'(count_index) % 64 != 16)
        fail($sformatf("counter increment at index %0d", count_index));
      else seen_count[l] += int'(count_amount);
    end
  endfunction

  // Model state checks after the edge
  function automatic void check_state();
    int hold_sum;
    int desc_sum;
    logic [2:0] over;
    over = floors_over();
    if (over != config_over) begin
      config_over    = over;
      config_changed = cyc;
    end
    hold_sum = 0;
    desc_sum = 0;
    for (int k = 0; k < NP; k++) begin
      int out;
      int l;
      int c;
      l   = k / NC;
      c   = k % NC;
      out = s16(h_tb[k] - r_deliv[k]);
      if (out <= 0) promise_unknown[k] = 0;
      if (promise_unknown[k]) begin
        continue;
      end
      if (port_cfg[l].hold_classes[c]) begin
        hold_sum += out;
        desc_sum += out * int'(fanout[l][4*c+:4]);
        if (in_use_tb[k] + out > floor_cells(k) + SHARE_MAX + transit_peak)
          fail($sformatf("hold pair %0d holds %0d cells and %0d outstanding", k, in_use_tb[k], out
               ));
      end else begin
        // A lowered window leaves earlier credit out, but nothing is added
        if (out > window_allowed[k])
          fail($sformatf(
               "drop pair %0d has %0d outstanding over its window %0d", k, out, m_window[k]));
        window_allowed[k] = out > m_window[k] ? out : m_window[k];
      end
    end
    if (hold_sum > int'(promised_cells) && promised_cells != '1)
      fail($sformatf("promised %0d cells, %0d outstanding", promised_cells, hold_sum));
    if (desc_sum > int'(promised_desc) && promised_desc != '1)
      fail($sformatf("promised %0d descriptors, %0d outstanding", promised_desc, desc_sum));
    if (desc_sum > int'(free_desc) - DESC_RESERVE + DESC_SLACK)
      fail($sformatf(
           "%0d descriptors promised of %0d free, %0d kept back",
           desc_sum,
           free_desc,
           DESC_RESERVE
           ));
    if (hold_sum + in_buffer + other_use > FREE_TOTAL - int'(POOL_CELL_MARGIN) + transit_peak)
      fail($sformatf(
           "%0d cells promised with %0d in use of %0d", hold_sum, in_buffer + other_use, FREE_TOTAL
           ));
  endfunction

  // Eligibility from the model counts, against the head lengths now driven
  function automatic void check_eligible();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      bit want;
      if (q < NP) begin
        want = s16(m_g[q] - m_c[q]) >= cells_of_len(int'(head_len[q]));
      end else begin
        want = 1;
      end
      if (eligible[q] !== want)
        fail($sformatf(
             "queue %0d eligible %0b, expected %0b (G %0d C %0d head %0d)",
             q,
             eligible[q],
             want,
             q < NP ? m_g[q] : 0,
             q < NP ? m_c[q] : 0,
             head_len[q]
             ));
    end
  endfunction

  function automatic int random_len();
    case ($urandom_range(
        0, 9
    ))
      0: return 64 * $urandom_range(1, 23);
      1: return 64 * $urandom_range(1, 23) + 1;
      2: return 60;
      3: return 1518;
      default: return $urandom_range(60, 1518);
    endcase
  endfunction

  // Endpoints toward which the hub sends
  function automatic void run_endpoints();
    for (int i = inflight.size() - 1; i >= 0; i--) begin
      if (inflight[i].due <= cyc) begin
        flight_t f;
        int got;
        f = inflight[i];
        inflight.delete(i);
        got = f.abort ? $urandom_range(0, f.cells - 1) : f.cells;
        ep_occ[f.pair] += got;
        if (ep_occ[f.pair] > ep_space[f.pair])
          fail($sformatf(
               "endpoint pair %0d holds %0d cells, space %0d",
               f.pair,
               ep_occ[f.pair],
               ep_space[f.pair]
               ));
        if (got < f.cells) begin
          port_evt_t e;
          n_abort++;
          e = '0;
          e.kind = EVT_CREDIT_GIVEBACK;
          e.tclass = class_t'(f.pair % NC);
          e.value = 32'(f.cells - got);
          link_q[f.pair/NC].push_back(e);
        end
      end
    end
    for (int k = 0; k < NP; k++) begin
      if (ep_occ[k] > 0 && $urandom_range(0, 99) < 6) begin
        int f;
        f = $urandom_range(1, ep_occ[k]);
        ep_occ[k] -= f;
        ep_g[k] = (ep_g[k] + f) & 'hFFFF;
        ep_inc[k] += f;
      end
      if (ep_inc[k] > 0 && $urandom_range(0, 99) < 4) begin
        if ($urandom_range(0, 99) < loss_pct) n_lost++;
        else begin
          port_evt_t e;
          e = '0;
          e.kind = EVT_CREDIT_GRANT;
          e.tclass = class_t'(k % NC);
          e.value = 32'(ep_inc[k]);
          link_q[k/NC].push_back(e);
        end
        ep_inc[k] = 0;
      end
      // A sync carries the pending increment, which is then never sent
      if ((cyc + 7 * k) % SYNC_PERIOD == 0) begin
        if ($urandom_range(0, 99) >= loss_pct) begin
          port_evt_t e;
          e = '0;
          e.kind = EVT_CREDIT_SYNC;
          e.tclass = class_t'(k % NC);
          e.value = 32'(ep_g[k]);
          link_q[k/NC].push_back(e);
        end
        ep_inc[k] = 0;
      end
    end
  endfunction

  // Endpoints as senders toward the hub, and the buffer behind the links
  function automatic void run_hub_side();
    if (hub_traffic) begin
      for (int k = 0; k < NP; k++) begin
        int hand;
        hand = s16(h_tb[k] - r_sent[k]);
        if (link_up[k/NC] && hand > 0 && $urandom_range(0, 999) < 5) begin
          port_evt_t e;
          int cells;
          cells = $urandom_range(1, hand < 4 ? hand : 4);
          e = '0;
          e.kind = EVT_CREDIT_RETURN;
          e.tclass = class_t'(k % NC);
          e.value = 32'(cells);
          link_q[k/NC].push_back(e);
          r_sent[k] = (r_sent[k] + cells) & 'hFFFF;
        end
      end
    end
    for (int i = transit.size() - 1; i >= 0; i--) begin
      if (transit[i].due <= cyc) begin
        commit_q.push_back(transit[i]);
        transit.delete(i);
      end
    end
  endfunction

  function automatic void drive_inputs();
    ev_valid = '0;
    ev = '0;
    commit_valid = 1'b0;
    commit = '0;
    freed_valid = 1'b0;
    freed = '0;

    // Copies never handed to the link come back as link give-backs
    if (core_back.size() != 0 && core_back[0].due <= cyc) begin
      flight_t   f;
      port_evt_t e;
      f = core_back.pop_front();
      n_core_back++;
      e = '0;
      e.kind = EVT_CREDIT_GIVEBACK;
      e.tclass = class_t'(f.pair % NC);
      e.value = 32'(f.cells);
      link_q[f.pair/NC].push_back(e);
    end

    if (endpoints_on) run_endpoints();
    run_hub_side();

    // Link events, one per link and cycle
    for (int l = 0; l < NL; l++) begin
      if (!links_paused && link_q[l].size() != 0 && (!traffic || $urandom_range(0, 99) < 75)) begin
        ev_valid[l] = 1'b1;
        ev[l] = link_q[l].pop_front();
        if (ev[l].kind == EVT_CREDIT_RETURN) begin
          int k;
          k = pair_of(l, ev[l].tclass);
          r_deliv[k] = (r_deliv[k] + int'(ev[l].value[15:0])) & 'hFFFF;
          transit.push_back('{k, int'(ev[l].value[15:0]), cyc + $urandom_range(5, 40), 0});
        end
      end
    end
    transit_total = 0;
    foreach (transit[i]) transit_total += transit[i].cells;
    foreach (commit_q[i]) transit_total += commit_q[i].cells;
    if (transit_total > transit_peak) transit_peak = transit_total;

    // Commits and frees of link ingress, and of other ports now and then
    commit_ready = $urandom_range(0, 99) < 80;
    if (commit_q.size() != 0) begin
      commit_valid = 1'b1;
      commit.in_port = port_t'(commit_q[0].pair / NC);
      commit.meta.class_valid = 1'b1;
      commit.meta.tclass = class_t'(commit_q[0].pair % NC);
      commit.parse.tclass = class_t'($urandom_range(0, NC - 1));
      commit.cells = CELL_CNT_W'(commit_q[0].cells);
      if (commit_ready) begin
        flight_t f;
        f = commit_q.pop_front();
        in_use_tb[f.pair] += f.cells;
        // Admission drops a drop-class frame that does not fit in the
        // unpromised free cells, and it is freed at once
        f.abort = !port_cfg[f.pair/NC].hold_classes[f.pair%NC]
                  && FREE_TOTAL - in_buffer - other_use - int'(promised_cells) < f.cells;
        if (!f.abort) in_buffer += f.cells;
        f.due = f.abort ? cyc : cyc + $urandom_range(20, 400);
        free_q.push_back(f);
      end
    end else if ($urandom_range(0, 99) < 3) begin
      commit_valid   = 1'b1;
      commit.in_port = port_t'($urandom_range(NL, NUM_PORTS - 1));
      commit.cells   = CELL_CNT_W'($urandom_range(1, 24));
    end
    if (!frees_paused && free_q.size() != 0 && free_q[0].due <= cyc) begin
      flight_t f;
      f = free_q.pop_front();
      freed_valid = 1'b1;
      freed.in_port = port_t'(f.pair / NC);
      freed.tclass = class_t'(f.pair % NC);
      freed.cells = CELL_CNT_W'(f.cells);
      in_use_tb[f.pair] -= f.cells;
      if (!f.abort) in_buffer -= f.cells;
    end else if ($urandom_range(0, 99) < 3) begin
      freed_valid   = 1'b1;
      freed.in_port = port_t'($urandom_range(NL, NUM_PORTS - 1));
      freed.cells   = CELL_CNT_W'($urandom_range(1, 24));
    end
    free_cells = (FREE_TOTAL > in_buffer + other_use) ?
        (CELL_W + 1)'(FREE_TOTAL - in_buffer - other_use) : '0;

    for (int l = 0; l < NL; l++)
    xevt_ready[l] = quiet_hub || !link_up[l] || ($urandom_range(0, 99) < 85);

    // The statistics hold clamp counts back in random stretches, a few of
    // them long
    if (count_low_left != 0) begin
      count_low_left--;
    end else if ($urandom_range(0, 99) < 3) begin
      count_low_left = ($urandom_range(0, 9) == 0) ? $urandom_range(150, 250) :
          $urandom_range(1, 16);
    end
    count_ready = (count_low_left == 0);

    // Head lengths: a new head after each dequeue, and changes now and then
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (q >= NP) begin
        if ($urandom_range(0, 99) < 5) head_len[q] = len_t'(random_len());
      end else if (new_head[q] || (traffic && cyc - last_deq[q] > DEQ_SPACING && $urandom_range(
              0, 999
          ) < 5)) begin
        head_len[q] = len_t'(random_len());
        new_head[q] = 0;
      end
    end
  endfunction

  // The scheduler dequeues only eligible link queues, and a queue at most
  // once in DEQ_SPACING cycles
  function automatic void schedule();
    int pick[$];
    deq_valid = 1'b0;
    deq_queue = '0;
    deq_ready = 1'b1;
    if (!traffic) return;
    for (int k = 0; k < NP; k++) begin
      if (sched_on[k/NC] && eligible[k] && head_len[k] != 0 && cyc - last_deq[k] >= DEQ_SPACING)
        pick.push_back(k);
    end
    if (pick.size() != 0 && $urandom_range(0, 99) < 70) begin
      int k;
      int n;
      k = pick[$urandom_range(0, pick.size()-1)];
      n = cells_of_len(int'(head_len[k]));
      deq_valid = 1'b1;
      deq_queue = queue_t'(k);
      deq_ready = $urandom_range(0, 99) < 92;
      if (deq_ready) begin
        if (s16(m_g[k] - m_c[k]) < n) fail($sformatf("pair %0d dequeued without credit", k));
        n_deq++;
        last_deq[k] = cyc;
        new_head[k] = 1;
        if ($urandom_range(0, 99) < 3) begin
          core_back.push_back('{k, n, cyc + $urandom_range(5, 60), 0});
        end else begin
          inflight.push_back('{k, n, cyc + $urandom_range(10, 150),
                             $urandom_range(0, 99) < abort_pct});
        end
      end
    end else if ($urandom_range(0, 99) < 10) begin
      deq_valid = 1'b1;
      deq_queue = queue_t'(NP + $urandom_range(0, NUM_QUEUES - NP - 1));
    end
  endfunction

  // The bench runs in one process: outputs and the inputs the design takes
  // are sampled on the falling edge, the models follow the rising edge, and
  // the test sequence then gets its turn through the tick event.
  event tick;

  initial begin : bench_clock
    forever begin
      @(negedge clk);
      for (int l = 0; l < NL; l++) begin
        snap_ev_valid[l] = ev_valid[l];
        snap_link_up[l] = link_up[l];
        snap_ev[l] = ev[l];
      end
      snap_deq = deq_valid && deq_ready && deq_queue < queue_t'(NP);
      snap_deq_pair = int'(deq_queue);
      snap_deq_cells = snap_deq ? cells_of_len(int'(head_len[deq_queue])) : 0;
      snap_req = reg_req;
      if (rst_n) take_outputs();
      @(posedge clk);
      cyc++;
      if (rst_n) absorb();
      #0.2ns;
      if (rst_n) check_state();
      drive_inputs();
      #0.2ns;
      if (rst_n) check_eligible();
      schedule();
      #0.2ns;
      ->tick;
    end
  end

  task automatic cycle();
    @(tick);
  endtask

  task automatic run(input int cycles);
    repeat (cycles) cycle();
  endtask

  // Register access, one request and its answer a cycle later
  task automatic access (input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                         input logic [3:0] wstrb, output logic [31:0] rdata, output logic rerr);
    reg_req = '{valid: 1'b1, write: write, addr: addr, wdata: wdata, wstrb: wstrb};
    cycle();
    reg_req = '0;
    if (!reg_rsp.ack) fail($sformatf("no answer at %h", addr));
    rdata = reg_rsp.rdata;
    rerr  = reg_rsp.err;
  endtask

  task automatic write_reg(input logic [15:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic        rerr;
    access (1'b1, addr, wdata, 4'hF, rdata, rerr);
    if (rerr) fail($sformatf("write of %h answered with an error", addr));
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] want, input string what);
    logic [31:0] rdata;
    logic        rerr;
    access (1'b0, addr, '0, 4'h0, rdata, rerr);
    if (rerr) fail($sformatf("read of %h answered with an error", addr));
    if (rdata !== want) fail($sformatf("%s: %h reads %h, expected %h", what, addr, rdata, want));
  endtask

  task automatic expect_error(input logic write, input logic [15:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic        rerr;
    access (write, addr, wdata, 4'hF, rdata, rerr);
    if (!rerr) fail($sformatf("access to %h answered without an error", addr));
    if (rdata !== '0) fail($sformatf("access to %h read %h, expected zero", addr, rdata));
  endtask

  task automatic window_cmd(input int op, input int index);
    write_reg(WIN_CMD, 32'((op << 16) | index));
  endtask

  // Entry read through the window against the model; the hub grant count
  // only when no grant can be on its way
  task automatic check_entry(input int k, input bit with_hub);
    int want_g;
    int want_c;
    int want_space;
    int want_window;
    window_cmd(OP_READ, k);
    want_g = m_data[1] & 'hFFFF;
    want_c = (m_data[1] >> 16) & 'hFFFF;
    want_space = m_data[0];
    want_window = m_data[3];
    expect_reg(WIN_DATA0, 32'(want_space), $sformatf("space of pair %0d", k));
    expect_reg(WIN_DATA1, 32'((want_c << 16) | want_g), $sformatf("G and C of pair %0d", k));
    expect_reg(WIN_DATA3, 32'(want_window), $sformatf("window of pair %0d", k));
    if (with_hub) expect_reg(WIN_DATA2, 32'(h_tb[k]), $sformatf("hub grants of pair %0d", k));
  endtask

  task automatic set_entry(input int k, input int space, input int window);
    window_cmd(OP_READ, k);
    write_reg(WIN_DATA0, 32'(space));
    write_reg(WIN_DATA3, 32'(window));
    window_cmd(OP_WRITE, k);
  endtask

  // Single link event, then idle cycles until it is applied
  task automatic send_event(input int link, input evt_kind_e kind, input int tclass,
                            input int value);
    port_evt_t e;
    e = '0;
    e.kind = kind;
    e.tclass = class_t'(tclass);
    e.value = 32'(value);
    link_q[link].push_back(e);
    while (link_q[link].size() != 0) cycle();
    run(2);
  endtask

  // Link events wait while the reports drain, so none is still on its way
  task automatic settle_reports();
    links_paused = 1;
    run(40);
    for (int wait_cycles = 0; count_valid || (dut.count_request != '0); wait_cycles++) begin
      if (wait_cycles == 1000) begin
        fail("clamp counts not taken within 1000 cycles");
        break;
      end
      cycle();
    end
    for (int l = 0; l < NL; l++) begin
      if (seen_count[l] != pred_count[l])
        fail($sformatf(
             "link %0d counted %0d credit errors, expected %0d", l, seen_count[l], pred_count[l]));
      if (pred_count[l] != 0 && seen_err[l] == 0)
        fail($sformatf("link %0d reported none of its %0d credit errors", l, pred_count[l]));
      pred_err[l].delete();
    end
    links_paused = 0;
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    endpoints_on = 0;
    traffic = 0;
    hub_traffic = 0;
    link_up = '0;
    sched_on = '0;
    #0.1ns;
    reset_models();
    for (int l = 0; l < NL; l++) begin
      pred_count[l] = 0;
      seen_count[l] = 0;
      seen_err[l]   = 0;
    end
    transit_peak = 0;
    for (int k = 0; k < NP; k++) promise_unknown[k] = 0;
    run(cycles);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Class modes and fan-outs written while every pair holds credit: the
  // promise moves only by the grants of the next cycles, not by the drop
  // classes' windows or by the new fan-out
  task automatic promise_on_writes();
    int drop_out;
    int cells_before;
    int desc_before;
    do_reset(3);
    other_use = 0;
    for (int l = 0; l < NL; l++) port_cfg[l].hold_classes = 8'h0F;
    configure_spaces();
    start_links('1);
    traffic = 1;
    hub_traffic = 1;
    run(2500);
    traffic = 0;
    run(400);
    drop_out = 0;
    for (int k = 0; k < NP; k++) begin
      if (!port_cfg[k/NC].hold_classes[k%NC]) drop_out += s16(h_tb[k] - r_deliv[k]);
    end
    if (drop_out < 200) fail($sformatf("only %0d cells outstanding on drop classes", drop_out));
    @(negedge clk);
    cells_before = int'(promised_cells);
    desc_before = int'(promised_desc);
    for (int k = 0; k < NP; k++) promise_unknown[k] = s16(h_tb[k] - r_deliv[k]) > 0;
    for (int l = 0; l < NL; l++) begin
      port_cfg[l].hold_classes = '1;
      fanout[l] = {8{4'd15}};
    end
    for (int i = 0; i < 8; i++) begin
      @(negedge clk);
      if (int'(promised_cells) > cells_before + 4 * QUANTUM_CELLS)
        fail($sformatf("promise went from %0d to %0d cells on a class mode write", cells_before,
                       promised_cells));
      if (int'(promised_desc) > desc_before + 4 * QUANTUM_CELLS * 15)
        fail($sformatf("promise went from %0d to %0d descriptors on a fan-out write",
                       desc_before, promised_desc));
    end
    $display("class mode and fan-out writes with %0d drop-class cells outstanding: promise %0d to %0d cells, %0d to %0d descriptors",
             drop_out, cells_before, promised_cells, desc_before, promised_desc);
    for (int l = 0; l < NL; l++) begin
      fanout[l] = {8{4'(FANOUT_DEFAULT)}};
      fanout[l][4*l+:4] = 4'(l + 1);
    end
    drain_and_check(0);
    for (int l = 0; l < NL; l++) port_cfg[l].hold_classes = hold_random[l];
  endtask

  // Directed rules on one pair of link 0
  task automatic directed_rules();
    int k;
    int base_g;
    k = pair_of(0, 3);
    set_entry(k, 20, WINDOW_RESET);

    // A grant and a sync over the space while the link is down are dropped
    send_event(0, EVT_CREDIT_GRANT, 3, 40);
    send_event(0, EVT_CREDIT_SYNC, 3, 40);
    if (m_g[k] != 0 || pred_count[0] != 0) fail("grant or sync of a link that is down applied");
    check_entry(k, 0);
    link_up[1:0] = 2'b11;

    // Grant within the space, then one that the space clamps
    send_event(0, EVT_CREDIT_GRANT, 3, 12);
    check_entry(k, 0);
    if (m_g[k] != 12) fail("grant of 12 not counted");
    send_event(0, EVT_CREDIT_GRANT, 3, 15);
    if (m_g[k] != 20 || pred_count[0] != 1) fail("grant over the space not clamped");
    check_entry(k, 0);

    // Syncs: behind G, normal, past the space, and below C
    send_event(0, EVT_CREDIT_SYNC, 3, 19);
    if (m_g[k] != 20 || pred_count[0] != 2) fail("sync behind G not ignored");
    send_event(0, EVT_CREDIT_SYNC, 3, 20);
    if (pred_count[0] != 2) fail("sync equal to G raised an error");
    send_event(0, EVT_CREDIT_SYNC, 3, 30);
    if (m_g[k] != 20 || pred_count[0] != 3) fail("sync past the space not clamped");
    send_event(0, EVT_CREDIT_SYNC, 3, (20 + 32767 + 5) & 'hFFFF);
    if (m_g[k] != 20 || pred_count[0] != 4) fail("sync far ahead not ignored");
    check_entry(k, 0);

    // Spend the credit to zero with a waiting head, then a sync brings two
    // cells and the frame must be eligible in the next cycle
    head_len[k] = len_t'(1280);
    traffic = 0;
    deq_valid = 1'b1;
    deq_queue = queue_t'(k);
    deq_ready = 1'b1;
    cycle();
    deq_valid = 1'b0;
    run(3);
    if (m_c[k] != 20) fail("dequeue of 20 cells not charged");
    head_len[k] = len_t'(100);
    new_head[k] = 0;
    run(1);
    if (eligible[k]) fail("queue eligible with no credit");
    base_g = m_g[k];
    link_q[0].push_back('{kind: EVT_CREDIT_SYNC, express: 1'b0, tclass: class_t'(3), code: '0,
                        value: 32'((base_g + 2) & 'hFFFF)});
    while (link_q[0].size() != 0) cycle();
    cycle();
    if (!eligible[k]) fail("credit-sync at zero did not make the waiting frame eligible at once");

    // A sync, then a dequeue and a give-back in one update
    head_len[k] = len_t'(128);
    link_q[0].push_back('{kind: EVT_CREDIT_SYNC, express: 1'b0, tclass: class_t'(3), code: '0,
                        value: 32'((base_g + 9) & 'hFFFF)});
    while (link_q[0].size() != 0) cycle();
    link_q[0].push_back('{kind: EVT_CREDIT_GIVEBACK, express: 1'b0, tclass: class_t'(3),
                        code: '0, value: 32'(3)});
    cycle();
    deq_valid = 1'b1;
    deq_queue = queue_t'(k);
    deq_ready = 1'b1;
    cycle();
    run(3);
    if (s16(m_g[k] - m_c[k]) != 10 || m_c[k] != 19)
      fail($sformatf("racing events left G %0d C %0d", m_g[k], m_c[k]));
    link_q[0].push_back('{kind: EVT_CREDIT_GIVEBACK, express: 1'b0, tclass: class_t'(3),
                        code: '0, value: 32'(4)});
    link_q[0].push_back('{kind: EVT_CREDIT_GRANT, express: 1'b0, tclass: class_t'(3), code: '0,
                        value: 32'(7)});
    while (link_q[0].size() != 0) cycle();
    run(3);
    if (m_c[k] != 15 || s16(m_g[k] - m_c[k]) != 20 || pred_count[0] != 5)
      fail($sformatf("give-back then grant left G %0d C %0d", m_g[k], m_c[k]));
    check_entry(k, 0);

    // A lowered space clamps the next grant
    set_entry(k, 6, WINDOW_RESET);
    send_event(0, EVT_CREDIT_GRANT, 3, 1);
    if (s16(m_g[k] - m_c[k]) != 6 || pred_count[0] != 6) fail("grant after a lowered space");
    check_entry(k, 0);

    // A dequeue and a clamped grant in one cycle: the clamp counts the
    // dequeued cells as consumed
    set_entry(k, 20, WINDOW_RESET);
    send_event(0, EVT_CREDIT_GRANT, 3, 14);
    base_g = m_c[k];
    head_len[k] = len_t'(128);
    link_q[0].push_back('{kind: EVT_CREDIT_GRANT, express: 1'b0, tclass: class_t'(3), code: '0,
                        value: 32'(5)});
    cycle();
    deq_valid = 1'b1;
    deq_queue = queue_t'(k);
    deq_ready = 1'b1;
    cycle();
    run(2);
    if (m_c[k] != base_g + 2 || s16(m_g[k] - m_c[k]) != 20 || pred_count[0] != 7)
      fail($sformatf("dequeue with a clamped grant left G %0d C %0d", m_g[k], m_c[k]));

    // A sync as far ahead of G as a count can be, which puts it behind C
    send_event(0, EVT_CREDIT_SYNC, 3, (m_g[k] + 32767) & 'hFFFF);
    if (s16(m_g[k] - m_c[k]) != 20 || pred_count[0] != 8) fail("sync behind C not ignored");
    check_entry(k, 0);

    // Errors in consecutive cycles on one link, and on two links at once
    for (int i = 0; i < 4; i++) begin
      link_q[0].push_back('{kind: EVT_CREDIT_SYNC, express: 1'b0, tclass: class_t'(3), code: '0,
                          value: 32'((m_g[k] - 1) & 'hFFFF)});
      link_q[1].push_back('{kind: EVT_CREDIT_GRANT, express: 1'b0, tclass: class_t'(i),
                          code: '0, value: 32'(SPACE_RESET + 1)});
    end
    run(8);
    if (pred_count[0] != 12 || pred_count[1] != 4) fail("consecutive errors not predicted");

    // Two credits, a 1-cell packet and then a 2-cell packet in consecutive
    // cycles: only the first may go
    k = pair_of(0, 5);
    set_entry(k, 3, WINDOW_RESET);
    send_event(0, EVT_CREDIT_GRANT, 5, 2);
    head_len[k] = len_t'(64);
    deq_valid   = 1'b1;
    deq_queue   = queue_t'(k);
    deq_ready   = 1'b1;
    cycle();
    head_len[k] = len_t'(128);
    cycle();
    if (eligible[k] || s16(m_g[k] - m_c[k]) != 1) fail("second packet eligible on spent credit");

    // A sync of the new total ahead of its increment, then the stale
    // increment, which the space clamps
    send_event(0, EVT_CREDIT_SYNC, 5, (m_g[k] + 2) & 'hFFFF);
    send_event(0, EVT_CREDIT_GRANT, 5, 2);
    if (s16(m_g[k] - m_c[k]) != 3 || pred_count[0] != 13) fail("stale increment after a sync");
    check_entry(k, 0);

    // Over-return: a grant clamped to the space while 4 charged cells are
    // unsent, then the give-back of those cells. The give-back is clamped
    // too, or the credit in hand ends at 24 of 20, and C keeps all of it,
    // so a later sync is taken against the cells really sent.
    k = pair_of(0, 6);
    set_entry(k, 20, WINDOW_RESET);
    send_event(0, EVT_CREDIT_GRANT, 6, 10);
    head_len[k] = len_t'(256);
    deq_valid   = 1'b1;
    deq_queue   = queue_t'(k);
    deq_ready   = 1'b1;
    cycle();
    run(3);
    if (m_c[k] != 4 || s16(m_g[k] - m_c[k]) != 6) fail("dequeue of 4 cells not charged");
    send_event(0, EVT_CREDIT_GRANT, 6, 30);
    if (s16(m_g[k] - m_c[k]) != 20 || pred_count[0] != 14) fail("over-return not clamped");
    send_event(0, EVT_CREDIT_GIVEBACK, 6, 4);
    if (m_g[k] != 20 || m_c[k] != 0 || pred_count[0] != 15)
      fail($sformatf("give-back after a clamp left G %0d C %0d", m_g[k], m_c[k]));
    check_entry(k, 0);
    deq_valid = 1'b1;
    deq_queue = queue_t'(k);
    deq_ready = 1'b1;
    cycle();
    run(3);
    send_event(0, EVT_CREDIT_SYNC, 6, 24);
    if (m_g[k] != 24 || m_c[k] != 4 || pred_count[0] != 15) fail("sync after the give-back");
    check_entry(k, 0);
    link_up[1:0] = 2'b00;
    settle_reports();
  endtask

  task automatic set_class_alpha(input int tclass, input int exponent);
    for (int l = 0; l < NL; l++) thresholds[pair_of(l, tclass)].alpha = 4'(exponent);
  endtask

  // One hold pair with a small share: cells in use count against its credit
  task automatic directed_hub();
    int k;
    int out;
    k = pair_of(1, 0);
    // Every link restarts first. The promise of a class stays until its
    // credit comes back, whatever its mode is later, so the credit left from
    // the directed rules would count here.
    for (int l = 0; l < NL; l++) begin
      link_q[l].push_back('{kind: EVT_RESYNC, express: 1'b0, tclass: '0, code: '0, value: '0});
    end
    run(40);
    for (int l = 0; l < NL; l++) port_cfg[l].hold_classes = '0;
    port_cfg[1].hold_classes = 8'h01;
    set_class_alpha(0, 0);
    other_use  = FREE_TOTAL - 400 - POOL_CELL_MARGIN;
    link_up[1] = 1'b1;
    quiet_hub  = 1;
    run(400);
    out = s16(h_tb[k] - r_deliv[k]);
    if (out < FLOOR_CELLS || out > FLOOR_CELLS + 2)
      fail($sformatf("hold pair %0d got %0d alone", k, out));

    // The endpoint sends 12 cells, which stay in the buffer. Grants wait
    // until they are committed, because cells between the return and their
    // commit are counted nowhere and a visit then would grant them again.
    frees_paused = 1;
    link_up[1]   = 1'b0;
    link_q[1].push_back('{kind: EVT_CREDIT_RETURN, express: 1'b0, tclass: class_t'(0), code: '0,
                        value: 32'(12)});
    run(100);
    link_up[1] = 1'b1;
    run(300);
    if (in_use_tb[k] != 12) fail("returned cells not committed");
    if (s16(h_tb[k] - r_deliv[k]) != out - 12)
      fail($sformatf("pair %0d granted %0d with 12 cells in use", k, s16(h_tb[k] - r_deliv[k])));

    // Once freed, the credit comes back
    frees_paused = 0;
    run(900);
    if (in_use_tb[k] != 0 || s16(h_tb[k] - r_deliv[k]) != out)
      fail($sformatf(
           "pair %0d has %0d after the frees, expected %0d", k, s16(h_tb[k] - r_deliv[k]), out));
    // Two hold pairs on 100 free cells above the margin with alpha one. The
    // shared pool left after the second pair's unused floor (52) is below
    // the floor guard, so the first stops at its own floor.
    port_cfg[2].hold_classes = 8'h01;
    set_class_alpha(0, 8);
    other_use = FREE_TOTAL - 100 - POOL_CELL_MARGIN;
    link_q[1].push_back('{kind: EVT_RESYNC, express: 1'b0, tclass: '0, code: '0, value: '0});
    run(600);
    out = s16(h_tb[k] - r_deliv[k]);
    if (out != FLOOR_CELLS) fail($sformatf("first hold pair took %0d of 100 cells", out));

    // On 500 cells with alpha 1/4 the first takes its floor and a share, so
    // x = 24 + (500 - 24 - x) / 4 stops it near 119 (the last grant of up
    // to 16 cells can pass that by a few). The second still finds its floor
    // when its link comes up.
    set_class_alpha(0, 6);
    other_use = FREE_TOTAL - 500 - POOL_CELL_MARGIN;
    run(1500);
    out = s16(h_tb[k] - r_deliv[k]);
    if (out < 110 || out > 130) fail($sformatf("first hold pair took %0d of 500 cells", out));
    link_up[2] = 1'b1;
    run(600);
    if (s16(h_tb[pair_of(2, 0)] - r_deliv[pair_of(2, 0)]) < FLOOR_CELLS)
      fail($sformatf(
           "second hold pair got %0d, floor %0d",
           s16(
               h_tb[pair_of(2, 0)] - r_deliv[pair_of(2, 0)]
           ),
           FLOOR_CELLS
           ));
    link_up[1] = 1'b0;
    link_up[2] = 1'b0;
    run(20);

    // One class, two links, reservations of their own: with no share each
    // pair is granted its own floor, which for 8 cells is one long packet
    set_class_alpha(0, 0);
    thresholds[pair_of(1, 0)].reserve = (CELL_W + 1)'(36);
    thresholds[pair_of(2, 0)].reserve = (CELL_W + 1)'(8);
    other_use = FREE_TOTAL - 400 - POOL_CELL_MARGIN;
    link_q[1].push_back('{kind: EVT_RESYNC, express: 1'b0, tclass: '0, code: '0, value: '0});
    link_q[2].push_back('{kind: EVT_RESYNC, express: 1'b0, tclass: '0, code: '0, value: '0});
    run(20);
    link_up[1] = 1'b1;
    link_up[2] = 1'b1;
    run(600);
    for (int l = 1; l <= 2; l++) begin
      out = s16(h_tb[pair_of(l, 0)] - r_deliv[pair_of(l, 0)]);
      if (out < floor_cells(pair_of(l, 0)) || out > floor_cells(pair_of(l, 0)) + 2)
        fail($sformatf("pair %0d got %0d, floor %0d", pair_of(l, 0), out, floor_cells(pair_of(l, 0))));
    end
    link_up[1] = 1'b0;
    link_up[2] = 1'b0;
    run(20);
    thresholds[pair_of(1, 0)].reserve = (CELL_W + 1)'(RESERVE);
    thresholds[pair_of(2, 0)].reserve = (CELL_W + 1)'(RESERVE);
    restart_all();
    quiet_hub = 0;
    set_class_alpha(0, ALPHA_EXP);
    other_use = 0;
    for (int l = 0; l < NL; l++) port_cfg[l].hold_classes = hold_random[l];
  endtask


  // Credit of every hold pair that is up, once the grants have settled
  function automatic int held(input int k);
    return s16(h_tb[k] - r_deliv[k]);
  endfunction

  // Every link goes down and restarts, so no credit is left when the class
  // modes change
  task automatic restart_all();
    for (int l = 0; l < NL; l++) begin
      link_up[l] = 1'b0;
      link_q[l].push_back('{kind: EVT_RESYNC, express: 1'b0, tclass: '0, code: '0, value: '0});
    end
    run(40);
  endtask

  // The hold classes, fan-outs and pool of a floor case
  task automatic floor_setup(input int hold_pairs, input int fan, input int reserve,
                             input int exponent, input int pool_cells);
    restart_all();
    for (int k = 0; k < NP; k++) begin
      port_cfg[k/NC].hold_classes[k%NC] = k < hold_pairs;
      fanout[k/NC][4*(k%NC)+:4] = 4'(fan);
      thresholds[k].reserve = (CELL_W + 1)'(reserve);
      thresholds[k].alpha = 4'(exponent);
    end
    other_use = FREE_TOTAL - pool_cells - POOL_CELL_MARGIN;
    run(20);
  endtask

  // Floors of one long packet: a hold class reserved below it, a class at
  // fan-out 8 or 10 whose descriptor share would round below it, a class
  // that holds its credit idle, and settings past the guarantee
  task automatic directed_floor();
    int fit;
    int got;
    quiet_hub = 1;
    free_desc = (DESC_W + 1)'(NUM_DESC);

    // Fan-out 10 and 8: the most hold classes whose descriptor floors fit.
    // A fan-out rounded up to 16 would have given each class 13 or 16
    // cells from a share of 6,656 / 32 or 6,656 / 64.
    foreach (fit_fanout[i]) begin
      fit = DESC_FLOOR_LIMIT / (FLOOR_CELLS * fit_fanout[i]);
      floor_setup(fit, fit_fanout[i], 0, 0, 1200);
      link_up = '1;
      run(3000);
      for (int k = 0; k < fit; k++) begin
        got = held(k);
        if (got < FLOOR_CELLS)
          fail($sformatf("hold pair %0d of %0d at fan-out %0d got %0d cells", k, fit,
                         fit_fanout[i], got));
      end
      if (config_errors != 0) fail("configuration error with the floors within their limits");
      $display("%0d hold classes at fan-out %0d: pair 0 holds %0d cells, %0d descriptors promised",
               fit, fit_fanout[i], held(0), promised_desc);
    end

    // A class holding a long packet at fan-out 10 has its fan-out lowered to
    // 2: its promised descriptors are cut to its cells at 2 at the next
    // visit, without any credit coming back
    floor_setup(1, 10, 0, 0, 1200);
    link_up[0] = 1'b1;
    run(1000);
    got = int'(promised_desc);
    fanout[0][3:0] = 4'(2);
    run(300);
    if (int'(promised_desc) != 2 * held(0))
      fail($sformatf("fan-out lowered from 10 to 2: %0d descriptors promised for %0d cells (%0d before)",
                     promised_desc, held(0), got));

    // Every class reserved at 0 with no share is granted its floor
    floor_setup(NP, 1, 0, 0, 1600);
    link_up = '1;
    run(4000);
    for (int k = 0; k < NP; k++) begin
      if (held(k) < FLOOR_CELLS) fail($sformatf("pair %0d reserved at 0 got %0d", k, held(k)));
    end

    // A class with alpha 128 alone on 500 cells stops where the shared
    // pool is down to the floor guard, and a class whose link comes up later
    // finds its floor
    floor_setup(0, 1, 0, 15, 500);
    port_cfg[0].hold_classes = 8'h01;
    port_cfg[1].hold_classes = 8'h01;
    link_up[0] = 1'b1;
    run(4000);
    got = held(0);
    if (got > 500 - FLOOR_CELLS - FLOOR_GUARD + QUANTUM_CELLS
        || got < 500 - FLOOR_CELLS - FLOOR_GUARD - 1)
      fail($sformatf("idle holder took %0d of 500 cells", got));
    link_up[1] = 1'b1;
    run(1000);
    if (held(pair_of(1, 0)) < FLOOR_CELLS)
      fail($sformatf("late class got %0d beside an idle holder of %0d", held(pair_of(1, 0)), got));

    // Settings past both limits raise the error once, with both in the
    // index. Grants go on until the descriptors run out, 16 cells a visit,
    // so the classes end up holding 16 cells each and not a long packet.
    config_errors = 0;
    floor_setup(NP, 10, 200, 0, 1600);
    link_up = '1;
    run(3000);
    if (config_errors != 1 || config_index != 3)
      fail($sformatf("%0d configuration errors, last index %0h, with both limits past",
                     config_errors, config_index));
    got = 0;
    for (int k = 0; k < NP; k++) if (held(k) >= FLOOR_CELLS) got++;
    $display("both limits past: %0d of %0d classes hold a long packet, %0d descriptors promised",
             got, NP, promised_desc);
    if (DESC_FLOOR_LIMIT - int'(promised_desc) >= FLOOR_CELLS * 10)
      fail($sformatf("grants stopped with %0d descriptors promised past the limits",
                     promised_desc));

    // Back within the descriptor limit, then within the cell limit at 64
    // floors of 126 cells: no new error. A hold class at fan-out 0 then
    // raises it alone, and a reservation raised to 300 cells the cell limit.
    for (int k = 0; k < NP; k++) fanout[k/NC][4*(k%NC)+:4] = 4'(1);
    run(600);
    for (int k = 0; k < NP; k++) thresholds[k].reserve = (CELL_W + 1)'(126);
    run(600);
    if (config_errors != 1) fail("configuration error on a return within the limits");
    fanout[5][4*3+:4] = 4'(0);
    run(200);
    if (config_errors != 2 || config_index != 4)
      fail($sformatf("%0d configuration errors, last index %0h, with fan-out 0", config_errors,
                     config_index));
    port_cfg[5].hold_classes[3] = 1'b0;
    run(200);
    thresholds[9].reserve = (CELL_W + 1)'(300);
    run(200);
    if (config_errors != 3 || config_index != 1)
      fail($sformatf("%0d configuration errors, last index %0h, with the cell floors past",
                     config_errors, config_index));
    config_errors = 0;

    restart_all();
    free_desc = (DESC_W + 1)'(FREE_DESC);
    other_use = 0;
    for (int k = 0; k < NP; k++) begin
      thresholds[k].reserve = (CELL_W + 1)'(RESERVE);
      thresholds[k].alpha   = 4'(ALPHA_EXP);
      fanout[k/NC][4*(k%NC)+:4] = 4'(FANOUT_DEFAULT);
    end
    for (int l = 0; l < NL; l++) begin
      port_cfg[l].hold_classes = hold_random[l];
      fanout[l][4*l+:4] = 4'(l + 1);
    end
    quiet_hub = 0;
    run(CONFIG_SETTLE);
  endtask

  task automatic window_cases();
    logic [31:0] rdata;
    logic        rerr;
    expect_reg(WIN_WSTATUS, 32'h0, "status after reset");
    check_entry(0, 1);
    check_entry(NP - 1, 1);
    expect_reg(WIN_CMD, 32'h0, "command register");
    expect_reg(WIN_DATA4, 32'h0, "unused data register");
    expect_error(1'b0, WIN + 16'h08, '0);
    expect_error(1'b1, WIN + 16'h0C, 32'h1);
    expect_error(1'b0, WIN + 16'h30, '0);
    window_cmd(OP_READ, NP);
    expect_reg(WIN_WSTATUS, 32'h2, "status after a bad index");
    window_cmd(4, 0);
    expect_reg(WIN_WSTATUS, 32'h2, "status after a bad operation");
    window_cmd(OP_READ, 5);
    expect_reg(WIN_WSTATUS, 32'h0, "status after a good command");

    // Byte strobes
    set_entry(9, 16'h1234, 14'h0ABC);
    window_cmd(OP_READ, 9);
    access (1'b1, WIN_DATA0, 32'h0000_5678, 4'b0001, rdata, rerr);
    access (1'b1, WIN_DATA3, 32'h0000_1100, 4'b0010, rdata, rerr);
    window_cmd(OP_WRITE, 9);
    check_entry(9, 1);
    if (m_space[9] != 'h1278 || m_window[9] != 'h11BC) fail("byte strobes of the window data");
    // A command whose index byte 1 is not strobed writes entry 9
    write_reg(WIN_DATA0, 32'h0000_0777);
    access (1'b1, WIN_CMD, 32'h0001_0109, 4'b1101, rdata, rerr);
    check_entry(9, 1);
    if (m_space[9] != 'h777) fail("command byte strobes");
    set_entry(9, SPACE_RESET, WINDOW_RESET);
  endtask

  // Endpoints grant their space once the links are up
  // Every sync period, and at once when a link comes up with its counts
  // kept, each class of an up link gets a sync of its grant total
  task automatic directed_sync();
    int period_cycles;
    period_cycles = int'(real'(HUB_SYNC_PERIOD_NS) / 3.125);
    do_reset(3);
    link_up[3] = 1'b1;
    run(20);
    foreach (syncs_seen[k]) syncs_seen[k] = 0;
    run(3 * period_cycles + 20);
    for (int k = 0; k < NP; k++) begin
      if (k / NC == 3 && syncs_seen[k] < 3)
        fail($sformatf("pair %0d got %0d syncs in three sync periods", k, syncs_seen[k]));
      if (k / NC != 3 && syncs_seen[k] != 0)
        fail($sformatf("pair %0d of a link that is down got %0d syncs", k, syncs_seen[k]));
    end
    link_up[3] = 1'b0;
    run(100);
    foreach (syncs_seen[k]) syncs_seen[k] = 0;
    link_up[3] = 1'b1;
    run(40);
    for (int c = 0; c < NC; c++)
      if (syncs_seen[pair_of(3, c)] == 0)
        fail($sformatf("class %0d of link 3 got no sync when the link came up again", c));
    link_up[3] = 1'b0;
    run(20);
  endtask

  task automatic start_links(input bit [NL-1:0] links);
    for (int l = 0; l < NL; l++) begin
      if (links[l]) begin
        for (int c = 0; c < NC; c++) begin
          int k;
          k = pair_of(l, c);
          ep_g[k] = ep_space[k];
          ep_inc[k] = 0;
          link_q[l].push_back('{kind: EVT_CREDIT_GRANT, express: 1'b0, tclass: class_t'(c),
                              code: '0, value: 32'(ep_space[k])});
        end
        link_up[l]  = 1'b1;
        sched_on[l] = 1'b1;
      end
    end
    endpoints_on = 1;
  endtask

  task automatic configure_spaces();
    for (int k = 0; k < NP; k++) begin
      ep_space[k] = $urandom_range(24, 120);
      // A few pairs get less space in the hub than the endpoint grants, so
      // clamps happen in traffic too
      if (k % 13 == 5) set_entry(k, ep_space[k] - 4, $urandom_range(8, 48));
      else set_entry(k, ep_space[k], $urandom_range(8, 48));
    end
  endtask

  // Link restart without state in mid-traffic
  task automatic restart_link(input int l);
    int guard;
    sched_on[l] = 1'b0;
    link_up[l] = 1'b0;
    guard = 0;
    while (guard < 5000) begin
      bit busy;
      busy = link_q[l].size() != 0;
      foreach (inflight[i]) if (inflight[i].pair / NC == l) busy = 1;
      foreach (core_back[i]) if (core_back[i].pair / NC == l) busy = 1;
      foreach (transit[i]) if (transit[i].pair / NC == l) busy = 1;
      if (!busy) break;
      cycle();
      guard++;
    end
    run(30);
    for (int c = 0; c < NC; c++) begin
      int k;
      k = pair_of(l, c);
      ep_occ[k] = 0;
      ep_inc[k] = 0;
      ep_g[k] = 0;
    end
    link_q[l].push_back('{kind: EVT_RESYNC, express: 1'b0, tclass: '0, code: '0, value: '0});
    while (link_q[l].size() != 0) cycle();
    run(2);
    for (int c = 0; c < NC; c++) begin
      if (m_g[pair_of(l, c)] != 0 || m_c[pair_of(l, c)] != 0) fail("restart left counts");
    end
    start_links(NL'(1) << l);
    run(200);
    for (int c = 0; c < NC; c++) begin
      if (!synced[pair_of(l, c)])
        fail($sformatf("no sync to pair %0d after the restart", pair_of(l, c)));
    end
  endtask

  task automatic drain_and_check(input bit every_hold);
    int saved_loss;
    traffic = 0;
    hub_traffic = 0;
    saved_loss = loss_pct;
    loss_pct = 0;
    quiet_hub = 1;

    // A drop class keeps credit granted under a window written lower later
    // until it is used, so its endpoint sends those cells now
    for (int k = 0; k < NP; k++) begin
      int excess;
      excess = s16(h_tb[k] - r_sent[k]) - m_window[k];
      if (!port_cfg[k/NC].hold_classes[k%NC] && link_up[k/NC] && excess > 0) begin
        link_q[k/NC].push_back('{kind: EVT_CREDIT_RETURN, express: 1'b0, tclass: class_t'(k % NC),
                               code: '0, value: 32'(excess)});
        r_sent[k] = (r_sent[k] + excess) & 'hFFFF;
      end
    end

    // Endpoints free what they hold, and the next syncs repair lost credit
    run(800 + 2 * SYNC_PERIOD);
    for (int k = 0; k < NP; k++) begin
      int want;
      want = ep_space[k] < m_space[k] ? ep_space[k] : m_space[k];
      if (s16(m_g[k] - m_c[k]) != want)
        fail($sformatf(
             "pair %0d has %0d in hand after the drain, expected %0d", k, s16(m_g[k] - m_c[k]), want
             ));
      if (port_cfg[k/NC].hold_classes[k%NC]) begin
        if (every_hold && s16(h_tb[k] - r_deliv[k]) <= 0)
          fail($sformatf("hold pair %0d got no credit", k));
      end else if (s16(h_tb[k] - r_deliv[k]) != m_window[k]) begin
        fail($sformatf(
             "drop pair %0d holds %0d, window %0d", k, s16(h_tb[k] - r_deliv[k]), m_window[k]));
      end
    end
    for (int k = 0; k < NP; k += 5) check_entry(k, 1);
    quiet_hub = 0;
    loss_pct  = saved_loss;
    settle_reports();
  endtask

  initial begin
    errors = 0;
    cyc = 0;
    config_over = '0;
    config_changed = 0;
    config_errors = 0;
    config_index = 0;
    rst_n = 1'b0;
    traffic = 0;
    endpoints_on = 0;
    hub_traffic = 0;
    quiet_hub = 0;
    links_paused = 0;
    frees_paused = 0;
    sched_on = '0;
    link_up = '0;
    loss_pct = 5;
    abort_pct = 8;
    other_use = 0;
    transit_peak = 0;
    grant_events = 0;
    n_deq = 0;
    n_abort = 0;
    n_core_back = 0;
    n_lost = 0;
    reg_req = '0;
    ev_valid = '0;
    ev = '0;
    deq_valid = 1'b0;
    deq_queue = '0;
    deq_ready = 1'b1;
    head_len = '0;
    commit_valid = 1'b0;
    commit = '0;
    commit_ready = 1'b1;
    freed_valid = 1'b0;
    freed = '0;
    xevt_ready = '1;
    count_ready = 1'b1;
    count_low_left = 0;
    free_cells = (CELL_W + 1)'(FREE_TOTAL);
    free_desc = (DESC_W + 1)'(FREE_DESC);
    sync_period = NS_W'(HUB_SYNC_PERIOD_NS);
    markers = 0;
    for (int l = 0; l < NL; l++) begin
      disp_count[l]  = '{0, 0};
      marker_owed[l] = 0;
    end
    for (int l = 0; l < NL; l++) begin
      port_cfg[l] = '0;
      hold_random[l] = NC'($urandom_range(0, 255));
      port_cfg[l].hold_classes = hold_random[l];
      fanout[l] = {8{4'(FANOUT_DEFAULT)}};
      fanout[l][4*l+:4] = 4'(l + 1);
    end
    for (int q = 0; q < NP; q++) begin
      thresholds[q].reserve = (CELL_W + 1)'(RESERVE);
      thresholds[q].alpha   = 4'(ALPHA_EXP);
    end

    do_reset(4);

    // An access in the first cycle after reset
    expect_reg(WIN_DATA1, 32'h0, "first cycle after reset");
    window_cases();
    directed_rules();
    directed_hub();
    directed_floor();
    directed_sync();

    // Random traffic on every link
    do_reset(3);
    expect_reg(WIN_WSTATUS, 32'h0, "first cycle after reset");
    configure_spaces();
    start_links('1);
    traffic = 1;
    hub_traffic = 1;
    run(6000);
    restart_link(2);
    run(3000);
    set_entry(pair_of(4, 1), 10, 12);
    run(3000);
    drain_and_check(1);

    // Core reset in mid-traffic, then more traffic
    traffic = 1;
    hub_traffic = 1;
    run(1500);
    do_reset(3);
    other_use = 300;
    expect_reg(WIN_DATA0, 32'h0, "first cycle after reset");
    configure_spaces();
    start_links('1);
    traffic = 1;
    hub_traffic = 1;
    run(5000);
    drain_and_check(1);

    // A nearly full buffer with hold classes only: grants stop at the
    // unpromised free cells less the margin
    do_reset(3);
    other_use = FREE_TOTAL - 60 - POOL_CELL_MARGIN;
    for (int l = 0; l < NL; l++) port_cfg[l].hold_classes = '1;
    configure_spaces();
    start_links('1);
    traffic = 1;
    hub_traffic = 1;
    run(2500);
    drain_and_check(0);

    promise_on_writes();

    $display("%0d dequeues, %0d aborts, %0d core give-backs, %0d lost grants, %0d hub grants",
             n_deq, n_abort, n_core_back, n_lost, grant_events);
    $display("at most %0d cells between a return and their commit", transit_peak);
    if (grant_events < 200) fail($sformatf("only %0d grants reached the links", grant_events));
    $display("%0d restart markers", markers);
    for (int l = 0; l < NL; l++)
    if (marker_owed[l]) fail($sformatf("link %0d restarted and got no marker", l));
    if (n_deq < 1000 || n_abort < 20 || n_core_back < 10 || n_lost < 20)
      fail("random traffic too thin");
    if (errors == 0) $display("PASS credit");
    $finish;
  end

endmodule
