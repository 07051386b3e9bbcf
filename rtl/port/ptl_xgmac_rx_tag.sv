// Receive R-tag removal. Every word is delayed by exactly three clocks, so
// the metadata word leaves only after data word 3 has arrived and the tag
// decision and sequence number can be written into it. Behind a removed tag
// the rest of the frame is shifted down by six bytes, which may add one short
// word at the end; the fixed delay leaves room for it before the next frame.
module ptl_xgmac_rx_tag
  import ptl_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          in_valid,
    input  xword_t        in_word,
    input  logic          in_rtag_found,
    input  logic          in_rtag_vlan,
    input  logic   [15:0] in_rtag_seq,
    output logic          out_valid,
    output xword_t        out_word
);

  typedef enum logic [1:0] {
    TAG_NONE,
    TAG_AFTER_SA,
    TAG_AFTER_VLAN
  } tag_mode_e;

  typedef enum logic [1:0] {
    END_NONE,
    END_CONSUMED,
    END_TAIL
  } end_state_e;

  // Delay line
  logic          delay1_valid;
  xword_t        delay1_word;
  logic          delay1_rtag_found;
  logic          delay1_rtag_vlan;
  logic   [15:0] delay1_rtag_seq;
  logic          delay2_valid;
  xword_t        delay2_word;
  logic          delay3_valid;
  xword_t        delay3_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay1_valid <= 1'b0;
      delay2_valid <= 1'b0;
      delay3_valid <= 1'b0;
    end else begin
      delay1_valid <= in_valid;
      delay2_valid <= delay1_valid;
      delay3_valid <= delay2_valid;
    end
  end

  always_ff @(posedge clk) begin
    delay1_word       <= in_word;
    delay1_rtag_found <= in_rtag_found;
    delay1_rtag_vlan  <= in_rtag_vlan;
    delay1_rtag_seq   <= in_rtag_seq;
    delay2_word       <= delay1_word;
    delay3_word       <= delay2_word;
  end

  // Frame state
  tag_mode_e        mode;
  tag_mode_e        mode_next;
  logic       [1:0] word_index;
  logic       [1:0] word_index_next;
  end_state_e       end_state;
  end_state_e       end_state_next;

  logic             remove_tag;
  in_meta_t         meta;
  logic       [3:0] next_bytes;
  logic             out_load;
  xword_t           out_word_next;

  // Tag present and frame long enough to hold it
  assign remove_tag = delay1_rtag_found && delay2_valid && delay1_valid && in_valid &&
                      !delay2_word.eof && !delay1_word.eof && !in_word.eof && !in_word.sof &&
                      !delay2_word.sof && !delay1_word.sof;

  assign next_bytes = (delay2_word.bytes == 3'd0) ? 4'd8 : {1'b0, delay2_word.bytes};

  always_comb begin
    meta            = in_meta_t'(delay3_word.data);
    meta.rtag_valid = remove_tag;
    meta.seq_or_tag = remove_tag ? delay1_rtag_seq : '0;
  end

  always_comb begin
    mode_next       = mode;
    word_index_next = word_index;
    end_state_next  = END_NONE;
    out_load        = 1'b0;
    out_word_next   = delay3_word;

    if (delay3_valid) begin
      if (delay3_word.sof) begin
        out_load           = 1'b1;
        out_word_next.data = meta;
        word_index_next    = 2'd1;
        if (!remove_tag) begin
          mode_next = TAG_NONE;
        end else if (delay1_rtag_vlan) begin
          mode_next = TAG_AFTER_VLAN;
        end else begin
          mode_next = TAG_AFTER_SA;
        end
      end else begin
        word_index_next = (word_index == 2'd3) ? word_index : word_index + 2'd1;
        if (mode == TAG_NONE || word_index == 2'd1) begin
          out_load = 1'b1;
        end else if (word_index == 2'd2) begin
          out_load = 1'b1;
          if (mode == TAG_AFTER_SA) begin
            out_word_next.data = {delay2_word.data[47:16], delay3_word.data[31:0]};
          end
        end else if (end_state == END_TAIL) begin
          out_load            = 1'b1;
          out_word_next.data  = {48'd0, delay3_word.data[63:48]};
          out_word_next.bytes = delay3_word.bytes - 3'd6;
        end else if (end_state == END_NONE) begin
          // Lanes 0-1 from this word, lanes 2-7 from the next one
          out_load            = 1'b1;
          out_word_next.data  = {delay2_word.data[47:0], delay3_word.data[63:48]};
          out_word_next.eof   = 1'b0;
          out_word_next.bytes = '0;
          out_word_next.err   = WERR_NONE;
          if (delay2_word.eof) begin
            if (next_bytes <= 4'd6) begin
              out_word_next.eof   = 1'b1;
              out_word_next.bytes = 3'(next_bytes + 4'd2);
              out_word_next.err   = delay2_word.err;
              end_state_next      = END_CONSUMED;
            end else begin
              end_state_next = END_TAIL;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode       <= TAG_NONE;
      word_index <= '0;
      end_state  <= END_NONE;
      out_valid  <= 1'b0;
    end else begin
      mode       <= mode_next;
      word_index <= word_index_next;
      end_state  <= end_state_next;
      out_valid  <= out_load;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_word <= out_word_next;
    end
  end

endmodule
