// Round-robin pick over priority levels, level 0 first. Each level keeps a
// pointer of its own that only its own grants move. With WAIT_LIMIT set, a
// level past the first FIXED_LEVELS that has requested through WAIT_LIMIT
// takes of other levels goes ahead of every other such level at its next
// turn, so the levels below the fixed ones are never shut out.
module ptl_ingress_pick #(
    parameter int unsigned N            = 19,
    parameter int unsigned LEVELS       = 3,
    parameter int unsigned FIXED_LEVELS = LEVELS,
    parameter int unsigned WAIT_LIMIT   = 0
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [LEVELS-1:0][N-1:0] req,
    input  logic                     take,
    output logic [     N-1:0]        grant,
    output logic                     any
);

  localparam int unsigned WAIT_W = (WAIT_LIMIT > 1) ? $clog2(WAIT_LIMIT) : 1;

  logic [LEVELS-1:0][N-1:0] level_grant;
  logic [LEVELS-1:0]        level_any;
  logic [LEVELS-1:0]        level_due;
  logic [LEVELS-1:0]        level_won;

  // Winning level: fixed and due levels in order, then the rest in order
  always_comb begin
    logic [LEVELS-1:0] urgent;
    logic              urgent_any;
    logic              above;
    for (int unsigned l = 0; l < LEVELS; l++) begin
      level_any[l] = |req[l];
      urgent[l] = level_any[l] && ((l < FIXED_LEVELS) || level_due[l]);
    end
    urgent_any = |urgent;
    above = 1'b0;
    for (int unsigned l = 0; l < LEVELS; l++) begin
      level_won[l] = (urgent_any ? urgent[l] : level_any[l]) && !above;
      above = above || (urgent_any ? urgent[l] : level_any[l]);
    end
  end

  assign any = |level_any;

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
      assign level_due[l] = 1'b0;
    end else begin : g_wait
      logic [WAIT_W-1:0] waited;
      logic              due;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          waited <= '0;
          due    <= 1'b0;
        end else if (!level_any[l] || (take && level_won[l])) begin
          waited <= '0;
          due    <= 1'b0;
        end else if (take && !due) begin
          waited <= waited + 1'b1;
          due    <= (waited == WAIT_W'(WAIT_LIMIT - 1));
        end
      end

      assign level_due[l] = due;
    end
  end

  always_comb begin
    grant = '0;
    for (int unsigned l = 0; l < LEVELS; l++) begin
      grant |= level_won[l] ? level_grant[l] : '0;
    end
  end

endmodule
