// Endpoint link receive framing. We follow the K-framed symbol stream from the
// PCS, split link frames from control blocks, run the CRC-32 over header and
// payload and the CRC-16 over control blocks, and apply the sequence check one
// clock after the terminator. The header and the packed payload words are
// passed on as they arrive, and the check decides later whether they stay.
module ptl_link_rx
  import ptl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    link_active,
    input logic                    frames_enable,
    input logic                    seq_load,
    input logic   [LINK_SEQ_W-1:0] seq_load_value,
    input logic   [          15:0] pcs_rx_data,
    input logic   [           1:0] pcs_rx_k,
    input ctime_t                  port_ctime,

    output logic             rx_head_valid,
    output link_hdr_t        rx_head,
    output ctime_t           rx_head_ts,
    output logic             rx_word_valid,
    output logic      [63:0] rx_word_data,
    output logic             rx_check_valid,
    input  logic             rx_deliver_fits,

    output logic                       rx_frame_valid,
    output link_hdr_t                  rx_frame_hdr,
    output logic      [           7:0] rx_frame_term,
    output logic      [           8:0] rx_frame_bytes,
    output logic      [LINK_SEQ_W-1:0] rx_expected_seq,

    output logic     rx_cb_valid,
    output link_cb_t rx_cb,

    output logic                  rx_ack_req,
    output logic [LINK_SEQ_W-1:0] rx_ack_seq,
    output logic                  rx_nak_req,
    output logic [LINK_SEQ_W-1:0] rx_nak_seq,

    output logic rx_err_crc,
    output logic rx_err_framing,
    output logic rx_err_seq,
    output logic rx_err_overflow,
    output logic rx_err_cb
);

  localparam int unsigned WORD_COUNT_W = 8;
  typedef logic [WORD_COUNT_W-1:0] word_count_t;
  // Longest link frame after the start word: 4 + 256 + 4 data bytes
  localparam word_count_t MAX_DATA_WORDS = word_count_t'(132);
  localparam logic [8:0] MAX_PAYLOAD = 9'(LINK_MAX_PAYLOAD);

  typedef enum logic [1:0] {
    RX_IDLE,
    RX_FRAME,
    RX_BLOCK
  } rx_state_e;

  function automatic logic is_term(input logic [7:0] code);
    return (code == K_END_LAST) || (code == K_END_MORE) || (code == K_ABORT);
  endfunction

  // Words come straight from the link's input register, which took them at
  // the pins together with the PCS lock flag
  logic [15:0] in_data;
  logic [ 1:0] in_k;
  logic        in_valid;

  assign in_data  = pcs_rx_data;
  assign in_k     = pcs_rx_k;
  assign in_valid = link_active;

  // Symbol classes
  logic [7:0] byte0;
  logic [7:0] byte1;
  logic       word_slf;
  logic       word_scb;
  logic       word_data;
  logic       end_one;
  logic       end_zero;

  assign byte0     = in_data[7:0];
  assign byte1     = in_data[15:8];
  assign word_slf  = (in_k == 2'b11) && (byte0 == K_SLF) && (byte1 == K_SLF);
  assign word_scb  = (in_k == 2'b11) && (byte0 == K_SCB) && (byte1 == K_SCB);
  assign word_data = (in_k == 2'b00);
  assign end_one   = (in_k == 2'b10) && is_term(byte1);
  assign end_zero  = in_k[0] && is_term(byte0);

  // Frame and block state
  rx_state_e          state;
  word_count_t        word_count;
  logic        [15:0] hold1;
  logic        [15:0] hold2;
  logic        [31:0] crc_state;
  logic        [ 8:0] pay_count;
  logic        [63:0] pack_word;
  logic        [15:0] hdr_high;
  link_hdr_t          hdr;
  ctime_t             frame_ts;
  logic        [ 1:0] block_count;
  logic        [15:0] block_high;
  logic        [15:0] block_low;

  // Body bytes leave a two-word delay once the CRC position is known
  logic               body_valid;
  logic               body_two;
  logic        [15:0] body;
  logic               body_header;
  logic        [31:0] crc_next;
  logic        [31:0] crc_received;

  assign body_two = word_data;
  assign body = word_data ? hold2 : {8'h00, hold2[7:0]};
  assign body_valid = (state == RX_FRAME) && in_valid && (word_data || end_one) &&
                      (word_count >= word_count_t'(2));
  assign body_header = (word_count < word_count_t'(4));
  assign crc_received = end_one ? {byte0, hold1[15:8], hold1[7:0], hold2[15:8]}
                                : {hold1[15:8], hold1[7:0], hold2[15:8], hold2[7:0]};

  ptl_crc32 #(
      .BYTES(2)
  ) u_crc_body (
      .crc_in (crc_state),
      .data   (body),
      .nbytes (body_two ? 2'd2 : 2'd1),
      .crc_out(crc_next)
  );

  // Payload packing
  logic        pay_valid;
  logic [ 8:0] pay_count_next;
  logic [63:0] pack_merged;
  logic        pay_too_long;
  logic        write_word;
  logic        write_final;

  assign pay_valid      = body_valid && !body_header;
  assign pay_count_next = pay_count + (body_two ? 9'd2 : 9'd1);
  assign pay_too_long   = pay_valid && (pay_count_next > MAX_PAYLOAD);

  always_comb begin
    pack_merged = pack_word;
    pack_merged[{pay_count[2:1], 4'd0}+:16] = body;
  end

  assign write_final = (state == RX_FRAME) && in_valid && end_zero && (pay_count[2:0] != 3'd0);
  assign write_word = (pay_valid && !pay_too_long && ((pay_count[2:1] == 2'd3) || end_one)) ||
                      write_final;

  assign rx_word_valid = write_word;
  assign rx_word_data = write_final ? pack_word : pack_merged;

  // Header, as soon as its second half is on the body path
  assign rx_head_valid = body_valid && (word_count == word_count_t'(3));
  assign rx_head = link_hdr_t'({hdr_high[7:0], hdr_high[15:8], body[7:0], body[15:8]});
  assign rx_head_ts = frame_ts;

  // Frame end
  logic frame_end;
  logic frame_short;
  logic frame_symbol_error;
  logic frame_lost;

  // Header and CRC need eight data bytes in either terminator position
  assign frame_short = (word_count < word_count_t'(4));
  assign frame_symbol_error = !word_data && !end_one && !end_zero;
  assign frame_lost = (state == RX_FRAME) && !in_valid;
  assign frame_end = ((state == RX_FRAME) && in_valid &&
                      (end_one || end_zero || frame_symbol_error || pay_too_long ||
                       (word_data && (word_count == MAX_DATA_WORDS)))) || frame_lost;

  // Check stage registers
  logic             check_valid;
  logic             check_lost;
  logic             check_framing;
  logic      [31:0] check_crc_state;
  logic      [31:0] check_crc_received;
  logic      [ 7:0] check_term;
  link_hdr_t        check_hdr;
  logic      [ 8:0] check_bytes;
  logic             block_check_valid;
  logic      [31:0] block_check_body;
  logic      [15:0] block_check_crc;

  // Receive state machine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= RX_IDLE;
      word_count  <= '0;
      block_count <= '0;
    end else if (!in_valid) begin
      state <= RX_IDLE;
    end else begin
      case (state)
        RX_IDLE: begin
          if (word_slf) begin
            state      <= RX_FRAME;
            word_count <= '0;
          end else if (word_scb) begin
            state       <= RX_BLOCK;
            block_count <= '0;
          end
        end
        RX_FRAME: begin
          if (word_slf) begin
            word_count <= '0;
          end else if (word_scb) begin
            state       <= RX_BLOCK;
            block_count <= '0;
          end else if (frame_end) begin
            state <= RX_IDLE;
          end else if (word_data) begin
            word_count <= word_count + 1'b1;
          end
        end
        RX_BLOCK: begin
          if (word_slf) begin
            state      <= RX_FRAME;
            word_count <= '0;
          end else if (word_scb) begin
            block_count <= '0;
          end else if (!word_data || (block_count == 2'd2)) begin
            state <= RX_IDLE;
          end else begin
            block_count <= block_count + 1'b1;
          end
        end
        default: state <= RX_IDLE;
      endcase
    end
  end

  // Frame datapath
  always_ff @(posedge clk) begin
    if (state == RX_FRAME && word_data) begin
      hold1 <= in_data;
      hold2 <= hold1;
    end
    if (body_valid) begin
      crc_state <= crc_next;
    end else if (word_slf) begin
      crc_state <= 32'hFFFF_FFFF;
    end
    if (body_valid && (word_count == word_count_t'(2))) begin
      hdr_high <= body;
    end
    if (body_valid && (word_count == word_count_t'(3))) begin
      hdr <= rx_head;
    end
    if (pay_valid) begin
      pack_word <= pack_merged;
    end
    if (word_slf) begin
      frame_ts <= port_ctime;
    end
    if (state == RX_BLOCK && word_data && block_count == 2'd0) begin
      block_high <= in_data;
    end
    if (state == RX_BLOCK && word_data && block_count == 2'd1) begin
      block_low <= in_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pay_count <= '0;
    end else if (word_slf) begin
      pay_count <= '0;
    end else if (pay_valid) begin
      pay_count <= pay_count_next;
    end
  end

  // Check stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid       <= 1'b0;
      block_check_valid <= 1'b0;
    end else begin
      check_valid <= frame_end;
      block_check_valid <= (state == RX_BLOCK) && in_valid && word_data && (block_count == 2'd2);
    end
  end

  always_ff @(posedge clk) begin
    if (frame_end) begin
      check_lost <= frame_lost;
      check_framing <= frame_symbol_error || pay_too_long || !(end_one || end_zero) || frame_short;
      check_crc_state <= body_valid ? crc_next : crc_state;
      check_crc_received <= crc_received;
      check_term <= end_one ? byte1 : byte0;
      check_hdr <= hdr;
      check_bytes <= pay_valid ? pay_count_next : pay_count;
    end
    if ((state == RX_BLOCK) && word_data && (block_count == 2'd2)) begin
      block_check_body <= {block_high[7:0], block_high[15:8], block_low[7:0], block_low[15:8]};
      block_check_crc  <= {byte0, byte1};
    end
  end

  // CRC and sequence check
  logic [          31:0] crc_final;
  logic                  crc_good;
  logic                  frame_intact;
  logic                  frame_fits;
  logic [LINK_SEQ_W-1:0] seq_diff;
  logic                  frame_accept;
  logic                  frame_duplicate;
  logic                  frame_error;
  logic [LINK_SEQ_W-1:0] expected_seq;
  logic                  nak_sent;

  ptl_crc32 #(
      .BYTES(1)
  ) u_crc_term (
      .crc_in (check_crc_state),
      .data   (check_term),
      .nbytes (1'b1),
      .crc_out(crc_final)
  );

  assign crc_good = (~crc_final == check_crc_received);
  assign frame_intact = check_valid && !check_lost && !check_framing && crc_good &&
                        (check_hdr.version == 4'd0) &&
                        ((check_bytes != 9'd0) || (check_term == K_ABORT));
  assign frame_fits = rx_deliver_fits;
  assign seq_diff = check_hdr.seq - expected_seq;
  assign frame_accept = frame_intact && frames_enable && (seq_diff == '0) && frame_fits;
  assign frame_duplicate = frame_intact && frames_enable && seq_diff[LINK_SEQ_W-1];
  assign frame_error = check_valid && !check_lost && frames_enable && !frame_accept &&
                       !frame_duplicate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_seq <= '0;
      nak_sent     <= 1'b0;
    end else if (seq_load) begin
      expected_seq <= seq_load_value;
      nak_sent     <= 1'b0;
    end else if (frame_accept) begin
      expected_seq <= expected_seq + 1'b1;
      nak_sent     <= 1'b0;
    end else if (frame_error) begin
      nak_sent <= 1'b1;
    end
  end

  assign rx_frame_valid = frame_accept;
  assign rx_frame_hdr = check_hdr;
  assign rx_frame_term = check_term;
  assign rx_frame_bytes = check_bytes;
  assign rx_check_valid = check_valid;
  assign rx_expected_seq = expected_seq;

  assign rx_ack_req = frame_accept || frame_duplicate;
  assign rx_ack_seq = frame_accept ? check_hdr.seq : expected_seq - 1'b1;
  assign rx_nak_req = frame_error && !nak_sent;
  assign rx_nak_seq = expected_seq;

  assign rx_err_crc = check_valid && !check_lost && !check_framing && !crc_good;
  assign rx_err_framing = check_valid && !check_lost && (check_framing ||
                          (crc_good && ((check_hdr.version != 4'd0) ||
                                        ((check_bytes == 9'd0) && (check_term != K_ABORT)))));
  assign rx_err_seq = frame_intact && frames_enable && (seq_diff != '0);
  assign rx_err_overflow = frame_intact && frames_enable && (seq_diff == '0) && !frame_fits;

  // Control block check
  logic     [15:0] block_crc;
  link_cb_t        block_cb;
  logic            block_type_known;

  ptl_crc16 #(
      .BYTES(4)
  ) u_crc_block (
      .crc_in(16'hFFFF),
      .data({
        block_check_body[7:0],
        block_check_body[15:8],
        block_check_body[23:16],
        block_check_body[31:24]
      }),
      .nbytes(3'd4),
      .crc_out(block_crc)
  );

  assign block_cb = link_cb_t'(block_check_body);
  assign block_type_known = (block_cb.cb_type == CB_ACK) || (block_cb.cb_type == CB_NAK) ||
                            (block_cb.cb_type == CB_CREDIT) || (block_cb.cb_type == CB_SYNC) ||
                            (block_cb.cb_type == CB_INIT);

  assign rx_cb_valid = block_check_valid && (block_crc == block_check_crc) && block_type_known;
  assign rx_cb = block_cb;
  assign rx_err_cb   = (block_check_valid && !((block_crc == block_check_crc) && block_type_known)) ||
                       ((state == RX_BLOCK) && in_valid && !word_data);

endmodule
