// Transmit FCS: we run the CRC over each word as it passes, then fill in the
// FCS, /T/ and idles behind the last data byte, adding one word when the FCS
// does not fit. A poisoned frame gets its FCS uninverted. The metadata word
// has a slot of its own, so the encoder can take the next frame's metadata
// while the current one is still going out.
module ptl_xgmac_tx_fcs
  import ptl_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  xword_t                 in_word,
    output logic                   in_ready,
    output logic                   meta_valid,
    output logic   [WORD_BITS-1:0] meta_data,
    input  logic                   meta_ready,
    output logic                   out_valid,
    output logic                   out_last,
    output logic   [          2:0] out_term_lane,
    output logic   [WORD_BITS-1:0] out_data,
    output logic   [          7:0] out_ctrl,
    output logic                   out_next_valid,
    input  logic                   out_ready
);

  localparam logic [7:0] XGMII_IDLE = 8'h07;
  localparam logic [7:0] XGMII_TERM = 8'hFD;

  // CRC stage
  logic          crc_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The express flag is not used on an uplink
  xword_t        crc_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [31:0] crc_value;
  logic   [31:0] crc_run;
  logic   [31:0] crc_next;
  logic   [ 3:0] crc_bytes;
  logic          crc_ready;

  assign in_ready  = !crc_valid || crc_ready;
  assign crc_bytes = (!in_word.eof || in_word.bytes == 3'd0) ? 4'd8 : {1'b0, in_word.bytes};

  ptl_crc32 #(
      .BYTES(8)
  ) u_crc (
      .crc_in (crc_run),
      .data   (in_word.data),
      .nbytes (crc_bytes),
      .crc_out(crc_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_valid <= 1'b0;
      crc_run   <= '1;
    end else if (in_ready) begin
      crc_valid <= in_valid;
      if (in_valid) begin
        crc_run <= in_word.sof ? '1 : crc_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_ready && in_valid) begin
      crc_word  <= in_word;
      crc_value <= crc_next;
    end
  end

  // Tail of the last word: data, FCS, /T/, then idles
  logic [3:0] last_bytes;
  logic [3:0][7:0] fcs;
  logic [15:0][7:0] tail_byte;
  logic [15:0] tail_ctrl;

  assign last_bytes = (crc_word.bytes == 3'd0) ? 4'd8 : {1'b0, crc_word.bytes};
  assign fcs        = (crc_word.err != WERR_NONE) ? crc_value : ~crc_value;

  always_comb begin
    for (int unsigned lane = 0; lane < 16; lane++) begin
      if (lane < 8 && 4'(lane) < last_bytes) begin
        tail_byte[lane] = crc_word.data[8*lane+:8];
        tail_ctrl[lane] = 1'b0;
      end else if (5'(lane) < 5'(last_bytes) + 5'd4) begin
        tail_byte[lane] = fcs[2'(5'(lane)-5'(last_bytes))];
        tail_ctrl[lane] = 1'b0;
      end else if (5'(lane) == 5'(last_bytes) + 5'd4) begin
        tail_byte[lane] = XGMII_TERM;
        tail_ctrl[lane] = 1'b1;
      end else begin
        tail_byte[lane] = XGMII_IDLE;
        tail_ctrl[lane] = 1'b1;
      end
    end
  end

  // Aligned word stage
  logic                 extra;
  logic [WORD_BITS-1:0] extra_data;
  logic [          7:0] extra_ctrl;
  logic [          2:0] extra_term_lane;
  logic                 out_advance;

  logic                 meta_advance;

  assign out_advance    = !out_valid || out_ready;
  assign meta_advance   = !meta_valid || meta_ready;
  assign crc_ready      = crc_word.sof ? meta_advance : (!extra && out_advance);
  assign out_next_valid = (crc_valid && !crc_word.sof) || extra;

  // Metadata slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_valid <= 1'b0;
    end else if (meta_advance) begin
      meta_valid <= crc_valid && crc_word.sof;
    end
  end

  always_ff @(posedge clk) begin
    if (meta_advance && crc_valid && crc_word.sof) begin
      meta_data <= crc_word.data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      extra     <= 1'b0;
    end else if (out_advance) begin
      if (extra) begin
        out_valid <= 1'b1;
        extra     <= 1'b0;
      end else begin
        out_valid <= crc_valid && !crc_word.sof;
        extra     <= crc_valid && !crc_word.sof && crc_word.eof && (last_bytes >= 4'd4);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_advance) begin
      if (extra) begin
        out_last      <= 1'b1;
        out_term_lane <= extra_term_lane;
        out_data      <= extra_data;
        out_ctrl      <= extra_ctrl;
      end else if (crc_valid && !crc_word.sof) begin
        out_last      <= crc_word.eof && (last_bytes < 4'd4);
        out_term_lane <= 3'(last_bytes + 4'd4);
        out_data      <= crc_word.data;
        out_ctrl      <= '0;
        if (crc_word.eof) begin
          out_data <= tail_byte[7:0];
          out_ctrl <= tail_ctrl[7:0];
        end
        extra_data      <= tail_byte[15:8];
        extra_ctrl      <= tail_ctrl[15:8];
        extra_term_lane <= 3'(last_bytes - 4'd4);
      end
    end
  end

endmodule
