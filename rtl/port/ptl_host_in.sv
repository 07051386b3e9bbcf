// Host stream in: AXI4-Stream slave to the ingress crossing. Beats pass a
// stash register on their way to the output slot. The first beat of a frame
// waits in the stash while the metadata word, built from its tuser and
// stamped with the time of the edge that took it, goes out first, so tready
// is low for the one clock after every first beat.
module ptl_host_in
  import ptl_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         keep_rst_n,
    input  logic   [      WORD_BITS-1:0] s_axis_tdata,
    input  logic   [                7:0] s_axis_tkeep,
    input  logic                         s_axis_tlast,
    input  logic   [HOST_TUSER_IN_W-1:0] s_axis_tuser,
    input  logic                         s_axis_tvalid,
    output logic                         s_axis_tready,
    output logic                         port_xing_in_valid,
    output xword_t                       port_xing_in_word,
    input  logic                         xing_port_in_ready,
    input  ctime_t                       port_ctime,
    input  logic                         core_up,
    output logic                         frame_cut,
    output logic                         frames_taken
);

  localparam int unsigned COUNT_W = LEN_W + 1;
  localparam logic [COUNT_W-1:0] MAX_BYTES = COUNT_W'(MAX_FRAME_BYTES);

  typedef enum logic [1:0] {
    IN_START,
    IN_DATA,
    IN_DISCARD
  } in_state_e;

  in_state_e                    state;
  logic                         accept_enable;
  logic                         slot_free;
  logic                         meta_pending;
  logic                         meta_push;
  logic                         stash_valid;
  xword_t                       stash_word;
  logic                         stash_move;
  logic                         stash_room;
  logic                         beat_take;
  logic                         first_take;
  logic                         stamp_due;
  ctime_t                       first_ts;
  host_tuser_in_t               first_tuser;
  logic           [COUNT_W-1:0] byte_count;
  logic           [COUNT_W-1:0] byte_count_start;
  logic           [COUNT_W-1:0] byte_count_next;
  logic           [        3:0] beat_bytes;
  logic                         keep_contiguous;
  word_err_e                    beat_err;
  in_meta_t                     meta;
  xword_t                       meta_word;
  xword_t                       beat_word;

  // No transfer before the core is up, including the first clock after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_enable <= 1'b0;
    end else begin
      accept_enable <= core_up;
    end
  end

  assign slot_free = !port_xing_in_valid || xing_port_in_ready;
  assign meta_push = meta_pending && slot_free;
  assign stash_move = stash_valid && !meta_pending && slot_free;
  assign stash_room = !stash_valid || stash_move;
  assign s_axis_tready = accept_enable && core_up &&
                         ((state == IN_DISCARD) || (stash_room && !meta_pending));
  assign beat_take = s_axis_tvalid && s_axis_tready;
  assign first_take = beat_take && (state == IN_START);

  // Beat checks
  always_comb begin
    keep_contiguous = 1'b0;
    beat_bytes      = '0;
    for (int unsigned count = 1; count <= 8; count++) begin
      if (s_axis_tkeep == 8'((32'd1 << count) - 32'd1)) begin
        keep_contiguous = 1'b1;
        beat_bytes      = 4'(count);
      end
    end
  end

  assign byte_count_start = (state == IN_START) ? '0 : byte_count;
  assign byte_count_next  = byte_count_start + COUNT_W'(beat_bytes);

  always_comb begin
    if (!keep_contiguous || (!s_axis_tlast && beat_bytes != 4'd8)) begin
      beat_err = WERR_FRAMING;
    end else if (byte_count_next > MAX_BYTES) begin
      beat_err = WERR_LENGTH;
    end else begin
      beat_err = WERR_NONE;
    end
  end

  // Receive stamp. The time copy holds the time of the edge that took the
  // first beat during the clock after it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_due <= 1'b0;
    end else begin
      stamp_due <= first_take;
    end
  end

  always_ff @(posedge clk) begin
    if (stamp_due) begin
      first_ts <= port_ctime;
    end
    if (first_take) begin
      first_tuser <= host_tuser_in_t'(s_axis_tuser);
    end
  end

  // Words
  always_comb begin
    meta             = '0;
    meta.dest_mask   = first_tuser.dest_mask;
    meta.directed    = first_tuser.directed;
    meta.class_valid = first_tuser.class_valid;
    meta.tclass      = first_tuser.tclass;
    meta.seq_or_tag  = {first_tuser.ts_req, 7'd0, first_tuser.ts_tag};
    meta.ts          = stamp_due ? port_ctime : first_ts;
    meta_word        = '0;
    meta_word.sof    = 1'b1;
    meta_word.data   = meta;
    beat_word        = '0;
    beat_word.data   = s_axis_tdata;
    beat_word.eof    = s_axis_tlast || (beat_err != WERR_NONE);
    beat_word.bytes  = 3'(beat_bytes);
    beat_word.err    = beat_err;
  end

  // Frame state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= IN_START;
      byte_count <= '0;
    end else if (!core_up) begin
      if (state == IN_DATA) begin
        state <= IN_DISCARD;
      end
    end else if (beat_take) begin
      byte_count <= byte_count_next;
      if (s_axis_tlast) begin
        state <= IN_START;
      end else if (state != IN_DISCARD && beat_err != WERR_NONE) begin
        state <= IN_DISCARD;
      end else if (state == IN_START) begin
        state <= IN_DATA;
      end
    end
  end

  // Stash and output slot. A core that goes down drops both.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_pending       <= 1'b0;
      stash_valid        <= 1'b0;
      port_xing_in_valid <= 1'b0;
    end else if (!core_up) begin
      meta_pending       <= 1'b0;
      stash_valid        <= 1'b0;
      port_xing_in_valid <= 1'b0;
    end else begin
      if (first_take) begin
        meta_pending <= 1'b1;
      end else if (meta_push) begin
        meta_pending <= 1'b0;
      end
      if (beat_take && (state != IN_DISCARD)) begin
        stash_valid <= 1'b1;
      end else if (stash_move) begin
        stash_valid <= 1'b0;
      end
      if (slot_free) begin
        port_xing_in_valid <= meta_push || stash_move;
      end
    end
  end

  // A frame is open from its first beat until its last word enters the
  // crossing. One still open when the core goes down is cut, and is counted
  // here because the core never sees its end.
  logic frame_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open <= 1'b0;
    end else if (!core_up) begin
      frame_open <= 1'b0;
    end else if (first_take) begin
      frame_open <= 1'b1;
    end else if (port_xing_in_valid && xing_port_in_ready && port_xing_in_word.eof) begin
      frame_open <= 1'b0;
    end
  end

  assign frame_cut = frame_open && !core_up;

  // Frames taken, as a toggle for the core. It is reset with the core and
  // never with this domain, so a reset here cannot take back a first beat
  // that the core has not yet heard of.
  always_ff @(posedge clk or negedge keep_rst_n) begin
    if (!keep_rst_n) begin
      frames_taken <= 1'b0;
    end else if (first_take) begin
      frames_taken <= !frames_taken;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take && (state != IN_DISCARD)) begin
      stash_word <= beat_word;
    end
    if (meta_push) begin
      port_xing_in_word <= meta_word;
    end else if (stash_move) begin
      port_xing_in_word <= stash_word;
    end
  end

endmodule
