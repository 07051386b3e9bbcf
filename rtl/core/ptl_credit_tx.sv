// Credit toward the endpoints. Each (link, class) pair keeps the cumulative
// granted count G, the consumed count C and the credit in hand G - C, which
// never exceeds the receive space. Every event of one cycle that touches a
// pair (a dequeue and the link's grant, sync or give-back) is applied in the
// same update. The dequeue arrives late in the cycle, so each pair computes
// its update both with and without a dequeue of its head frame and the
// dequeue picks one.
module ptl_credit_tx
  import ptl_pkg::*;
  import ptl_credit_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    [NUM_LINKS-1:0] link_restart,
    input logic    [NUM_LINKS-1:0] link_grant,
    input logic    [NUM_LINKS-1:0] link_sync,
    input logic    [NUM_LINKS-1:0] link_giveback,
    input class_t  [NUM_LINKS-1:0] link_class,
    input credit_t [NUM_LINKS-1:0] link_value,

    input logic [NUM_PAIRS-1:0] deq_hit,

    input credit_t [NUM_PAIRS-1:0] cfg_space,
    input len_t    [NUM_PAIRS-1:0] head_len,

    output credit_t     [NUM_PAIRS-1:0] tx_granted,
    output credit_t     [NUM_PAIRS-1:0] tx_consumed,
    output logic        [NUM_PAIRS-1:0] pair_eligible,
    output credit_err_t [NUM_LINKS-1:0] tx_err
);

  localparam int unsigned CELL_SHIFT = $clog2(CELL_BYTES);
  localparam int unsigned HEAD_CELLS_W = LEN_W - CELL_SHIFT + 1;
  localparam int unsigned WIDE_W = CREDIT_W + 3;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [CREDIT_W-1:0] signed_credit_t;

  typedef struct packed {
    credit_t granted;
    credit_t consumed;
    credit_t hand;
    logic    over;
    logic    under;
  } update_t;

  credit_t [NUM_PAIRS-1:0] in_hand;

  // Counts of one pair after the events of one cycle. Each decision is one
  // sum of values known early in the cycle, so that it takes one carry-save
  // tree and one carry-propagate adder.
  function automatic update_t update_pair(input credit_t granted, input credit_t consumed,
                                          input credit_t hand, input credit_t space,
                                          input wide_t delta, input logic grant, input logic sync,
                                          input logic giveback, input credit_t value);
    update_t result;
    wide_t   hand_wide;
    wide_t   grant_excess;
    wide_t   giveback_excess;
    credit_t above;
    credit_t above_excess;
    credit_t ahead;
    credit_t clamped;

    hand_wide       = wide_t'(signed_credit_t'(hand));
    grant_excess    = hand_wide - delta + wide_t'(value) - wide_t'(space);
    giveback_excess = hand_wide - delta - wide_t'(space);
    above           = value - consumed - credit_t'(delta);
    above_excess    = value - consumed - credit_t'(delta) - space;
    ahead           = value - granted;
    clamped         = consumed + credit_t'(delta) + space;

    result.consumed = consumed + credit_t'(delta);
    result.granted  = granted;
    result.hand     = credit_t'(hand_wide - delta);
    result.over     = 1'b0;
    result.under    = 1'b0;

    // Give-back: a clamp on an earlier grant or sync counted the cells of
    // unsent copies as free already, so a give-back is clamped like a grant.
    // C keeps the full give-back, and the next sync restores G.
    if (giveback && (giveback_excess > 0)) begin
      result.granted = clamped;
      result.hand    = space;
      result.over    = 1'b1;
    end

    // Grant: clamp to the receive space
    if (grant) begin
      if (grant_excess > 0) begin
        result.granted = clamped;
        result.hand    = space;
        result.over    = 1'b1;
      end else begin
        result.granted = granted + value;
        result.hand    = credit_t'(hand_wide - delta + wide_t'(value));
      end
    end

    // Sync: ignore a count that moves back or falls below the consumed
    // count, clamp one beyond the receive space. With both above and the
    // space under 2^15, above minus the space fits a signed count.
    if (sync) begin
      if (ahead[CREDIT_W-1] || above[CREDIT_W-1]) begin
        result.under = 1'b1;
      end else if (!above_excess[CREDIT_W-1] && (above_excess != '0)) begin
        result.granted = clamped;
        result.hand    = space;
        result.over    = 1'b1;
      end else begin
        result.granted = value;
        result.hand    = above;
      end
    end
    return result;
  endfunction

  // Head frame size of every pair, known early in the cycle
  logic [NUM_PAIRS-1:0][HEAD_CELLS_W-1:0] head_cells;

  always_comb begin
    for (int unsigned k = 0; k < NUM_PAIRS; k++) begin
      head_cells[k] = HEAD_CELLS_W'(head_len[k][LEN_W-1:CELL_SHIFT])
                      + HEAD_CELLS_W'(head_len[k][CELL_SHIFT-1:0] != '0);
    end
  end

  // Pair updates without and with a dequeue
  update_t [NUM_PAIRS-1:0] idle_next;
  update_t [NUM_PAIRS-1:0] deq_next;
  update_t [NUM_PAIRS-1:0] pair_next;

  always_comb begin
    for (int unsigned k = 0; k < NUM_PAIRS; k++) begin
      link_t link;
      logic  hit;
      wide_t delta;

      link  = link_t'(k >> CLASS_W);
      hit   = (link_class[link] == class_t'(k));
      delta = '0;
      if (link_giveback[link] && hit) delta = -wide_t'(link_value[link]);

      idle_next[k] = update_pair(
        tx_granted[k],
        tx_consumed[k],
        in_hand[k],
        cfg_space[k],
        delta,
        link_grant[link] && hit,
        link_sync[link] && hit,
        link_giveback[link] && hit,
        link_value[link]
      );
      deq_next[k] = update_pair(
        tx_granted[k],
        tx_consumed[k],
        in_hand[k],
        cfg_space[k],
        delta + wide_t'(head_cells[k]),
        link_grant[link] && hit,
        link_sync[link] && hit,
        link_giveback[link] && hit,
        link_value[link]
      );
      pair_next[k] = deq_hit[k] ? deq_next[k] : idle_next[k];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_granted  <= '0;
      tx_consumed <= '0;
      in_hand     <= '0;
    end else begin
      for (int unsigned k = 0; k < NUM_PAIRS; k++) begin
        if (link_restart[k>>CLASS_W]) begin
          tx_granted[k]  <= '0;
          tx_consumed[k] <= '0;
          in_hand[k]     <= '0;
        end else begin
          tx_granted[k]  <= pair_next[k].granted;
          tx_consumed[k] <= pair_next[k].consumed;
          in_hand[k]     <= pair_next[k].hand;
        end
      end
    end
  end

  // Error flags by link. A link event touches one class only.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_err <= '0;
    end else begin
      for (int unsigned l = 0; l < NUM_LINKS; l++) begin
        tx_err[l].over   <= 1'b0;
        tx_err[l].under  <= 1'b0;
        tx_err[l].tclass <= link_class[l];
        if (!link_restart[l]) begin
          for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
            if (pair_next[l*NUM_CLASSES+c].over) tx_err[l].over <= 1'b1;
            if (pair_next[l*NUM_CLASSES+c].under) tx_err[l].under <= 1'b1;
          end
        end
      end
    end
  end

  // A head frame is covered when the credit in hand reaches 32 cells or its
  // low bits, read as bytes, reach the frame length
  always_comb begin
    for (int unsigned k = 0; k < NUM_PAIRS; k++) begin
      pair_eligible[k] = !in_hand[k][CREDIT_W-1]
          && ((in_hand[k][CREDIT_W-2:LEN_W-CELL_SHIFT] != '0)
              || ({in_hand[k][LEN_W-CELL_SHIFT-1:0], CELL_SHIFT'(0)} >= head_len[k]));
    end
  end

endmodule
