// Look-ahead walker of one port's gate list. It reads the operating list one
// entry at a time, a fixed horizon ahead of local time, and turns the entries
// into open intervals per class, kept in a short queue per class. From these
// come the present gate states, the next two intervals each class can use and
// the longest interval per class. A swap known ahead cuts the walked list at
// the swap time, and the walker goes on with the admin bank from there.
module ptl_gate_walk
  import ptl_pkg::*;
  import ptl_gate_pkg::*;
#(
    parameter bit          IS_LINK        = 1'b1,
    parameter int unsigned HORIZON_NS     = 8000,
    parameter int unsigned SPAN_DEPTH     = 6,
    parameter int unsigned LONGEST_CAP_NS = 7600,
    parameter int unsigned LEN_FIELD_W    = 9
) (
    input logic   clk,
    input logic   rst_n,
    input ltime_t now_lin,

    // Gating on, and a restart on enable, step or retry
    input logic restart,
    input logic enable,
    input logic enable_rise,

    // Start of the operating list from the start job
    input logic   start_valid,
    input logic   start_far,
    input ltime_t start_ref_lin,
    input ltime_t start_first_lin,

    // Bank registers and the armed swap
    input logic                     oper_bank,
    input logic   [LEN_FIELD_W-1:0] oper_len,
    input logic   [       NS_W-1:0] oper_cycle,
    input logic   [LEN_FIELD_W-1:0] admin_len,
    input logic   [       NS_W-1:0] admin_cycle,
    input logic                     swap_armed,
    input logic                     swap_ready,
    input logic                     swap_unknown,
    input ltime_t                   swap_lin,
    input ltime_t                   swap_start_lin,

    // List RAM reads
    output logic                   walk_read,
    output logic                   walk_bank,
    output logic       [GCL_W-1:0] walk_idx,
    input  gcl_entry_t             ram_rdata,

    // Hold and release entries toward the hold FIFOs
    input  logic      hold_full,
    output logic      hold_push,
    output hold_evt_t hold_new,

    // Gate view for the scheduler
    output logic       [NUM_CLASSES-1:0] open_now,
    output class_win_t [NUM_CLASSES-1:0] class_win,
    output logic                         longest_known,
    output rel_t       [NUM_CLASSES-1:0] class_longest
);

  localparam int unsigned SPAN_COUNT_W = $clog2(SPAN_DEPTH + 1);
  localparam ltime_t HORIZON = ltime_t'(HORIZON_NS);
  localparam logic [NS_W-1:0] CYCLE_RESET = NS_W'(1_000_000);
  localparam ltime_t FAR_GAP_NS = ltime_t'(32'd1 << 30);

  function automatic logic earlier(input ltime_t a, input ltime_t b);
    ltime_t difference;
    difference = a - b;
    return difference[LTIME_W-1];
  endfunction

  function automatic rel_t rel_of(input ltime_t at, input ltime_t now);
    ltime_t difference;
    difference = at - now;
    if (difference[LTIME_W-1]) return '0;
    if (difference >= ltime_t'(REL_MAX)) return REL_MAX;
    return rel_t'(difference);
  endfunction

  // Look-ahead walker
  typedef enum logic [2:0] {
    WALK_OFF,
    WALK_RESTART,
    WALK_READ,
    WALK_DATA,
    WALK_END,
    WALK_CUT,
    WALK_APPLY,
    WALK_WAIT
  } walk_state_e;

  walk_state_e                                        walk_state;
  logic                                               walk_gap;
  logic                                               walk_cut;
  logic        [   LEN_FIELD_W-1:0]                   walk_len;
  logic        [          NS_W-1:0]                   walk_cycle;
  ltime_t                                             walk_cycle_start;
  ltime_t                                             seg_start;
  ltime_t                                             seg_end;
  ltime_t                                             entry_end;
  ltime_t                                             cycle_end;
  logic        [   NUM_CLASSES-1:0]                   seg_gates;
  gcl_op_e                                            seg_op;
  logic        [GCL_INTERVAL_W-1:0]                   seg_interval;
  ltime_t                                             target;
  logic                                               walk_room;
  logic                                               walk_apply;
  logic                                               swap_pending_walk;
  logic                                               cut_found;
  logic                                               walk_swapped;
  logic                                               late_cut;
  ltime_t                                             late_cut_end;
  logic                                               walk_advance;

  // Class intervals
  logic        [   NUM_CLASSES-1:0]                   class_open;
  ltime_t      [   NUM_CLASSES-1:0]                   class_since;
  ltime_t      [   NUM_CLASSES-1:0][  SPAN_DEPTH-1:0] span_open;
  ltime_t      [   NUM_CLASSES-1:0][  SPAN_DEPTH-1:0] span_close;
  logic        [   NUM_CLASSES-1:0][SPAN_COUNT_W-1:0] span_count;
  logic        [   NUM_CLASSES-1:0]                   span_push;
  logic        [   NUM_CLASSES-1:0]                   span_pop;
  ltime_t                                             known_until;


  assign target = now_lin + HORIZON;
  assign walk_read = (walk_state == WALK_READ);
  assign swap_pending_walk = swap_armed && swap_ready && !walk_swapped;
  assign cycle_end = walk_cycle_start + ltime_t'(walk_cycle);

  always_comb begin
    walk_room = 1'b1;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (class_open[c] && !seg_gates[c] && (span_count[c] == SPAN_COUNT_W'(SPAN_DEPTH))) begin
        walk_room = 1'b0;
      end
    end
    if (IS_LINK && (seg_op != GCL_OP_SET) && hold_full) begin
      walk_room = 1'b0;
    end
  end

  assign walk_apply = (walk_state == WALK_APPLY) && walk_room && !restart;
  assign hold_push  = walk_apply && IS_LINK && (seg_op != GCL_OP_SET);
  assign hold_new   = '{hold: (seg_op == GCL_OP_HOLD), at: seg_start};

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      span_push[c] = walk_apply && class_open[c] && !seg_gates[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state <= WALK_OFF;
      walk_gap   <= 1'b0;
      walk_cut   <= 1'b0;
      walk_bank  <= 1'b0;
      walk_idx   <= '0;
      walk_len   <= LEN_FIELD_W'(1);
      walk_cycle <= CYCLE_RESET;
      class_open <= '0;
    end else if (restart) begin
      walk_state <= (enable || enable_rise) ? WALK_RESTART : WALK_OFF;
      walk_cut   <= 1'b0;
      class_open <= '0;
    end else begin
      case (walk_state)
        WALK_OFF: begin
        end

        WALK_RESTART: begin
          walk_cut <= 1'b0;
          if (start_valid && !swap_unknown) begin
            walk_bank  <= oper_bank;
            walk_len   <= oper_len;
            walk_cycle <= oper_cycle;
            walk_idx   <= '0;
            if (start_far || earlier(start_ref_lin, start_first_lin)) begin
              walk_gap   <= 1'b1;
              walk_cut   <= 1'b0;
              walk_state <= WALK_APPLY;
            end else begin
              walk_gap   <= 1'b0;
              walk_state <= WALK_READ;
            end
          end
        end

        WALK_READ: walk_state <= WALK_DATA;
        WALK_DATA: walk_state <= WALK_END;
        WALK_END:  walk_state <= WALK_CUT;

        WALK_CUT: begin
          walk_cut   <= cut_found;
          walk_state <= WALK_APPLY;
        end

        WALK_APPLY: begin
          if (walk_room) begin
            class_open <= seg_gates;
            walk_state <= WALK_WAIT;
          end
        end

        WALK_WAIT: begin
          if (late_cut) begin
            walk_cut <= 1'b1;
          end else if (walk_advance) begin
            if (walk_cut) begin
              walk_bank  <= !walk_bank;
              walk_len   <= admin_len;
              walk_cycle <= admin_cycle;
              walk_idx   <= '0;
              walk_cut   <= 1'b0;
              if (earlier(swap_lin, swap_start_lin)) begin
                walk_gap   <= 1'b1;
                walk_state <= WALK_APPLY;
              end else begin
                walk_gap   <= 1'b0;
                walk_state <= WALK_READ;
              end
            end else if (walk_gap) begin
              walk_gap   <= 1'b0;
              walk_state <= WALK_READ;
            end else begin
              walk_state <= WALK_READ;
              if ((32'(walk_idx) + 1 >= 32'(walk_len)) || (seg_end == cycle_end)) begin
                walk_idx <= '0;
              end else begin
                walk_idx <= walk_idx + 1'b1;
              end
            end
          end
        end

        default: walk_state <= WALK_OFF;
      endcase
    end
  end

  // Segment datapath
  always_ff @(posedge clk) begin
    case (walk_state)
      WALK_RESTART: begin
        if (start_valid && !swap_unknown) begin
          seg_gates <= '1;
          seg_op    <= GCL_OP_SET;
          if (start_far) begin
            seg_start <= start_ref_lin;
            seg_end   <= start_ref_lin + FAR_GAP_NS;
          end else if (earlier(start_ref_lin, start_first_lin)) begin
            seg_start <= start_ref_lin;
            seg_end   <= start_first_lin;
          end else begin
            seg_start        <= start_first_lin;
            walk_cycle_start <= start_first_lin;
          end
        end
      end

      WALK_DATA: begin
        seg_gates    <= ram_rdata.gates;
        seg_op       <= ram_rdata.op;
        seg_interval <= ram_rdata.interval;
      end

      // Entries run one after the other and the last one fills the cycle
      WALK_END: begin
        if ((32'(walk_idx) + 1 >= 32'(walk_len)) || (seg_interval >= 32'(walk_cycle))) begin
          entry_end <= cycle_end;
        end else begin
          entry_end <= seg_start + seg_interval;
        end
      end

      // A swap already behind the walker cuts the entry at once
      WALK_CUT: begin
        if (cut_found) begin
          seg_end <= earlier(swap_lin, seg_start) ? seg_start : swap_lin;
        end else if (!earlier(cycle_end, entry_end)) begin
          seg_end <= entry_end;
        end else begin
          seg_end <= cycle_end;
        end
      end

      WALK_WAIT: begin
        if (late_cut) begin
          seg_end <= late_cut_end;
        end else if (walk_advance) begin
          seg_start <= seg_end;
          if (walk_cut) begin
            if (earlier(swap_lin, swap_start_lin)) begin
              seg_end   <= swap_start_lin;
              seg_gates <= '1;
              seg_op    <= GCL_OP_SET;
            end
            walk_cycle_start <= swap_start_lin;
          end else if (walk_gap) begin
            walk_cycle_start <= seg_end;
          end else if ((32'(walk_idx) + 1 >= 32'(walk_len)) || (seg_end == cycle_end)) begin
            walk_cycle_start <= cycle_end;
          end
        end
      end

      default: begin
      end
    endcase
  end

  assign cut_found = swap_pending_walk && !earlier(
      entry_end, swap_lin
  ) && !earlier(
      cycle_end, swap_lin
  );

  // A swap that becomes known while the walker waits out a segment, a gap
  // before the first cycle included, cuts that segment here. Without this a
  // long entry or gap read before the swap was known would run straight past
  // it and the new list would never be walked.
  assign late_cut = (walk_state == WALK_WAIT) && swap_pending_walk && !walk_cut && earlier(
      swap_lin, seg_end
  );
  assign late_cut_end = earlier(swap_lin, seg_start) ? seg_start : swap_lin;
  assign walk_advance = (walk_state == WALK_WAIT) && !late_cut && !earlier(
      target, seg_end
  ) && (walk_cut || !(walk_gap && start_far)) && !swap_unknown;

  // The walker follows the new list from the cut until the registers swap,
  // and the armed swap must not cut that list again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_swapped <= 1'b0;
    end else if (restart || !swap_armed) begin
      walk_swapped <= 1'b0;
    end else if (walk_advance && walk_cut) begin
      walk_swapped <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_until <= '0;
    end else if (walk_apply) begin
      known_until <= seg_end;
    end else if (late_cut) begin
      known_until <= late_cut_end;
    end
  end

  // Class interval queues, head first
  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      span_pop[c] = (span_count[c] != '0) && !earlier(now_lin, span_close[c][0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_count <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        if (restart) begin
          span_count[c] <= '0;
        end else begin
          span_count[c] <= span_count[c] + SPAN_COUNT_W'(span_push[c]) - SPAN_COUNT_W'(span_pop[c]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (span_pop[c]) begin
        for (int unsigned k = 0; k < SPAN_DEPTH - 1; k++) begin
          span_open[c][k]  <= span_open[c][k+1];
          span_close[c][k] <= span_close[c][k+1];
        end
      end
      for (int unsigned k = 0; k < SPAN_DEPTH; k++) begin
        if (span_push[c] && (32'(span_count[c]) - 32'(span_pop[c]) == k)) begin
          span_open[c][k]  <= class_since[c];
          span_close[c][k] <= seg_start;
        end
      end
      if (walk_apply && seg_gates[c] && !class_open[c]) begin
        class_since[c] <= seg_start;
      end
    end
  end

  // Longest open interval per class. Spans pushed in the cycle being walked
  // are kept as a running maximum and latched when the walker wraps. The
  // first wrap after a restart or a swap cut is skipped, because the class
  // states the walker starts from are not the ones the list leaves at its
  // end, so a span across the first cycle start would be seen short.
  localparam rel_t LONGEST_CAP = rel_t'(LONGEST_CAP_NS);

  logic                   cycle_wrap;
  logic                   figure_reset;
  logic [            1:0] wraps_seen;
  logic [NUM_CLASSES-1:0] cycle_closed;
  rel_t [NUM_CLASSES-1:0] cycle_longest;
  rel_t [NUM_CLASSES-1:0] span_length;

  assign cycle_wrap = walk_advance && !walk_cut && !walk_gap
                      && ((32'(walk_idx) + 1 >= 32'(walk_len)) || (seg_end == cycle_end));
  assign figure_reset = restart || (walk_advance && walk_cut);

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      automatic ltime_t length = seg_start - class_since[c];
      span_length[c] = (length >= ltime_t'(LONGEST_CAP)) ? LONGEST_CAP : rel_t'(length);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wraps_seen    <= '0;
      cycle_closed  <= '0;
      cycle_longest <= '0;
      class_longest <= '0;
    end else if (figure_reset) begin
      wraps_seen    <= '0;
      cycle_closed  <= '0;
      cycle_longest <= '0;
    end else if (cycle_wrap) begin
      if (wraps_seen != 2'd2) wraps_seen <= wraps_seen + 1'b1;
      cycle_closed  <= '0;
      cycle_longest <= '0;
      if (wraps_seen != '0) begin
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          if (cycle_closed[c]) begin
            class_longest[c] <= cycle_longest[c];
          end else begin
            class_longest[c] <= class_open[c] ? LONGEST_CAP : '0;
          end
        end
      end
    end else begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        if (span_push[c]) begin
          cycle_closed[c] <= 1'b1;
          if (span_length[c] > cycle_longest[c]) cycle_longest[c] <= span_length[c];
        end
      end
    end
  end

  // Hidden while a swap is armed, so the old list's figure is never used
  // for a copy the new list may fit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      longest_known <= 1'b0;
    end else begin
      longest_known <= (wraps_seen == 2'd2) && !figure_reset && !swap_armed;
    end
  end

  // Scheduler view, one cycle behind now
  logic running;
  assign running = (walk_state != WALK_OFF) && (walk_state != WALK_RESTART);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_now  <= '1;
      class_win <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        class_win[c] <= '0;
        if (!running) begin
          open_now[c] <= !enable;
        end else if (span_count[c] != '0) begin
          open_now[c] <= !earlier(now_lin, span_open[c][0]) && earlier(now_lin, span_close[c][0]);
        end else begin
          open_now[c] <= class_open[c] && !earlier(now_lin, class_since[c]) &&
              earlier(now_lin, known_until);
        end
        if (running) begin
          if (span_count[c] != '0) begin
            class_win[c].first <= '{
                valid: 1'b1,
                open: rel_of(span_open[c][0], now_lin),
                close: rel_of(span_close[c][0], now_lin),
                endless: 1'b0
            };
          end else if (class_open[c]) begin
            class_win[c].first <= '{
                valid: 1'b1,
                open: rel_of(class_since[c], now_lin),
                close: rel_of(known_until, now_lin),
                endless: 1'b1
            };
          end
          if (span_count[c] >= SPAN_COUNT_W'(2)) begin
            class_win[c].second <= '{
                valid: 1'b1,
                open: rel_of(span_open[c][1], now_lin),
                close: rel_of(span_close[c][1], now_lin),
                endless: 1'b0
            };
          end else if ((span_count[c] == SPAN_COUNT_W'(1)) && class_open[c]) begin
            class_win[c].second <= '{
                valid: 1'b1,
                open: rel_of(class_since[c], now_lin),
                close: rel_of(known_until, now_lin),
                endless: 1'b1
            };
          end
        end
      end
    end
  end

endmodule
