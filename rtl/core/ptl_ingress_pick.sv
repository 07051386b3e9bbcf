// Round-robin pick over priority levels, level 0 first. Each level keeps a
// pointer of its own that only its own grants move.
module ptl_ingress_pick #(
    parameter int unsigned N      = 19,
    parameter int unsigned LEVELS = 3
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [LEVELS-1:0][N-1:0] req,
    input  logic                     take,
    output logic [     N-1:0]        grant,
    output logic                     any
);

  logic [LEVELS-1:0][N-1:0] level_grant;
  logic [LEVELS-1:0]        level_any;
  logic [LEVELS-1:0]        level_won;

  // Winning level
  always_comb begin
    logic above;
    above = 1'b0;
    for (int unsigned l = 0; l < LEVELS; l++) begin
      level_any[l] = |req[l];
      level_won[l] = level_any[l] && !above;
      above = above || level_any[l];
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
  end

  always_comb begin
    grant = '0;
    for (int unsigned l = 0; l < LEVELS; l++) begin
      grant |= level_won[l] ? level_grant[l] : '0;
    end
  end

endmodule
