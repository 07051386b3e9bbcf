// Transmit frame builder: pads short frames to 60 bytes and inserts the R-tag.
// Both steps can only lengthen a frame, so each holds off the egress crossing
// for the clocks in which it makes up words of its own. Padding comes first,
// which keeps the tag position inside every frame.
module ptl_xgmac_tx_frame
  import ptl_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic   [15:0] cfg_rtag_ethertype,
    input  logic          in_valid,
    input  xword_t        in_word,
    output logic          in_ready,
    output logic          out_valid,
    output xword_t        out_word,
    input  logic          out_ready
);

  localparam logic [3:0] MIN_WORDS = 4'd8;
  localparam logic [2:0] MIN_LAST_BYTES = 3'd4;
  localparam logic [15:0] VLAN_TPID = 16'h8100;

  function automatic logic [WORD_BITS-1:0] keep_bytes(input logic [WORD_BITS-1:0] data,
                                                      input logic [2:0] bytes);
    logic [WORD_BITS-1:0] kept;
    kept = data;
    for (int unsigned lane = 1; lane < 8; lane++) begin
      if ((bytes != 3'd0) && (3'(lane) >= bytes)) begin
        kept[8*lane+:8] = 8'h00;
      end
    end
    return kept;
  endfunction

  // Padding stage
  logic            pad_valid;
  xword_t          pad_word;
  logic            pad_ready;
  logic            pad_active;
  logic      [3:0] pad_index;
  word_err_e       pad_err;
  logic            pad_advance;
  logic      [3:0] pad_index_inc;
  logic            pad_short;
  logic            pad_short_last;

  assign pad_advance = !pad_valid || pad_ready;
  assign in_ready = !pad_active && pad_advance;
  assign pad_index_inc = (pad_index == 4'hF) ? pad_index : pad_index + 4'd1;
  assign pad_short = in_word.eof && (pad_index_inc < MIN_WORDS);
  assign pad_short_last = in_word.eof && (pad_index_inc == MIN_WORDS) &&
                          (in_word.bytes != 3'd0) && (in_word.bytes < MIN_LAST_BYTES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pad_valid  <= 1'b0;
      pad_active <= 1'b0;
      pad_index  <= '0;
      pad_err    <= WERR_NONE;
    end else if (pad_advance) begin
      if (pad_active) begin
        pad_valid <= 1'b1;
        pad_index <= pad_index_inc;
        if (pad_index_inc == MIN_WORDS) begin
          pad_active <= 1'b0;
        end
      end else if (in_valid) begin
        pad_valid <= 1'b1;
        if (in_word.sof) begin
          pad_index <= '0;
        end else begin
          pad_index <= pad_index_inc;
          if (pad_short) begin
            pad_active <= 1'b1;
            pad_err    <= in_word.err;
          end
        end
      end else begin
        pad_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pad_advance) begin
      if (pad_active) begin
        pad_word       <= '0;
        pad_word.eof   <= (pad_index_inc == MIN_WORDS);
        pad_word.bytes <= MIN_LAST_BYTES;
        pad_word.err   <= (pad_index_inc == MIN_WORDS) ? pad_err : WERR_NONE;
      end else if (in_valid) begin
        pad_word <= in_word;
        if (pad_short) begin
          pad_word.data  <= keep_bytes(in_word.data, in_word.bytes);
          pad_word.eof   <= 1'b0;
          pad_word.bytes <= '0;
          pad_word.err   <= WERR_NONE;
        end else if (pad_short_last) begin
          pad_word.data  <= keep_bytes(in_word.data, in_word.bytes);
          pad_word.bytes <= MIN_LAST_BYTES;
        end
      end
    end
  end

  // Tag insertion stage
  logic                      tag_enable;
  logic                      tag_vlan;
  logic      [         15:0] tag_seq;
  logic      [          1:0] tag_index;
  logic      [         47:0] tag_prev;
  logic                      tag_extra;
  logic      [         47:0] tag_tail;
  logic      [          2:0] tag_tail_bytes;
  word_err_e                 tag_tail_err;
  logic                      tag_advance;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the tag fields of the metadata word matter here
  eg_meta_t                  pad_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      word_vlan;
  logic      [          3:0] pad_bytes;
  logic      [WORD_BITS-1:0] tag_data;
  logic      [         15:0] ethertype;

  assign ethertype = cfg_rtag_ethertype;
  assign tag_advance = !out_valid || out_ready;
  assign pad_ready = !tag_extra && tag_advance;
  assign pad_meta = eg_meta_t'(pad_word.data);
  assign word_vlan   = (pad_word.data[39:32] == VLAN_TPID[15:8]) &&
                       (pad_word.data[47:40] == VLAN_TPID[7:0]);
  assign pad_bytes = (pad_word.bytes == 3'd0) ? 4'd8 : {1'b0, pad_word.bytes};

  // Word 0 holds bytes 0-7, word 1 bytes 8-15 where the tag goes in
  always_comb begin
    if (tag_index == 2'd0) begin
      tag_data = pad_word.data;
    end else if (tag_index == 2'd1) begin
      if (word_vlan) begin
        tag_data = pad_word.data;
      end else begin
        tag_data = {16'h0000, ethertype[7:0], ethertype[15:8], pad_word.data[31:0]};
      end
    end else if (tag_index == 2'd2) begin
      if (tag_vlan) begin
        tag_data = {
          pad_word.data[15:0],
          tag_seq[7:0],
          tag_seq[15:8],
          16'h0000,
          ethertype[7:0],
          ethertype[15:8]
        };
      end else begin
        tag_data = {pad_word.data[15:0], tag_prev[47:16], tag_seq[7:0], tag_seq[15:8]};
      end
    end else begin
      tag_data = {pad_word.data[15:0], tag_prev};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid      <= 1'b0;
      tag_enable     <= 1'b0;
      tag_vlan       <= 1'b0;
      tag_seq        <= '0;
      tag_index      <= '0;
      tag_extra      <= 1'b0;
      tag_tail_bytes <= '0;
      tag_tail_err   <= WERR_NONE;
    end else if (tag_advance) begin
      if (tag_extra) begin
        out_valid <= 1'b1;
        tag_extra <= 1'b0;
      end else if (pad_valid) begin
        out_valid <= 1'b1;
        if (pad_word.sof) begin
          tag_enable <= pad_meta.rtag_valid;
          tag_seq    <= pad_meta.seq_or_tag;
          tag_index  <= 2'd0;
        end else if (tag_enable) begin
          tag_index <= (tag_index == 2'd3) ? tag_index : tag_index + 2'd1;
          if (tag_index == 2'd1) begin
            tag_vlan <= word_vlan;
          end
          if (pad_word.eof && (pad_bytes > 4'd2)) begin
            tag_extra      <= 1'b1;
            tag_tail_bytes <= 3'(pad_bytes - 4'd2);
            tag_tail_err   <= pad_word.err;
          end
        end
      end else begin
        out_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tag_advance) begin
      if (tag_extra) begin
        out_word       <= '0;
        out_word.data  <= {16'h0000, tag_tail};
        out_word.eof   <= 1'b1;
        out_word.bytes <= tag_tail_bytes;
        out_word.err   <= tag_tail_err;
      end else if (pad_valid) begin
        out_word <= pad_word;
        if (!pad_word.sof && tag_enable) begin
          tag_prev      <= pad_word.data[63:16];
          tag_tail      <= pad_word.data[63:16];
          out_word.data <= tag_data;
          if (pad_word.eof) begin
            if (pad_bytes > 4'd2) begin
              out_word.eof   <= 1'b0;
              out_word.bytes <= '0;
              out_word.err   <= WERR_NONE;
            end else begin
              out_word.bytes <= 3'(pad_bytes + 4'd6);
            end
          end
        end
      end
    end
  end

endmodule
