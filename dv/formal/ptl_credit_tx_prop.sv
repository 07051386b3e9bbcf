// Formal properties of ptl_credit_tx at pair 0 (link 0, class 0)
module ptl_credit_tx_prop
  import ptl_pkg::*;
  import ptl_credit_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic    [NUM_LINKS-1:0] link_restart,
    input logic    [NUM_LINKS-1:0] link_grant,
    input logic    [NUM_LINKS-1:0] link_sync,
    input logic    [NUM_LINKS-1:0] link_giveback,
    input class_t  [NUM_LINKS-1:0] link_class,
    input credit_t [NUM_LINKS-1:0] link_value,
    input logic    [NUM_PAIRS-1:0] deq_hit,
    input credit_t [NUM_PAIRS-1:0] cfg_space,
    input len_t    [NUM_PAIRS-1:0] head_len
);

  localparam int unsigned CELL_SHIFT = $clog2(CELL_BYTES);

  credit_t     [NUM_PAIRS-1:0] tx_granted;
  credit_t     [NUM_PAIRS-1:0] tx_consumed;
  logic        [NUM_PAIRS-1:0] pair_eligible;
  credit_err_t [NUM_LINKS-1:0] tx_err;

  ptl_credit_tx dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .link_restart (link_restart),
      .link_grant   (link_grant),
      .link_sync    (link_sync),
      .link_giveback(link_giveback),
      .link_class   (link_class),
      .link_value   (link_value),
      .deq_hit      (deq_hit),
      .cfg_space    (cfg_space),
      .head_len     (head_len),
      .tx_granted   (tx_granted),
      .tx_consumed  (tx_consumed),
      .pair_eligible(pair_eligible),
      .tx_err       (tx_err)
  );

  // Reset in the first cycle
  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Receive space fixed and under 2^15 cells
  credit_t space;

  always_ff @(posedge clk) begin
    space <= space;
  end

  always_comb begin
    assume (cfg_space[0] == space);
    assume (!space[CREDIT_W-1]);
  end

  // A link event is one of its kinds, and the scheduler dequeues only an
  // eligible head
  logic              link_event;
  logic [CREDIT_W:0] head_cells;

  assign link_event = (link_class[0] == class_t'(0));
  assign head_cells = (CREDIT_W + 1)'(head_len[0][LEN_W-1:CELL_SHIFT])
                      + (CREDIT_W + 1)'(head_len[0][CELL_SHIFT-1:0] != '0);

  always_comb begin
    assume ((32'(link_grant[0]) + 32'(link_sync[0]) + 32'(link_giveback[0])
             + 32'(link_restart[0])) <= 1);
    if (deq_hit[0]) assume (pair_eligible[0]);
  end

  // Credit in hand, read as a signed count
  logic signed [CREDIT_W+3:0] hand;
  logic signed [CREDIT_W+3:0] space_wide;

  assign hand       = (CREDIT_W + 4)'(signed'(tx_granted[0] - tx_consumed[0]));
  assign space_wide = (CREDIT_W + 4)'(space);

  always_comb begin
    if (started && rst_n) begin
      assert (hand <= space_wide);
      assert (hand >= 0);
      assert (dut.in_hand[0] == tx_granted[0] - tx_consumed[0]);
      if (pair_eligible[0]) assert (hand >= signed'((CREDIT_W + 4)'(head_cells)));
    end
  end

`ifdef ENDPOINT_KEEPS_RULES
  // Cells charged and not yet given back. The link gives back only cells of
  // copies dequeued earlier.
  logic [CREDIT_W:0] returned;
  logic [CREDIT_W:0] outstanding;

  assign returned = (link_giveback[0] && link_event) ? (CREDIT_W + 1)'(link_value[0]) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else if (link_restart[0]) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + (deq_hit[0] ? head_cells : '0) - returned;
    end
  end

  always_comb begin
    assume (returned <= outstanding);
  end

  // The endpoint frees space only for cells it received, and every cell
  // still owed a give-back never reached it. Its grants and syncs therefore
  // keep the credit in hand plus those cells within its space, and the
  // clamps never act.
  logic signed [CREDIT_W+3:0] grant_wide;
  logic signed [CREDIT_W+3:0] sync_ahead;
  credit_t                    sync_step;

  assign grant_wide = (CREDIT_W + 4)'(link_value[0]);
  assign sync_step  = link_value[0] - tx_granted[0];
  assign sync_ahead = (CREDIT_W + 4)'(sync_step);

  always_comb begin
    if (link_grant[0] && link_event) begin
      assume (hand + grant_wide + signed'((CREDIT_W + 4)'(outstanding)) <= space_wide);
    end
    if (link_sync[0] && link_event) begin
      assume (!sync_step[CREDIT_W-1]);
      assume (hand + sync_ahead + signed'((CREDIT_W + 4)'(outstanding)) <= space_wide);
    end
  end

  always_comb begin
    if (started && rst_n) begin
      assert (hand + signed'((CREDIT_W + 4)'(outstanding)) <= space_wide);
      if (tx_err[0].tclass == class_t'(0)) assert (!tx_err[0].over && !tx_err[0].under);
    end
  end
`endif

endmodule
