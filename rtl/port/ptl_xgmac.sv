// 10G Ethernet uplink MAC on 64-bit XGMII, both directions in the xgmii_clk
// domain. Receive checks framing and FCS, strips the FCS and any R-tag, and
// pushes each frame behind a metadata word into the ingress crossing.
// Transmit pads, inserts the R-tag, appends the FCS and starts frames in lane
// 0 or 4 under their start windows. Windows, start and miss reports run on
// local time, and timestamps on PTP time.
module ptl_xgmac
  import ptl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // XGMII
    input  logic [WORD_BITS-1:0] xgmii_rxd,
    input  logic [          7:0] xgmii_rxc,
    output logic [WORD_BITS-1:0] xgmii_txd,
    output logic [          7:0] xgmii_txc,

    // Ingress crossing
    output logic   port_xing_in_valid,
    output xword_t port_xing_in_word,
    input  logic   xing_port_in_ready,

    // Egress crossing
    input  logic   xing_port_eg_valid,
    input  xword_t xing_port_eg_word,
    output logic   port_xing_eg_ready,

    // Port events to the core
    output logic      port_xing_evt_valid,
    output port_evt_t port_xing_evt,
    input  logic      xing_port_evt_ready,

    // Core events to the port
    input  logic      xing_port_evt_valid,
    input  port_evt_t xing_port_evt,
    output logic      port_xing_evt_ready,

    // Time, status and configuration
    input tod_t        xing_port_time,
    input ctime_t      xing_port_ctime,
    input ctime_t      xing_port_local_ctime,
    input logic        xing_port_core_up,
    input port_cfg_t   xing_port_cfg,
    input global_cfg_t global_cfg
);

  // Start decision to the PHY's edge for the first byte after the SFD
  localparam int unsigned TSTAMP_DELAY = 3;
  localparam logic [7:0] STAT_CRC = 8'(STATS_CRC_ERRORS);
  // The pad stage holds off the crossing while it makes up words, so far
  // fewer than eight copies can sit between the crossing and the encoder
  localparam int unsigned COPY_LEN_DEPTH = 8;
  localparam int unsigned COPY_LEN_COUNT_W = $clog2(COPY_LEN_DEPTH + 1);
  localparam int unsigned COUNT_W = 16;
  // Copies handed before the last core reset count with the code's top bit
  // set, so that the core does not take them from the copies it now holds
  localparam logic [7:0] COUNT_BEFORE_RESET = 8'h80;
  localparam logic [7:0][7:0] COPY_STAT_CODE = {
    COUNT_BEFORE_RESET | 8'(STATS_DROP_BASE + DROP_PORT_DOWN),
    COUNT_BEFORE_RESET | 8'(STATS_DROP_BASE + DROP_LATE),
    COUNT_BEFORE_RESET | 8'(STATS_TX_FRAMES),
    8'(STATS_DROP_BASE + DROP_TRUNCATED),
    8'(STATS_DROP_BASE + DROP_PORT_DOWN),
    8'(STATS_DROP_BASE + DROP_LATE),
    8'(STATS_TX_BYTES),
    8'(STATS_TX_FRAMES)
  };
  localparam logic [7:0] STAT_FIFO_DROP = 8'(STATS_DROP_BASE + DROP_FIFO_OVERFLOW);

  // Receive path
  logic          rx_valid;
  xword_t        rx_word;
  logic          rx_rtag_found;
  logic          rx_rtag_vlan;
  logic   [15:0] rx_rtag_seq;
  logic          tag_valid;
  xword_t        tag_word;
  logic          rx_overflow;
  logic          rx_discard;
  logic          rx_cut;

  ptl_xgmac_rx u_rx (
      .clk               (clk),
      .rst_n             (rst_n),
      .xgmii_rxd         (xgmii_rxd),
      .xgmii_rxc         (xgmii_rxc),
      .port_ctime        (xing_port_ctime),
      .cfg_max_frame     (global_cfg.max_frame),
      .cfg_rtag_ethertype(global_cfg.rtag_ethertype),
      .rx_word_valid     (rx_valid),
      .rx_word           (rx_word),
      .rx_word_rtag_found(rx_rtag_found),
      .rx_word_rtag_vlan (rx_rtag_vlan),
      .rx_word_rtag_seq  (rx_rtag_seq)
  );

  ptl_xgmac_rx_tag u_rx_tag (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (rx_valid),
      .in_word      (rx_word),
      .in_rtag_found(rx_rtag_found),
      .in_rtag_vlan (rx_rtag_vlan),
      .in_rtag_seq  (rx_rtag_seq),
      .out_valid    (tag_valid),
      .out_word     (tag_word)
  );

  ptl_xgmac_rx_push u_rx_push (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (tag_valid),
      .in_word   (tag_word),
      .core_up   (xing_port_core_up),
      .fifo_valid(port_xing_in_valid),
      .fifo_word (port_xing_in_word),
      .fifo_ready(xing_port_in_ready),
      .overflow  (rx_overflow),
      .discard   (rx_discard),
      .cut       (rx_cut)
  );

  // Link fault
  logic [1:0] link_fault;

  ptl_xgmac_fault u_fault (
      .clk       (clk),
      .rst_n     (rst_n),
      .xgmii_rxd (xgmii_rxd),
      .xgmii_rxc (xgmii_rxc),
      .link_fault(link_fault)
  );

  // Transmit path
  logic                     frame_in_valid;
  xword_t                   frame_in_word;
  logic                     frame_in_ready;
  logic                     frame_valid;
  xword_t                   frame_word;
  logic                     frame_ready;
  logic                     fcs_meta_valid;
  logic     [WORD_BITS-1:0] fcs_meta_data;
  logic                     fcs_meta_ready;
  logic                     fcs_valid;
  logic                     fcs_last;
  logic     [          2:0] fcs_term_lane;
  logic     [WORD_BITS-1:0] fcs_data;
  logic     [          7:0] fcs_ctrl;
  logic                     fcs_next_valid;
  logic                     fcs_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Events carry only the class and timestamp tag
  eg_meta_t                 tx_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     tx_started;
  logic                     tx_tstamp;
  logic                     tx_miss;
  logic                     tx_underrun;
  logic                     copy_end;
  logic                     copy_sent;
  logic                     copy_late;
  logic                     copy_down;

  // A copy cut by the core going down never gets its end word from the
  // emptied crossing, so we close it here with an empty poisoned end word.
  // Without it the encoder would drain the next copy as the rest of this one.
  logic   eg_open;
  logic   eg_cut;
  xword_t cut_word;

  assign eg_cut = eg_open && !xing_port_core_up;

  always_comb begin
    cut_word       = '0;
    cut_word.eof   = 1'b1;
    cut_word.bytes = 3'd1;
    cut_word.err   = WERR_TRUNCATED;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eg_open <= 1'b0;
    end else if (frame_in_valid && frame_in_ready) begin
      eg_open <= !frame_in_word.eof;
    end
  end

  assign frame_in_valid     = eg_cut || xing_port_eg_valid;
  assign frame_in_word      = eg_cut ? cut_word : xing_port_eg_word;
  assign port_xing_eg_ready = frame_in_ready && !eg_cut;

  ptl_xgmac_tx_frame u_tx_frame (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_rtag_ethertype(global_cfg.rtag_ethertype),
      .in_valid          (frame_in_valid),
      .in_word           (frame_in_word),
      .in_ready          (frame_in_ready),
      .out_valid         (frame_valid),
      .out_word          (frame_word),
      .out_ready         (frame_ready)
  );

  ptl_xgmac_tx_fcs u_tx_fcs (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (frame_valid),
      .in_word       (frame_word),
      .in_ready      (frame_ready),
      .meta_valid    (fcs_meta_valid),
      .meta_data     (fcs_meta_data),
      .meta_ready    (fcs_meta_ready),
      .out_valid     (fcs_valid),
      .out_last      (fcs_last),
      .out_term_lane (fcs_term_lane),
      .out_data      (fcs_data),
      .out_ctrl      (fcs_ctrl),
      .out_next_valid(fcs_next_valid),
      .out_ready     (fcs_ready)
  );

  ptl_xgmac_tx_enc u_tx_enc (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_meta_valid(fcs_meta_valid),
      .in_meta_data (fcs_meta_data),
      .in_meta_ready(fcs_meta_ready),
      .in_valid     (fcs_valid),
      .in_last      (fcs_last),
      .in_term_lane (fcs_term_lane),
      .in_data      (fcs_data),
      .in_ctrl      (fcs_ctrl),
      .in_next_valid(fcs_next_valid),
      .in_ready     (fcs_ready),
      .local_ctime  (xing_port_local_ctime),
      .link_fault   (link_fault),
      .core_up      (xing_port_core_up),
      .xgmii_txd    (xgmii_txd),
      .xgmii_txc    (xgmii_txc),
      .frame_meta   (tx_meta),
      .evt_started  (tx_started),
      .evt_tstamp   (tx_tstamp),
      .evt_miss     (tx_miss),
      .evt_underrun (tx_underrun),
      .copy_end     (copy_end),
      .copy_sent    (copy_sent),
      .copy_late    (copy_late),
      .copy_down    (copy_down)
  );

  // Stored length and poison of each copy, taken as it leaves the crossing,
  // since padding and the R-tag change the length on the way to the encoder
  typedef struct packed {
    logic        cut;
    logic        poisoned;
    logic [15:0] bytes;
  } copy_len_t;

  logic      [                15:0] copy_bytes_run;
  logic      [                15:0] copy_bytes_word;
  logic                             copy_take;
  copy_len_t                        copy_len_in;
  copy_len_t                        copy_len_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             copy_len_full;
  logic                             copy_len_empty;
  logic      [COPY_LEN_COUNT_W-1:0] copy_len_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign copy_take = frame_in_valid && frame_in_ready && !frame_in_word.sof;
  assign copy_bytes_word = (frame_in_word.eof && (frame_in_word.bytes != 3'd0))
                           ? 16'(frame_in_word.bytes) : 16'd8;
  assign copy_len_in.bytes = copy_bytes_run + copy_bytes_word;
  assign copy_len_in.poisoned = frame_in_word.err != WERR_NONE;
  assign copy_len_in.cut = eg_cut;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_bytes_run <= '0;
    end else if (copy_take) begin
      copy_bytes_run <= frame_in_word.eof ? '0 : copy_len_in.bytes;
    end
  end

  ptl_fifo #(
      .WIDTH($bits(copy_len_t)),
      .DEPTH(COPY_LEN_DEPTH)
  ) u_copy_len (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (copy_take && frame_in_word.eof),
      .push_data(copy_len_in),
      .full     (copy_len_full),
      .pop      (copy_end),
      .pop_data (copy_len_head),
      .empty    (copy_len_empty),
      .count    (copy_len_count)
  );

  // A discarded copy is counted when its end word leaves the encoder, where
  // its poison is known, because the core counts a poisoned copy itself. A
  // cut copy that the encoder did not discard first counts as port-down.
  logic discarded_late;
  logic discarded_down;
  logic copy_poisoned;
  logic copy_old;
  logic end_sent;
  logic end_late;
  logic end_down;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discarded_late <= 1'b0;
      discarded_down <= 1'b0;
    end else if (copy_end) begin
      discarded_late <= 1'b0;
      discarded_down <= 1'b0;
    end else begin
      if (copy_late) discarded_late <= 1'b1;
      if (copy_down) discarded_down <= 1'b1;
    end
  end

  assign copy_poisoned = copy_len_head.poisoned && !copy_len_head.cut;
  assign end_sent = copy_sent && !copy_len_head.poisoned;
  assign end_late = copy_end && discarded_late && !copy_poisoned;
  assign end_down = copy_end && !copy_poisoned &&
                    (discarded_down || (copy_len_head.cut && !discarded_late));

  // Every copy that ends while the core is down was handed before its reset,
  // and the encoder ends them all well within the init sweep
  assign copy_old = !xing_port_core_up;

  // Copy counts, one lane each for frames, bytes, late and port-down drops,
  // received frames cut by the core going down, and the copies handed
  // before a core reset
  logic      [7:0][COUNT_W-1:0] copy_add;
  logic                         stat_valid;
  port_evt_t                    stat_evt;
  logic                         stat_take;

  assign copy_add[0] = COUNT_W'(end_sent && !copy_old);
  assign copy_add[1] = end_sent ? copy_len_head.bytes : '0;
  assign copy_add[2] = COUNT_W'(end_late && !copy_old);
  assign copy_add[3] = COUNT_W'(end_down && !copy_old);
  assign copy_add[4] = COUNT_W'(rx_cut);
  assign copy_add[5] = COUNT_W'(end_sent && copy_old);
  assign copy_add[6] = COUNT_W'(end_late && copy_old);
  assign copy_add[7] = COUNT_W'(end_down && copy_old);

  ptl_link_stats #(
      .NUM_LANES(8),
      .COUNT_W  (COUNT_W),
      .LANE_CODE(COPY_STAT_CODE)
  ) u_copy_stats (
      .clk       (clk),
      .rst_n     (rst_n),
      .lane_add  (copy_add),
      .stat_valid(stat_valid),
      .stat_evt  (stat_evt),
      .stat_take (stat_take)
  );

  // Event sources
  logic            state_reported;
  logic      [1:0] fault_reported;
  logic            state_pending;
  logic            overflow_pending;
  logic            underrun_pending;
  logic            miss_pending;
  logic            started_pending;
  logic            tstamp_pending;
  logic            crc_seen;
  logic      [7:0] crc_count;
  logic            crc_pending;
  logic      [7:0] discard_count;
  logic            discard_pending;
  port_evt_t       crc_evt;
  port_evt_t       discard_evt;
  port_evt_t       miss_evt;
  port_evt_t       started_evt;
  port_evt_t       tstamp_evt;
  port_evt_t       state_evt;
  port_evt_t       overflow_evt;
  port_evt_t       underrun_evt;
  port_evt_t       frame_evt;
  logic [TSTAMP_DELAY-1:0] tstamp_due;

  assign state_pending = !state_reported || (fault_reported != link_fault);

  // Bad FCS frames, counted until the core takes them
  assign crc_seen    = rx_valid && rx_word.eof && (rx_word.err == WERR_CRC);
  assign crc_pending = (crc_count != '0);

  // Frames dropped whole at a full crossing never reach admission, so we
  // count them here. A cut frame is counted by admission from its end word.
  assign discard_pending = (discard_count != '0);

  always_comb begin
    state_evt          = '0;
    state_evt.kind     = EVT_LINK_STATE;
    state_evt.code     = 8'(link_fault);
    state_evt.value[0] = (link_fault == FAULT_NONE);
    overflow_evt       = '0;
    overflow_evt.kind  = EVT_ERROR;
    overflow_evt.code  = 8'(ERR_FIFO_OVERFLOW);
    underrun_evt       = overflow_evt;
    underrun_evt.value = 32'd1;
    crc_evt            = '0;
    crc_evt.kind       = EVT_STAT;
    crc_evt.code       = STAT_CRC;
    crc_evt.value      = 32'(crc_count);
    discard_evt        = crc_evt;
    discard_evt.code   = STAT_FIFO_DROP;
    discard_evt.value  = 32'(discard_count);
    frame_evt          = '0;
    frame_evt.tclass   = tx_meta.tclass;
    frame_evt.value    = xing_port_ctime;
  end

  // Start and miss reports feed the projections, so they carry local time
  always_ff @(posedge clk) begin
    if (tx_miss) begin
      miss_evt       <= frame_evt;
      miss_evt.kind  <= EVT_MISS;
      miss_evt.value <= xing_port_local_ctime;
    end
    if (tx_started) begin
      started_evt       <= frame_evt;
      started_evt.kind  <= EVT_STARTED;
      started_evt.value <= xing_port_local_ctime;
    end
    if (tx_tstamp) begin
      tstamp_evt      <= frame_evt;
      tstamp_evt.kind <= EVT_TX_TSTAMP;
      tstamp_evt.code <= tx_meta.seq_or_tag[7:0];
    end
    if (tstamp_due[TSTAMP_DELAY-1]) begin
      tstamp_evt.value <= xing_port_ctime;
    end
  end

  // The stamp is the time of the edge at which the PHY takes the column with
  // the first byte after the SFD. The start column leaves one clock after the
  // start decision and that column one clock later, in either start lane.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tstamp_due <= '0;
    end else begin
      tstamp_due <= {tstamp_due[TSTAMP_DELAY-2:0], tx_tstamp};
    end
  end

  // Event arbitration, fixed priority
  logic      evt_load;
  port_evt_t evt_next;
  logic      take_state;
  logic      take_overflow;
  logic      take_underrun;
  logic      take_miss;
  logic      take_started;
  logic      take_tstamp;
  logic      take_crc;
  logic      take_stat;
  logic      take_discard;

  assign evt_load = xing_port_core_up && (!port_xing_evt_valid || xing_port_evt_ready);

  always_comb begin
    take_state    = 1'b0;
    take_overflow = 1'b0;
    take_underrun = 1'b0;
    take_miss     = 1'b0;
    take_started  = 1'b0;
    take_tstamp   = 1'b0;
    take_crc      = 1'b0;
    take_stat     = 1'b0;
    take_discard  = 1'b0;
    evt_next      = state_evt;
    if (state_pending) begin
      take_state = 1'b1;
    end else if (overflow_pending) begin
      take_overflow = 1'b1;
      evt_next      = overflow_evt;
    end else if (underrun_pending) begin
      take_underrun = 1'b1;
      evt_next      = underrun_evt;
    end else if (miss_pending) begin
      take_miss = 1'b1;
      evt_next  = miss_evt;
    end else if (started_pending) begin
      take_started = 1'b1;
      evt_next     = started_evt;
    end else if (tstamp_pending) begin
      take_tstamp = 1'b1;
      evt_next    = tstamp_evt;
    end else if (crc_pending) begin
      take_crc = 1'b1;
      evt_next = crc_evt;
    end else if (stat_valid) begin
      take_stat = 1'b1;
      evt_next  = stat_evt;
    end else if (discard_pending) begin
      take_discard = 1'b1;
      evt_next     = discard_evt;
    end
  end

  assign stat_take = evt_load && take_stat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_reported      <= 1'b0;
      fault_reported      <= FAULT_NONE;
      overflow_pending    <= 1'b0;
      underrun_pending    <= 1'b0;
      miss_pending        <= 1'b0;
      started_pending     <= 1'b0;
      tstamp_pending      <= 1'b0;
      crc_count           <= '0;
      discard_count       <= '0;
      port_xing_evt_valid <= 1'b0;
    end else if (!xing_port_core_up) begin
      state_reported      <= 1'b0;
      overflow_pending    <= 1'b0;
      underrun_pending    <= 1'b0;
      miss_pending        <= 1'b0;
      started_pending     <= 1'b0;
      tstamp_pending      <= 1'b0;
      crc_count           <= '0;
      discard_count       <= '0;
      port_xing_evt_valid <= 1'b0;
    end else begin
      if (evt_load) begin
        port_xing_evt_valid <= state_pending || overflow_pending || underrun_pending ||
                               miss_pending || started_pending || tstamp_pending || crc_pending ||
                               stat_valid || discard_pending;
        if (take_state) begin
          state_reported <= 1'b1;
          fault_reported <= link_fault;
        end
      end
      overflow_pending <= rx_overflow || (overflow_pending && !(evt_load && take_overflow));
      underrun_pending <= tx_underrun || (underrun_pending && !(evt_load && take_underrun));
      miss_pending     <= tx_miss || (miss_pending && !(evt_load && take_miss));
      started_pending  <= tx_started || (started_pending && !(evt_load && take_started));
      tstamp_pending   <= tstamp_due[TSTAMP_DELAY-1] ||
                          (tstamp_pending && !(evt_load && take_tstamp));
      if (evt_load && take_crc) begin
        crc_count <= 8'(crc_seen);
      end else if (crc_seen && (crc_count != '1)) begin
        crc_count <= crc_count + 1'b1;
      end
      if (evt_load && take_discard) begin
        discard_count <= 8'(rx_discard);
      end else if (rx_discard && (discard_count != '1)) begin
        discard_count <= discard_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (evt_load) begin
      port_xing_evt <= evt_next;
    end
  end

  // Core events and port configuration carry nothing for an uplink
  assign port_xing_evt_ready = 1'b1;

  /* verilator lint_off UNUSED */
  // Inputs kept for a uniform port interface
  logic unused_inputs;
  assign unused_inputs = ^{xing_port_evt_valid, xing_port_evt, xing_port_cfg, xing_port_time,
                           global_cfg.sync_period_ns, global_cfg.replay_timeout_ns,
                           global_cfg.replay_limit};
  /* verilator lint_on UNUSED */

endmodule
