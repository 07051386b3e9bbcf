// Cover points of the hub test plan, bound into ptl_hub for the coverage build
module ptl_hub_cover
  import ptl_pkg::*;
  import ptl_gate_pkg::*;
  import ptl_stream_pkg::*;
#(
    parameter int unsigned NUM_ERR_SRC  = 7,
    parameter int unsigned NUM_DROP_SRC = 3
) (
    input logic                   core_clk,
    input logic                   core_rst_n,
    input logic                   apb_rst_n,
    input logic                   host_rst_n,
    input logic [  NUM_LINKS-1:0] link_rst_n,
    input logic [NUM_UPLINKS-1:0] xgmii_rst_n,
    input logic [  NUM_LINKS-1:0] link_clk,

    input logic [NUM_PORTS-1:0] xing_ingress_valid,
    input logic [  NUM_CTX-1:0] egress_xing_valid,

    input logic      [NUM_PORTS-1:0] xing_core_evt_valid,
    input port_evt_t [NUM_PORTS-1:0] xing_core_evt,
    input logic      [NUM_PORTS-1:0] core_xing_evt_ready,

    input logic      [NUM_DROP_SRC-1:0] drop_valid,
    input drop_evt_t [NUM_DROP_SRC-1:0] drop_evt,

    input logic     [NUM_ERR_SRC-1:0] err_valid,
    input err_evt_t [NUM_ERR_SRC-1:0] err_evt,
    input logic                       bufmgr_err_valid,
    input logic                       eqm_err_valid,
    input logic                       egress_cell_err_valid,
    input logic                       egress_desc_err_valid,
    input logic                       events_err_valid,
    input logic                       sched_err_valid,
    input logic                       credit_err_valid,
    input logic                       first_valid,
    input logic                       first_clear,
    input logic                       any_event,

    input logic [NUM_NET_PORTS-1:0]                  swap_apply,
    input logic [NUM_NET_PORTS-1:0]                  swap_error,
    input logic [NUM_NET_PORTS-1:0]                  admin_refused,
    input logic [NUM_NET_PORTS-1:0][           15:0] guard,
    input logic [NUM_NET_PORTS-1:0]                  port_gated,
    input logic [NUM_NET_PORTS-1:0][NUM_CLASSES-1:0] gate_open,
    input logic [NUM_QUEUES-1:0]                     queue_nonempty,
    input logic [NUM_NET_PORTS*NUM_CLASSES-1:0]      queue_eligible,

    input logic   cbs_charge_valid_s2,
    input ltime_t cbs_charge_zero_s2,
    input ltime_t cbs_charge_start_s2,
    input logic   cbs_charge_valid_s3,
    input ltime_t cbs_charge_floor_s3,
    input ltime_t cbs_charge_spent_s3,

    input logic [NUM_LINKS-1:0]                  cut_event,
    input logic [NUM_LINKS-1:0][LINK_FRAG_W-1:0] cut_frag,

    input logic                    frer_recover,
    input frer_result_e            frer_result,
    input logic signed [SEQ_W:0]   frer_distance,
    input logic signed [SEQ_W:0]   frer_limit,
    input logic                    frer_reset
);

  // Points of the sampled covergroups
  typedef enum int unsigned {
    LINK_CRC,
    LINK_FRAMING,
    LINK_SEQUENCE,
    LINK_BLOCK,
    LINK_PROTOCOL,
    LINK_REPLAY_CORRECTED,
    LINK_REPLAY_ECC,
    UPLINK_LOCAL_FAULT,
    UPLINK_REMOTE_FAULT,
    UPLINK_OVERFLOW
  } link_error_e;

  typedef enum int unsigned {
    REPLAY_NAK_SENT,
    REPLAY_NAK_RECEIVED,
    REPLAY_TIMER,
    REPLAY_RESENT,
    REPLAY_LIMIT,
    RESYNC_LINK_UP,
    RESYNC_KEPT_STATE,
    RESYNC_WITHOUT_STATE
  } replay_e;

  typedef enum int unsigned {
    GATE_SWAP_LINK,
    GATE_SWAP_UPLINK,
    GATE_SWAP_ERROR,
    GATE_ADMIN_REFUSED,
    GATE_GUARD_HOLD,
    GATE_SWAP_IN_GUARD
  } gate_e;

  typedef enum int unsigned {
    FRER_FIRST,
    FRER_NEXT,
    FRER_AFTER_LOSS,
    FRER_LATE,
    FRER_DUPLICATE,
    FRER_OUT_OF_ORDER,
    FRER_ROGUE_AHEAD,
    FRER_ROGUE_BEHIND,
    FRER_WINDOW_FRONT,
    FRER_WINDOW_BACK,
    FRER_RESET_BY_FRAME,
    FRER_RESET_BY_SWEEP
  } frer_e;

  typedef enum int unsigned {
    SOURCE_BUFMGR,
    SOURCE_EQM,
    SOURCE_EGRESS_CELL,
    SOURCE_EGRESS_DESC,
    SOURCE_PORT_EVENTS,
    SOURCE_SCHED,
    SOURCE_CREDIT
  } source_e;

  typedef enum int unsigned {
    FIRST_CAPTURED,
    FIRST_AFTER_CLEAR,
    FIRST_HELD,
    FIRST_SAME_CYCLE
  } first_e;

  typedef enum int unsigned {
    RESET_CORE,
    RESET_APB,
    RESET_HOST,
    RESET_LINK,
    RESET_UPLINK
  } reset_e;

  covergroup cg_link_errors with function sample (link_error_e point);
    cp_error: coverpoint point {
      bins bad_crc = {LINK_CRC};
      bins framing = {LINK_FRAMING};
      bins out_of_sequence = {LINK_SEQUENCE};
      bins control_block = {LINK_BLOCK};
      bins protocol = {LINK_PROTOCOL};
      bins replay_ram_corrected = {LINK_REPLAY_CORRECTED};
      bins replay_ram_uncorrectable = {LINK_REPLAY_ECC};
      bins uplink_local_fault = {UPLINK_LOCAL_FAULT};
      bins uplink_remote_fault = {UPLINK_REMOTE_FAULT};
      // Not reachable from the ports. An uplink's crossing drains faster
      // than the line fills it while the core runs, and the MAC pushes
      // nothing while the core is down.
      bins uplink_fifo_overflow = {UPLINK_OVERFLOW};
    }
  endgroup

  covergroup cg_replay with function sample (replay_e point);
    cp_path: coverpoint point {
      bins nak_sent = {REPLAY_NAK_SENT};
      bins nak_received = {REPLAY_NAK_RECEIVED};
      bins timer_replay = {REPLAY_TIMER};
      bins frame_resent = {REPLAY_RESENT};
      bins replay_limit = {REPLAY_LIMIT};
      bins link_up = {RESYNC_LINK_UP};
      bins resync_kept_state = {RESYNC_KEPT_STATE};
      bins resync_without_state = {RESYNC_WITHOUT_STATE};
    }
  endgroup

  covergroup cg_drops with function sample (drop_reason_e reason);
    cp_reason: coverpoint reason {
      bins crc = {DROP_CRC};
      bins runt = {DROP_RUNT};
      bins oversize = {DROP_OVERSIZE};
      bins framing = {DROP_FRAMING};
      bins truncated = {DROP_TRUNCATED};
      bins no_route = {DROP_NO_ROUTE};
      bins vlan = {DROP_VLAN};
      bins filter = {DROP_FILTER};
      bins gate = {DROP_GATE};
      bins sdu = {DROP_SDU};
      bins meter = {DROP_METER};
      bins duplicate = {DROP_DUPLICATE};
      bins rogue = {DROP_ROGUE};
      bins late = {DROP_LATE};
      bins out_of_order = {DROP_OUT_OF_ORDER};
      bins no_space = {DROP_NO_SPACE};
      bins no_desc = {DROP_NO_DESC};
      bins fanout = {DROP_FANOUT};
      bins port_down = {DROP_PORT_DOWN};
      bins poison = {DROP_POISON};
      // Not reachable from the ports, as for the uplink overflow above. A
      // link frame that finds its crossing full gets a nak and is replayed.
      bins fifo_overflow = {DROP_FIFO_OVERFLOW};
    }
  endgroup

  covergroup cg_gate with function sample (gate_e point);
    cp_gate: coverpoint point {
      bins swap_link = {GATE_SWAP_LINK};
      bins swap_uplink = {GATE_SWAP_UPLINK};
      bins swap_error = {GATE_SWAP_ERROR};
      bins admin_write_refused = {GATE_ADMIN_REFUSED};
      bins guard_band_hold = {GATE_GUARD_HOLD};
      bins swap_in_guard_band = {GATE_SWAP_IN_GUARD};
    }
  endgroup

  covergroup cg_cbs with function sample (logic high, logic low);
    cp_high: coverpoint high {bins credit_at_high_limit = {1'b1};}
    cp_low: coverpoint low {bins credit_at_low_limit = {1'b1};}
  endgroup

  covergroup cg_preemption with function sample (logic [LINK_FRAG_W-1:0] fragment);
    cp_fragment: coverpoint fragment {
      bins cut_in_fragment_0 = {0};
      bins cut_in_fragment_1 = {1};
      bins cut_in_fragment_2 = {2};
      bins cut_in_fragment_3 = {3};
      bins cut_in_fragment_4 = {4};
      bins cut_in_fragment_5 = {5};
    }
  endgroup

  covergroup cg_frer with function sample (frer_e point);
    cp_window: coverpoint point {
      bins first = {FRER_FIRST};
      bins next = {FRER_NEXT};
      bins after_loss = {FRER_AFTER_LOSS};
      bins late_in_window = {FRER_LATE};
      bins duplicate = {FRER_DUPLICATE};
      bins out_of_order = {FRER_OUT_OF_ORDER};
      bins rogue_ahead = {FRER_ROGUE_AHEAD};
      bins rogue_behind = {FRER_ROGUE_BEHIND};
      bins window_front_edge = {FRER_WINDOW_FRONT};
      bins window_back_edge = {FRER_WINDOW_BACK};
      // Both resets count alike at the ports, so a test cannot aim at one.
      // A frame carries the reset only when it comes after the timeout and
      // before the sweep has revisited its stream.
      bins reset_timeout_on_frame = {FRER_RESET_BY_FRAME};
      bins reset_timeout_by_sweep = {FRER_RESET_BY_SWEEP};
    }
  endgroup

  covergroup cg_error_sources with function sample (source_e source);
    cp_source: coverpoint source {
      bins bufmgr = {SOURCE_BUFMGR};
      bins eqm = {SOURCE_EQM};
      bins egress_cell = {SOURCE_EGRESS_CELL};
      bins egress_desc = {SOURCE_EGRESS_DESC};
      bins port_events = {SOURCE_PORT_EVENTS};
      bins sched = {SOURCE_SCHED};
      bins credit = {SOURCE_CREDIT};
    }
  endgroup

  covergroup cg_error_kinds with function sample (err_kind_e kind);
    cp_kind: coverpoint kind {
      bins replay_limit = {ERR_REPLAY_LIMIT};
      bins replay_ecc = {ERR_REPLAY_ECC};
      bins credit_over = {ERR_CREDIT_OVER};
      bins credit_under = {ERR_CREDIT_UNDER};
      bins cell_ecc = {ERR_CELL_ECC};
      bins desc_ecc = {ERR_DESC_ECC};
      bins link_ecc = {ERR_LINK_ECC};
      bins frame_ecc = {ERR_FRAME_ECC};
      // Not reachable from the ports. Only a fault in the logic or in the
      // owner and frame state RAMs leaves a cell allocated to a dead frame.
      bins leak = {ERR_LEAK};
      // Not reachable from the ports, as for the uplink overflow. The other
      // cause, an uplink transmitter running dry inside a frame, is not
      // expected either.
      bins fifo_overflow = {ERR_FIFO_OVERFLOW};
      bins port_down = {ERR_PORT_DOWN};
      bins gcl_swap = {ERR_GCL_SWAP};
      bins qlink_ecc = {ERR_QLINK_ECC};
      bins owner_ecc = {ERR_OWNER_ECC};
    }
  endgroup

  covergroup cg_first_error with function sample (first_e point);
    cp_capture: coverpoint point {
      bins captured = {FIRST_CAPTURED};
      bins captured_after_clear = {FIRST_AFTER_CLEAR};
      bins later_error_held = {FIRST_HELD};
      bins two_sources_one_cycle = {FIRST_SAME_CYCLE};
    }
  endgroup

  covergroup cg_resets with function sample (reset_e point);
    cp_reset: coverpoint point {
      bins core_alone = {RESET_CORE};
      bins apb_alone = {RESET_APB};
      bins host_alone = {RESET_HOST};
      bins link_alone = {RESET_LINK};
      bins uplink_alone = {RESET_UPLINK};
    }
  endgroup

  cg_link_errors link_errors = new();
  cg_replay      replay = new();
  cg_drops       drops = new();
  cg_gate        gate = new();
  cg_cbs         cbs = new();
  cg_preemption  preemption = new();
  cg_frer        frer = new();
  cg_error_sources error_sources = new();
  cg_error_kinds error_kinds = new();
  cg_first_error first_error = new();
  cg_resets      resets = new();

  function automatic logic earlier(input ltime_t a, input ltime_t b);
    ltime_t difference;
    difference = a - b;
    return difference[LTIME_W-1];
  endfunction

  // Port events taken by the core
  always @(posedge core_clk) begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (xing_core_evt_valid[p] && core_xing_evt_ready[p]) begin
        automatic port_evt_t evt = xing_core_evt[p];
        automatic link_state_value_t state = link_state_value_t'(xing_core_evt[p].value);
        if (p < NUM_LINKS) begin
          if (evt.kind == EVT_STAT) begin
            case (int'(evt.code))
              STATS_CRC_ERRORS: link_errors.sample(LINK_CRC);
              STATS_FRAMING_ERRORS: link_errors.sample(LINK_FRAMING);
              STATS_SEQUENCE_ERRORS: link_errors.sample(LINK_SEQUENCE);
              STATS_BLOCK_ERRORS: link_errors.sample(LINK_BLOCK);
              STATS_PROTOCOL_ERRORS: link_errors.sample(LINK_PROTOCOL);
              STATS_REPLAY_CORRECTED: link_errors.sample(LINK_REPLAY_CORRECTED);
              STATS_NAKS_SENT: replay.sample(REPLAY_NAK_SENT);
              STATS_NAKS_RECEIVED: replay.sample(REPLAY_NAK_RECEIVED);
              STATS_TIMER_REPLAYS: replay.sample(REPLAY_TIMER);
              STATS_RESENT: replay.sample(REPLAY_RESENT);
              STATS_LINK_UPS: replay.sample(RESYNC_LINK_UP);
              default: ;
            endcase
          end
          if (evt.kind == EVT_ERROR && evt.code == 8'(ERR_REPLAY_ECC))
            link_errors.sample(LINK_REPLAY_ECC);
          if (evt.kind == EVT_ERROR && evt.code == 8'(ERR_REPLAY_LIMIT)) replay.sample(REPLAY_LIMIT);
          if (evt.kind == EVT_RESYNC) replay.sample(RESYNC_WITHOUT_STATE);
          if (evt.kind == EVT_LINK_STATE && state.up && state.kept) replay.sample(RESYNC_KEPT_STATE);
        end else if (p < NUM_NET_PORTS) begin
          if (evt.kind == EVT_LINK_STATE && evt.code == 8'(FAULT_LOCAL))
            link_errors.sample(UPLINK_LOCAL_FAULT);
          if (evt.kind == EVT_LINK_STATE && evt.code == 8'(FAULT_REMOTE))
            link_errors.sample(UPLINK_REMOTE_FAULT);
          if (evt.kind == EVT_ERROR && evt.code == 8'(ERR_FIFO_OVERFLOW))
            link_errors.sample(UPLINK_OVERFLOW);
        end
      end
    end
  end

  // Drops of every source
  always @(posedge core_clk) begin
    for (int unsigned s = 0; s < NUM_DROP_SRC; s++) begin
      if (drop_valid[s]) drops.sample(drop_evt[s].reason);
    end
  end

  // Error sources and first-error capture
  always @(posedge core_clk) begin
    if (bufmgr_err_valid) error_sources.sample(SOURCE_BUFMGR);
    if (eqm_err_valid) error_sources.sample(SOURCE_EQM);
    if (egress_cell_err_valid) error_sources.sample(SOURCE_EGRESS_CELL);
    if (egress_desc_err_valid) error_sources.sample(SOURCE_EGRESS_DESC);
    if (events_err_valid) error_sources.sample(SOURCE_PORT_EVENTS);
    if (sched_err_valid) error_sources.sample(SOURCE_SCHED);
    if (credit_err_valid) error_sources.sample(SOURCE_CREDIT);
    for (int unsigned s = 0; s < NUM_ERR_SRC; s++) begin
      if (err_valid[s]) error_kinds.sample(err_evt[s].kind);
    end
    if (any_event) begin
      if (!first_valid) first_error.sample(FIRST_CAPTURED);
      else if (first_clear) first_error.sample(FIRST_AFTER_CLEAR);
      else first_error.sample(FIRST_HELD);
      if ((!first_valid || first_clear) && $countones(err_valid) > 1)
        first_error.sample(FIRST_SAME_CYCLE);
    end
  end

  // Gate lists, guard band and shapers. A guard hold is an open gate whose
  // queue waits although nothing but the window end stops it.
  logic [NUM_NET_PORTS-1:0] guard_hold;

  always_comb begin
    guard_hold = '0;
    for (int unsigned p = 0; p < NUM_NET_PORTS; p++) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        automatic int unsigned q = p * NUM_CLASSES + c;
        if (port_gated[p] && guard[p] != '0 && gate_open[p][c] && queue_nonempty[q] &&
            !queue_eligible[q])
          guard_hold[p] = 1'b1;
      end
    end
  end

  always @(posedge core_clk) begin
    for (int unsigned p = 0; p < NUM_NET_PORTS; p++) begin
      if (swap_apply[p]) gate.sample(p < NUM_LINKS ? GATE_SWAP_LINK : GATE_SWAP_UPLINK);
      if (swap_apply[p] && guard_hold[p]) gate.sample(GATE_SWAP_IN_GUARD);
      if (swap_error[p]) gate.sample(GATE_SWAP_ERROR);
      if (admin_refused[p]) gate.sample(GATE_ADMIN_REFUSED);
      if (guard_hold[p]) gate.sample(GATE_GUARD_HOLD);
    end
    if (cbs_charge_valid_s2 || cbs_charge_valid_s3)
      cbs.sample(cbs_charge_valid_s2 && earlier(cbs_charge_zero_s2, cbs_charge_start_s2),
                 cbs_charge_valid_s3 && earlier(cbs_charge_floor_s3, cbs_charge_spent_s3));
  end

  // Preemption cuts, in each link's own clock
  for (genvar i = 0; i < NUM_LINKS; i++) begin : g_link
    always @(posedge link_clk[i]) begin
      if (cut_event[i]) preemption.sample(cut_frag[i]);
    end
  end

  // Recovery window
  always @(posedge core_clk) begin
    if (frer_recover) begin
      case (frer_result)
        RESULT_PASS_FIRST: frer.sample(FRER_FIRST);
        RESULT_PASS_NEW: frer.sample(frer_distance == 1 ? FRER_NEXT : FRER_AFTER_LOSS);
        RESULT_PASS_LATE: frer.sample(FRER_LATE);
        RESULT_DUPLICATE: frer.sample(FRER_DUPLICATE);
        RESULT_OUT_OF_ORDER: frer.sample(FRER_OUT_OF_ORDER);
        RESULT_ROGUE: frer.sample(frer_distance > 0 ? FRER_ROGUE_AHEAD : FRER_ROGUE_BEHIND);
        default: ;
      endcase
      if (frer_result != RESULT_PASS_FIRST && frer_result != RESULT_ROGUE) begin
        if (frer_distance == frer_limit - 1) frer.sample(FRER_WINDOW_FRONT);
        if (frer_distance == 1 - frer_limit) frer.sample(FRER_WINDOW_BACK);
      end
    end
    if (frer_reset) frer.sample(frer_recover ? FRER_RESET_BY_FRAME : FRER_RESET_BY_SWEEP);
  end

  // Each reset alone, within 1,000 core cycles of traffic
  localparam int unsigned QUIET_CYCLES = 1000;
  int unsigned quiet = QUIET_CYCLES;
  logic        core_rst_q = 1'b1;
  logic        apb_rst_q = 1'b1;
  logic        host_rst_q = 1'b1;
  logic [NUM_LINKS-1:0] link_rst_q = '1;
  logic [NUM_UPLINKS-1:0] xgmii_rst_q = '1;

  always @(posedge core_clk) begin
    automatic int unsigned low = 32'(!core_rst_n) + 32'(!apb_rst_n) + 32'(!host_rst_n) +
        $countones(~link_rst_n) + $countones(~xgmii_rst_n);
    if (xing_ingress_valid != '0 || egress_xing_valid != '0) quiet = 0;
    else if (quiet < QUIET_CYCLES) quiet++;
    if (low == 1 && quiet < QUIET_CYCLES) begin
      if (core_rst_q && !core_rst_n) resets.sample(RESET_CORE);
      if (apb_rst_q && !apb_rst_n) resets.sample(RESET_APB);
      if (host_rst_q && !host_rst_n) resets.sample(RESET_HOST);
      if ((link_rst_q & ~link_rst_n) != '0) resets.sample(RESET_LINK);
      if ((xgmii_rst_q & ~xgmii_rst_n) != '0) resets.sample(RESET_UPLINK);
    end
    core_rst_q  <= core_rst_n;
    apb_rst_q   <= apb_rst_n;
    host_rst_q  <= host_rst_n;
    link_rst_q  <= link_rst_n;
    xgmii_rst_q <= xgmii_rst_n;
  end

endmodule
