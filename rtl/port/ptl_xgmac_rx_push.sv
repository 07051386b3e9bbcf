// Receive push into the ingress crossing. The MAC cannot stall the line, so a
// word that finds the output slot still full is lost, and the frame is then
// closed with an empty overflow word as soon as the slot frees. A frame whose
// metadata word is lost is dropped whole and reported on discard, and nothing
// is pushed while the core is down. A frame whose end word had not entered
// the crossing when the core went down is reported as cut.
module ptl_xgmac_rx_push
  import ptl_pkg::*;
(
    input  logic   clk,
    input  logic   rst_n,
    input  logic   in_valid,
    input  xword_t in_word,
    input  logic   core_up,
    output logic   fifo_valid,
    output xword_t fifo_word,
    input  logic   fifo_ready,
    output logic   overflow,
    output logic   discard,
    output logic   cut
);

  typedef enum logic [1:0] {
    PUSH_NONE,
    PUSH_ACCEPT,
    PUSH_DROP
  } push_state_e;

  push_state_e state;
  push_state_e state_next;
  logic        trunc_pending;
  logic        trunc_pending_next;
  logic        slot_free;
  logic        slot_load;
  xword_t      slot_word_next;
  logic        overflow_next;
  logic        discard_next;
  xword_t      trunc_word;

  assign slot_free = !fifo_valid || fifo_ready;

  // Open until its end word is in the crossing, owed error word included
  assign cut = !core_up && ((state == PUSH_ACCEPT) || trunc_pending ||
                            (fifo_valid && fifo_word.eof));

  always_comb begin
    trunc_word     = '0;
    trunc_word.eof = 1'b1;
    trunc_word.err = WERR_OVERFLOW;
  end

  always_comb begin
    state_next         = state;
    trunc_pending_next = trunc_pending;
    slot_load          = 1'b0;
    slot_word_next     = in_word;
    overflow_next      = 1'b0;
    discard_next       = 1'b0;

    // Owed error word first
    if (trunc_pending && slot_free) begin
      slot_load          = 1'b1;
      slot_word_next     = trunc_word;
      trunc_pending_next = 1'b0;
    end

    if (in_valid) begin
      if (in_word.sof) begin
        if (slot_free && !trunc_pending) begin
          slot_load      = 1'b1;
          slot_word_next = in_word;
          state_next     = PUSH_ACCEPT;
        end else begin
          overflow_next = 1'b1;
          discard_next  = 1'b1;
          state_next    = PUSH_DROP;
        end
      end else if (state == PUSH_ACCEPT) begin
        if (slot_free) begin
          slot_load      = 1'b1;
          slot_word_next = in_word;
        end else begin
          overflow_next      = 1'b1;
          trunc_pending_next = 1'b1;
        end
        if (in_word.eof) begin
          state_next = PUSH_NONE;
        end else if (!slot_free) begin
          state_next = PUSH_DROP;
        end
      end else if (in_word.eof) begin
        state_next = PUSH_NONE;
      end
    end

    // Core down: the crossing has been emptied, so forget the frame
    if (!core_up) begin
      slot_load          = 1'b0;
      trunc_pending_next = 1'b0;
      overflow_next      = 1'b0;
      discard_next       = 1'b0;
      if (state_next == PUSH_ACCEPT) begin
        state_next = PUSH_DROP;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= PUSH_NONE;
      trunc_pending <= 1'b0;
      fifo_valid    <= 1'b0;
      overflow      <= 1'b0;
      discard       <= 1'b0;
    end else begin
      state         <= state_next;
      trunc_pending <= trunc_pending_next;
      overflow      <= overflow_next;
      discard       <= discard_next;
      if (!core_up) begin
        fifo_valid <= 1'b0;
      end else if (slot_free) begin
        fifo_valid <= slot_load;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (slot_load) begin
      fifo_word <= slot_word_next;
    end
  end

endmodule
