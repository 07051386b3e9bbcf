// Transmit line encoder. A frame waits with its metadata until its window is
// open on local time, the gap is long enough and two of its words are
// buffered, and then goes out without a break. The deficit idle count lets a
// start move to lane 0 or 4 by up to three bytes, so the gap averages 12
// bytes. A lane-4 frame runs half a word late through a carry register.
module ptl_xgmac_tx_enc
  import ptl_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_meta_valid,
    input  logic     [WORD_BITS-1:0] in_meta_data,
    output logic                     in_meta_ready,
    input  logic                     in_valid,
    input  logic                     in_last,
    input  logic     [          2:0] in_term_lane,
    input  logic     [WORD_BITS-1:0] in_data,
    input  logic     [          7:0] in_ctrl,
    input  logic                     in_next_valid,
    output logic                     in_ready,
    input  ctime_t                   local_ctime,
    input  logic     [          1:0] link_fault,
    input  logic                     core_up,
    output logic     [WORD_BITS-1:0] xgmii_txd,
    output logic     [          7:0] xgmii_txc,
    output eg_meta_t                 frame_meta,
    output logic                     evt_started,
    output logic                     evt_tstamp,
    output logic                     evt_miss,
    output logic                     evt_underrun,
    output logic                     copy_end,
    output logic                     copy_sent,
    output logic                     copy_late,
    output logic                     copy_down
);

  localparam logic [WORD_BITS-1:0] IDLE_DATA = {8{8'h07}};
  localparam logic [WORD_BITS-1:0] PREAMBLE_DATA = 64'hD555_5555_5555_55FB;
  localparam logic [WORD_BITS-1:0] REMOTE_FAULT_DATA = 64'h0200_009C_0200_009C;
  localparam logic [7:0] REMOTE_FAULT_CTRL = 8'b0001_0001;
  // Underrun ends the frame with /E/ /T/ and idles
  localparam logic [WORD_BITS-1:0] ABORT_DATA = 64'h0707_0707_0707_FDFE;
  localparam logic [2:0] ABORT_TERM_LANE = 3'd1;
  localparam logic [4:0] IPG_NOMINAL = 5'd12;
  localparam logic [4:0] IPG_MIN = 5'd9;
  localparam logic [4:0] IPG_SATURATE = 5'd16;
  localparam logic [30:0] NS_SEC = 31'(NS_PER_SEC);
  localparam logic [31:0] NS_TWO_SEC = 32'(2 * 64'(NS_PER_SEC));
  // The start column reaches the pins two clocks (12.8 ns) after the time
  // copy that decides it. The copy can run up to 3.7 ns ahead of the core's
  // time as the start sees it, so the look-ahead to the opening takes that
  // off and rounds down to 9 ns, and the first start is never before the
  // opening by the core's time. The latest start keeps the whole 12 ns,
  // because a start that passes it by a copy running late still ends inside
  // the 12-byte gap that the projected time counts after the frame.
  localparam logic [30:0] OPEN_LEAD_NS = 31'd9;
  localparam logic [30:0] CLOSE_LEAD_NS = 31'd12;

  typedef enum logic [1:0] {
    ENC_IDLE,
    ENC_SEND,
    ENC_FLUSH,
    ENC_DRAIN
  } enc_state_e;

  enc_state_e        state;
  enc_state_e        state_next;
  logic              pending;
  eg_meta_t          meta;
  logic              lane4;
  logic       [31:0] carry_data;
  logic       [ 3:0] carry_ctrl;
  logic       [ 4:0] ipg_count;
  logic       [ 1:0] deficit;
  logic       [ 2:0] carry_term_lane;

  // Time since the opening at local time plus a lead, modulo two seconds
  function automatic logic [31:0] since_open(input logic [30:0] now, input logic [30:0] lead,
                                             input logic [30:0] open);
    logic [31:0] ahead;
    logic [30:0] linear;
    logic [31:0] since;
    ahead  = {1'b0, now} + {1'b0, lead};
    linear = (ahead >= NS_TWO_SEC) ? 31'(ahead - NS_TWO_SEC) : 31'(ahead);
    since  = {1'b0, linear} - {1'b0, open};
    return since[31] ? since + NS_TWO_SEC : since;
  endfunction

  // Window check at the time the start would reach the pins. The check of a
  // frame starts with the cycle that takes its metadata, so a frame queued
  // behind another can start in the first clock after the terminate, in lane
  // 4, as the deficit idle count allows.
  eg_meta_t                  in_meta_word;
  logic                      meta_take;
  logic     [          30:0] open_linear;
  logic     [          30:0] in_open_linear;
  logic     [          30:0] check_open;
  logic     [WIN_SPAN_W-1:0] check_span;
  logic     [          30:0] now_local;
  logic     [          31:0] open_since;
  logic     [          31:0] close_since;
  logic     [          15:0] span_ns;
  logic                      window_before;
  logic                      window_closed;
  logic                      window_valid;
  logic                      window_inside_q;
  logic                      window_closed_q;

  assign in_meta_word = eg_meta_t'(in_meta_data);
  assign meta_take = !pending && in_meta_valid;
  assign in_open_linear = in_meta_word.win_open[NS_W] ?
      31'(in_meta_word.win_open[NS_W-1:0]) + NS_SEC : 31'(in_meta_word.win_open[NS_W-1:0]);
  assign check_open = meta_take ? in_open_linear : open_linear;
  assign check_span = meta_take ? in_meta_word.win_span : meta.win_span;

  assign now_local = local_ctime[NS_W] ? 31'(local_ctime[NS_W-1:0]) + NS_SEC
                                       : 31'(local_ctime[NS_W-1:0]);
  assign open_since = since_open(now_local, OPEN_LEAD_NS, check_open);
  assign close_since = since_open(now_local, CLOSE_LEAD_NS, check_open);
  assign span_ns = 16'(check_span) << WIN_UNIT_SHIFT;
  assign window_before = open_since >= NS_PER_SEC;
  assign window_closed = (close_since < NS_PER_SEC) && (check_span != '1) &&
                         (close_since > 32'(span_ns));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid    <= 1'b0;
      window_inside_q <= 1'b0;
      window_closed_q <= 1'b0;
    end else begin
      window_valid    <= pending || meta_take;
      window_inside_q <= !window_before && !window_closed;
      window_closed_q <= window_closed;
    end
  end

  // Start decision
  logic       stray_take;
  logic       discard;
  logic       window_ok;
  logic       data_ok;
  logic [4:0] ipg_needed;
  logic       lane0_ok;
  logic       lane4_ok;
  logic       start;
  logic [4:0] ipg_used;
  logic [4:0] deficit_sum;

  assign stray_take = (state == ENC_IDLE) && !pending && !in_meta_valid && in_valid;
  assign discard    = (state == ENC_IDLE) && pending &&
                      ((link_fault != FAULT_NONE) || !core_up ||
                       (meta.gated && window_valid && window_closed_q));
  assign window_ok = !meta.gated || (window_valid && window_inside_q);
  assign data_ok = in_valid && (in_next_valid || in_last);
  assign ipg_needed = IPG_MIN + 5'(deficit);
  assign lane0_ok = ipg_count >= ipg_needed;
  assign lane4_ok = (ipg_count + 5'd4) >= ipg_needed;
  assign start      = (state == ENC_IDLE) && pending && !discard && window_ok && data_ok &&
                      (lane0_ok || lane4_ok);
  assign ipg_used = lane0_ok ? ipg_count : ipg_count + 5'd4;
  assign deficit_sum = 5'(deficit) + IPG_NOMINAL;

  // Sending
  logic                 underrun;
  logic [WORD_BITS-1:0] word_data;
  logic [          7:0] word_ctrl;
  logic                 word_last;
  logic [          2:0] word_term_lane;
  logic [WORD_BITS-1:0] txd_next;
  logic [          7:0] txc_next;
  logic [          4:0] ipg_next;

  assign underrun       = (state == ENC_SEND) && !in_valid;
  assign word_data      = underrun ? ABORT_DATA : in_data;
  assign word_ctrl      = underrun ? 8'b1111_1111 : in_ctrl;
  assign word_last      = underrun || in_last;
  assign word_term_lane = underrun ? ABORT_TERM_LANE : in_term_lane;

  assign in_meta_ready  = meta_take;
  assign in_ready       = stray_take || (state == ENC_SEND) || (state == ENC_DRAIN);

  always_comb begin
    state_next = state;
    txd_next   = IDLE_DATA;
    txc_next   = 8'hFF;
    if (link_fault == FAULT_LOCAL) begin
      txd_next = REMOTE_FAULT_DATA;
      txc_next = REMOTE_FAULT_CTRL;
    end
    ipg_next = (ipg_count >= IPG_SATURATE - 5'd8) ? IPG_SATURATE : ipg_count + 5'd8;

    case (state)
      ENC_IDLE: begin
        if (discard) begin
          state_next = ENC_DRAIN;
        end else if (start) begin
          state_next = ENC_SEND;
          ipg_next   = '0;
          if (lane0_ok) begin
            txd_next = PREAMBLE_DATA;
            txc_next = 8'h01;
          end else begin
            txd_next = {PREAMBLE_DATA[31:0], IDLE_DATA[31:0]};
            txc_next = 8'h1F;
          end
        end
      end

      ENC_SEND: begin
        ipg_next = '0;
        if (lane4) begin
          txd_next = {word_data[31:0], carry_data};
          txc_next = {word_ctrl[3:0], carry_ctrl};
        end else begin
          txd_next = word_data;
          txc_next = word_ctrl;
        end
        if (word_last) begin
          if (!lane4) begin
            ipg_next   = 5'd8 - 5'(word_term_lane);
            state_next = ENC_IDLE;
          end else if (word_term_lane <= 3'd3) begin
            ipg_next   = 5'd4 - 5'(word_term_lane);
            state_next = ENC_IDLE;
          end else begin
            state_next = ENC_FLUSH;
          end
          if (underrun) begin
            state_next = ENC_DRAIN;
          end
        end
      end

      ENC_FLUSH: begin
        txd_next   = {IDLE_DATA[31:0], carry_data};
        txc_next   = {4'hF, carry_ctrl};
        ipg_next   = 5'd12 - 5'(carry_term_lane);
        state_next = ENC_IDLE;
      end

      ENC_DRAIN: begin
        if (in_valid && in_last) begin
          state_next = ENC_IDLE;
        end
      end

      default: begin
        state_next = ENC_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= ENC_IDLE;
      pending         <= 1'b0;
      lane4           <= 1'b0;
      carry_data      <= IDLE_DATA[31:0];
      carry_ctrl      <= 4'hF;
      carry_term_lane <= '0;
      ipg_count       <= IPG_SATURATE;
      deficit         <= '0;
      xgmii_txd       <= IDLE_DATA;
      xgmii_txc       <= 8'hFF;
    end else begin
      state     <= state_next;
      ipg_count <= ipg_next;
      xgmii_txd <= txd_next;
      xgmii_txc <= txc_next;
      if (meta_take) begin
        pending <= 1'b1;
      end else if (start || discard) begin
        pending <= 1'b0;
      end
      if (start) begin
        lane4      <= !lane0_ok;
        carry_data <= PREAMBLE_DATA[63:32];
        carry_ctrl <= 4'h0;
        if (deficit_sum > ipg_used) begin
          deficit <= 2'(deficit_sum - ipg_used);
        end else begin
          deficit <= '0;
        end
      end else if (state == ENC_SEND) begin
        carry_data      <= word_data[63:32];
        carry_ctrl      <= word_ctrl[7:4];
        carry_term_lane <= word_term_lane;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (meta_take) begin
      meta        <= in_meta_word;
      open_linear <= in_open_linear;
    end
  end

  // Events
  assign frame_meta   = meta;
  assign evt_started  = start && meta.gated;
  assign evt_tstamp   = start && meta.ts_req;
  assign evt_miss     = discard && meta.gated;
  assign evt_underrun = underrun;

  // Copy outcomes. Every frame ends when its last word is taken, whether it
  // was sent, drained after a discard or an underrun, or came without
  // metadata.
  assign copy_end     = in_valid && in_ready && in_last;
  assign copy_sent    = copy_end && (state == ENC_SEND);
  // A fault or the core going down takes the port down, so those discards
  // count as port-down drops even where the window has also passed
  assign copy_late    = discard && (link_fault == FAULT_NONE) && core_up;
  assign copy_down    = discard && ((link_fault != FAULT_NONE) || !core_up);

endmodule
