// Round-robin pick over priority levels, level 0 first. Each level keeps a
// pointer of its own that only its own grants move. With WAIT_LIMIT set, a
// level past the first FIXED_LEVELS that has requested through WAIT_LIMIT
// takes becomes due and goes ahead of the levels that are not, and due
// levels take turns among themselves, so no level is shut out while the
// fixed levels leave room. The fixed levels are never passed. A level in
// hold cannot win until it is due, and then only out of its due hold, and it
// keeps counting its wait meanwhile. After OVERDUE_LIMIT more takes it goes
// whatever its holds, so the holds stretch the wait bound by that much at
// most.
module ptl_ingress_pick #(
    parameter int unsigned N             = 19,
    parameter int unsigned LEVELS        = 3,
    parameter int unsigned FIXED_LEVELS  = LEVELS,
    parameter int unsigned WAIT_LIMIT    = 0,
    parameter int unsigned OVERDUE_LIMIT = 0
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [LEVELS-1:0][N-1:0] req,
    input  logic [LEVELS-1:0]        hold,
    input  logic [LEVELS-1:0]        hold_due,
    input  logic                     take,
    output logic [     N-1:0]        grant,
    output logic                     any
);

  localparam int unsigned WAIT_TOTAL = WAIT_LIMIT + OVERDUE_LIMIT;
  localparam int unsigned WAIT_W = (WAIT_TOTAL > 1) ? $clog2(WAIT_TOTAL + 1) : 1;
  localparam logic [LEVELS-1:0] FIXED_MASK = LEVELS'(((LEVELS + 1)'(1) << FIXED_LEVELS) - 1'b1);

  logic [LEVELS-1:0][N-1:0] level_grant;
  logic [LEVELS-1:0]        level_any;
  logic [LEVELS-1:0]        level_open;
  logic [LEVELS-1:0]        level_due;
  logic [LEVELS-1:0]        level_overdue;
  logic [LEVELS-1:0]        level_won;
  logic [LEVELS-1:0]        due_req;
  logic [LEVELS-1:0]        due_grant;

  always_comb begin
    for (int unsigned l = 0; l < LEVELS; l++) begin
      level_any[l] = |req[l];
    end
  end

  assign level_open = level_any & (~hold | (level_due & ~hold_due) | level_overdue);
  assign any        = |level_open;
  assign due_req    = level_open & level_due;

  // Winning level: fixed levels in order, then due levels in turn, then the
  // rest in order
  always_comb begin
    logic [LEVELS-1:0] candidates;
    if ((level_open & FIXED_MASK) != '0) begin
      candidates = level_open & FIXED_MASK;
    end else if (due_req != '0) begin
      candidates = due_grant;
    end else begin
      candidates = level_open;
    end
    level_won = candidates & (~candidates + 1'b1);
  end

  ptl_rr_arb #(
      .N(LEVELS)
  ) u_due_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (due_req),
      .advance(take && ((due_req & level_won) != '0)),
      .grant  (due_grant)
  );

  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    ptl_rr_arb #(
        .N(N)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (req[l]),
        .advance(take && level_won[l]),
        .grant  (level_grant[l])
    );

    // Takes of other levels while this one waits
    if ((l < FIXED_LEVELS) || (WAIT_LIMIT == 0)) begin : g_fixed
      assign level_due[l]     = 1'b0;
      assign level_overdue[l] = 1'b0;
    end else begin : g_wait
      logic [WAIT_W-1:0] waited;
      logic              due;
      logic              overdue;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          waited  <= '0;
          due     <= 1'b0;
          overdue <= 1'b0;
        end else if (!level_any[l] || (take && level_won[l])) begin
          waited  <= '0;
          due     <= 1'b0;
          overdue <= 1'b0;
        end else if (take && !overdue) begin
          waited <= waited + 1'b1;
          if (waited == WAIT_W'(WAIT_LIMIT - 1)) due <= 1'b1;
          if (waited == WAIT_W'(WAIT_TOTAL - 1)) overdue <= 1'b1;
        end
      end

      assign level_due[l]     = due;
      assign level_overdue[l] = overdue;
    end
  end

  always_comb begin
    grant = '0;
    for (int unsigned l = 0; l < LEVELS; l++) begin
      grant |= level_won[l] ? level_grant[l] : '0;
    end
  end

endmodule
