// Host stream out: egress crossing to an AXI4-Stream master. The metadata
// word is absorbed into the tuser of the first beat, with the compact receive
// timestamp widened against the host time copy. A poisoned frame is delivered
// whole and flagged on its tlast beat, and a timestamp request is answered
// with the time of the edge that transferred the first beat.
module ptl_host_out
  import ptl_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             xing_port_eg_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // No express flag on the host port, and only the seconds of the time copy
    input  xword_t                           xing_port_eg_word,
    output logic                             port_xing_eg_ready,
    output logic      [       WORD_BITS-1:0] m_axis_tdata,
    output logic      [                 7:0] m_axis_tkeep,
    output logic                             m_axis_tlast,
    output logic      [HOST_TUSER_OUT_W-1:0] m_axis_tuser,
    output logic                             m_axis_tvalid,
    input  logic                             m_axis_tready,
    input  tod_t                             port_time,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ctime_t                           port_ctime,
    input  logic                             core_up,
    input  logic                             in_frame_cut,
    output logic                             port_xing_evt_valid,
    output port_evt_t                        port_xing_evt,
    input  logic                             xing_port_evt_ready
);

  localparam int unsigned ERR_BIT = HOST_TUSER_OUT_W - 3;
  localparam int unsigned COUNT_W = 16;
  // Copies handed before the last core reset count with the code's top bit
  // set, so that the core does not take them from the copies it now holds
  localparam logic [7:0] COUNT_BEFORE_RESET = 8'h80;
  localparam logic [4:0][7:0] COPY_STAT_CODE = {
    COUNT_BEFORE_RESET | 8'(STATS_TX_FRAMES),
    8'(STATS_DROP_BASE + DROP_TRUNCATED),
    COUNT_BEFORE_RESET | 8'(STATS_DROP_BASE + DROP_PORT_DOWN),
    8'(STATS_TX_BYTES),
    8'(STATS_TX_FRAMES)
  };

  logic                        out_advance;
  logic                        meta_take;
  logic                        beat_take;
  logic                        first_pending;
  logic                        in_frame;
  logic                        cut_pending;
  logic                        close_due;
  logic                        close_frame;
  /* verilator lint_off UNUSEDSIGNAL */
  // Reserved bits of the metadata word
  host_eg_meta_t               meta;
  /* verilator lint_on UNUSEDSIGNAL */
  host_tuser_out_t             first_tuser;
  logic            [      1:0] sec_delta;
  logic            [SEC_W-1:0] sec_full;

  assign out_advance = !m_axis_tvalid || m_axis_tready;
  assign meta = host_eg_meta_t'(xing_port_eg_word.data);
  // A copy cut by the core going down stays owed its flagged close until
  // the beat already on m_axis is taken, which the host may hold off past
  // the end of the init sweep. No word of a later copy is taken before it.
  assign close_due = in_frame && (!core_up || cut_pending);
  assign close_frame = close_due && out_advance;
  assign meta_take = core_up && !close_due && xing_port_eg_valid && xing_port_eg_word.sof;
  assign beat_take = core_up && !close_due && xing_port_eg_valid && !xing_port_eg_word.sof &&
                     out_advance;
  assign port_xing_eg_ready = meta_take || beat_take;

  // Seconds of the stamp: now plus the signed difference of the low two bits
  assign sec_delta = meta.ts[NS_W+:2] - port_time.sec[1:0];
  assign sec_full = port_time.sec + {{(SEC_W - 2) {sec_delta[1]}}, sec_delta};

  logic         first_ts_req;
  logic   [7:0] first_ts_tag;
  logic         out_ts_req;
  logic   [7:0] out_ts_tag;
  class_t       out_tclass;

  always_ff @(posedge clk) begin
    if (meta_take) begin
      first_ts_tag        <= meta.ts_tag;
      first_tuser         <= '0;
      first_tuser.in_port <= meta.in_port;
      first_tuser.tclass  <= meta.tclass;
      first_tuser.ts.sec  <= sec_full;
      first_tuser.ts.ns   <= meta.ts[NS_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_pending <= 1'b0;
      first_ts_req  <= 1'b0;
      in_frame      <= 1'b0;
      cut_pending   <= 1'b0;
      m_axis_tvalid <= 1'b0;
    end else begin
      if (meta_take) begin
        first_pending <= 1'b1;
        first_ts_req  <= meta.ts_req;
      end else if (beat_take || !core_up) begin
        first_pending <= 1'b0;
      end
      if (beat_take) begin
        in_frame <= !xing_port_eg_word.eof;
      end else if (close_frame) begin
        in_frame <= 1'b0;
      end
      if (close_frame) begin
        cut_pending <= 1'b0;
      end else if (close_due) begin
        cut_pending <= 1'b1;
      end
      if (out_advance) begin
        m_axis_tvalid <= beat_take || close_frame;
      end
    end
  end

  // Output beat
  logic [HOST_TUSER_OUT_W-1:0] beat_tuser;
  logic [                 7:0] beat_keep;

  always_comb begin
    beat_tuser = first_pending ? first_tuser : '0;
    if (xing_port_eg_word.eof && xing_port_eg_word.err != WERR_NONE) begin
      beat_tuser[ERR_BIT] = 1'b1;
    end
    beat_keep = 8'hFF;
    if (xing_port_eg_word.eof && xing_port_eg_word.bytes != 3'd0) begin
      beat_keep = 8'((32'd1 << xing_port_eg_word.bytes) - 32'd1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ts_req <= 1'b0;
    end else if (beat_take) begin
      out_ts_req <= first_pending && first_ts_req;
    end else if (close_frame) begin
      out_ts_req <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) begin
      out_ts_tag <= first_ts_tag;
      out_tclass <= first_tuser.tclass;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) begin
      m_axis_tdata <= xing_port_eg_word.data;
      m_axis_tkeep <= beat_keep;
      m_axis_tlast <= xing_port_eg_word.eof;
      m_axis_tuser <= beat_tuser;
    end else if (close_frame) begin
      // Cut copy ends with a flagged one-byte beat
      m_axis_tdata          <= '0;
      m_axis_tkeep          <= 8'h01;
      m_axis_tlast          <= 1'b1;
      m_axis_tuser          <= '0;
      m_axis_tuser[ERR_BIT] <= 1'b1;
    end
  end

  // Copy length, handed to the tlast beat
  logic [COUNT_W-1:0] copy_bytes_run;
  logic [COUNT_W-1:0] copy_bytes_total;
  logic [COUNT_W-1:0] out_copy_bytes;

  assign copy_bytes_total = copy_bytes_run + ((xing_port_eg_word.eof &&
                                               (xing_port_eg_word.bytes != 3'd0))
                                              ? COUNT_W'(xing_port_eg_word.bytes)
                                              : COUNT_W'(8));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_bytes_run <= '0;
    end else if (beat_take) begin
      copy_bytes_run <= xing_port_eg_word.eof ? '0 : copy_bytes_total;
    end else if (close_frame) begin
      copy_bytes_run <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) out_copy_bytes <= copy_bytes_total;
  end

  // Copy counts at the tlast transfer, none for a flagged frame. A copy cut
  // by the core going down counts once, when the flagged beat that closes it
  // is loaded, or at once if none of its beats was taken yet. A beat that was
  // on m_axis while the core was down belongs to a copy handed before the
  // reset, however long the host holds it.
  logic                         copy_counted;
  logic                         copy_cut;
  logic                         beat_before_reset;
  logic                         copy_old;
  logic      [4:0][COUNT_W-1:0] copy_add;
  logic                         stat_valid;
  port_evt_t                    stat_evt;
  logic                         stat_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_before_reset <= 1'b0;
    end else if (!core_up) begin
      beat_before_reset <= 1'b1;
    end else if (out_advance) begin
      beat_before_reset <= 1'b0;
    end
  end

  assign copy_counted = m_axis_tvalid && m_axis_tready && m_axis_tlast && !m_axis_tuser[ERR_BIT];
  assign copy_old     = beat_before_reset || !core_up;
  assign copy_add[0]  = COUNT_W'(copy_counted && !copy_old);
  assign copy_add[1]  = copy_counted ? out_copy_bytes : '0;
  assign copy_cut     = close_frame || (!core_up && first_pending && !in_frame);
  assign copy_add[2]  = COUNT_W'(copy_cut);
  assign copy_add[3]  = COUNT_W'(in_frame_cut);
  assign copy_add[4]  = COUNT_W'(copy_counted && copy_old);

  ptl_link_stats #(
      .NUM_LANES(5),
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

  // Transmit timestamp events, two deep. The time copy is read one clock
  // after the transfer, when it holds the time of the transfer edge.
  logic         stamp;
  class_t       stamp_class;
  logic   [7:0] stamp_tag;
  port_evt_t    stamp_evt;
  logic         spare_valid;
  port_evt_t    spare_evt;
  logic         evt_advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp <= 1'b0;
    end else begin
      stamp <= m_axis_tvalid && m_axis_tready && out_ts_req;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axis_tvalid && m_axis_tready) begin
      stamp_class <= out_tclass;
      stamp_tag   <= out_ts_tag;
    end
  end

  assign evt_advance = !port_xing_evt_valid || xing_port_evt_ready;
  // Counts go out only when no stamp waits
  assign stat_take   = core_up && evt_advance && !spare_valid && !stamp && stat_valid;

  always_comb begin
    stamp_evt        = '0;
    stamp_evt.kind   = EVT_TX_TSTAMP;
    stamp_evt.tclass = stamp_class;
    stamp_evt.code   = stamp_tag;
    stamp_evt.value  = port_ctime;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_xing_evt_valid <= 1'b0;
      spare_valid         <= 1'b0;
    end else if (!core_up) begin
      port_xing_evt_valid <= 1'b0;
      spare_valid         <= 1'b0;
    end else if (evt_advance) begin
      port_xing_evt_valid <= spare_valid || stamp || stat_valid;
      spare_valid         <= spare_valid && stamp;
    end else if (stamp) begin
      spare_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (evt_advance) begin
      if (spare_valid) begin
        port_xing_evt <= spare_evt;
      end else if (stamp) begin
        port_xing_evt <= stamp_evt;
      end else begin
        port_xing_evt <= stat_evt;
      end
      if (spare_valid && stamp) begin
        spare_evt <= stamp_evt;
      end
    end else if (stamp && !spare_valid) begin
      spare_evt <= stamp_evt;
    end
  end

endmodule
