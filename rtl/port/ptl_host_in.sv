// Host stream in: AXI4-Stream slave to the ingress crossing. The metadata
// word is built from tuser of the first beat and pushed in the clock before
// that beat is taken, so tready is low for one clock at every frame start.
// Beats go out through a single slot, and tready follows the crossing.
module ptl_host_in
  import ptl_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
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
    input  logic                         core_up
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
  logic                         meta_push;
  logic                         beat_take;
  logic           [COUNT_W-1:0] byte_count;
  logic           [COUNT_W-1:0] byte_count_next;
  logic           [        3:0] beat_bytes;
  logic                         keep_contiguous;
  word_err_e                    beat_err;
  host_tuser_in_t               tuser;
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
  assign meta_push = accept_enable && core_up && (state == IN_START) && s_axis_tvalid && slot_free;
  assign s_axis_tready = accept_enable && core_up &&
                         ((state == IN_DISCARD) || ((state == IN_DATA) && slot_free));
  assign beat_take = s_axis_tvalid && s_axis_tready;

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

  assign byte_count_next = byte_count + COUNT_W'(beat_bytes);

  always_comb begin
    if (!keep_contiguous || (!s_axis_tlast && beat_bytes != 4'd8)) begin
      beat_err = WERR_FRAMING;
    end else if (byte_count_next > MAX_BYTES) begin
      beat_err = WERR_LENGTH;
    end else begin
      beat_err = WERR_NONE;
    end
  end

  // Words
  assign tuser = host_tuser_in_t'(s_axis_tuser);

  always_comb begin
    meta             = '0;
    meta.dest_mask   = tuser.dest_mask;
    meta.directed    = tuser.directed;
    meta.class_valid = tuser.class_valid;
    meta.tclass      = tuser.tclass;
    meta.seq_or_tag  = {tuser.ts_req, 7'd0, tuser.ts_tag};
    meta.ts          = port_ctime;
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
    end else if (meta_push) begin
      state      <= IN_DATA;
      byte_count <= '0;
    end else if (beat_take) begin
      byte_count <= byte_count_next;
      if (s_axis_tlast) begin
        state <= IN_START;
      end else if (state == IN_DATA && beat_err != WERR_NONE) begin
        state <= IN_DISCARD;
      end
    end
  end

  // Output slot
  logic slot_load;

  assign slot_load = meta_push || (beat_take && state == IN_DATA);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_xing_in_valid <= 1'b0;
    end else if (!core_up) begin
      port_xing_in_valid <= 1'b0;
    end else if (slot_free) begin
      port_xing_in_valid <= slot_load;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_load) begin
      port_xing_in_word <= meta_push ? meta_word : beat_word;
    end
  end

endmodule
