// Formal properties of ptl_ingress_pick with one fixed level, a wait limit and holds
module ptl_ingress_pick_prop #(
    parameter  int unsigned N             = 4,
    parameter  int unsigned LEVELS        = 4,
    parameter  int unsigned FIXED_LEVELS  = 1,
    parameter  int unsigned WAIT_LIMIT    = 3,
    parameter  int unsigned OVERDUE_LIMIT = 2,
    localparam int unsigned LEVEL_W       = $clog2(LEVELS),
    localparam int unsigned BOUND         = WAIT_LIMIT + OVERDUE_LIMIT + LEVELS - FIXED_LEVELS - 1,
    localparam int unsigned COUNT_W       = $clog2(BOUND + 2)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [LEVELS-1:0][N-1:0] req,
    input logic [LEVELS-1:0]        hold,
    input logic [LEVELS-1:0]        hold_due,
    input logic                     take
);

  logic [N-1:0] grant;
  logic         any;

  ptl_ingress_pick #(
      .N            (N),
      .LEVELS       (LEVELS),
      .FIXED_LEVELS (FIXED_LEVELS),
      .WAIT_LIMIT   (WAIT_LIMIT),
      .OVERDUE_LIMIT(OVERDUE_LIMIT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .req(req),
      .hold(hold),
      .hold_due(hold_due),
      .take(take),
      .grant(grant),
      .any(any)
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

  // Levels hold disjoint requesters, as in the ingress picks, and the fixed
  // levels are never held. Requests of a level in hold may win only once the
  // level is due and out of its due hold, or overdue.
  logic [N-1:0] req_all;
  logic [N-1:0] req_open;

  always_comb begin
    req_all  = '0;
    req_open = '0;
    for (int unsigned l = 0; l < LEVELS; l++) begin
      assume ((req_all & req[l]) == '0);
      if (l < FIXED_LEVELS) assume (!hold[l] && !hold_due[l]);
      req_all |= req[l];
      if (!hold[l] || (dut.level_due[l] && !hold_due[l]) || dut.level_overdue[l])
        req_open |= req[l];
    end
  end

  // Watched level past the fixed ones, fixed but arbitrary
  logic [LEVEL_W-1:0] watched;

  always_ff @(posedge clk) begin
    watched <= watched;
  end

  always_comb begin
    assume (32'(watched) >= FIXED_LEVELS && 32'(watched) < LEVELS);
  end

  logic fixed_idle;
  logic watched_req;
  logic served;

  always_comb begin
    fixed_idle = 1'b1;
    for (int unsigned l = 0; l < FIXED_LEVELS; l++) fixed_idle &= (req[l] == '0);
  end

  assign watched_req = req[watched] != '0;
  assign served = (grant & req[watched]) != '0;

  // Takes to other levels below the fixed ones while the watched level
  // requests, held or not. Takes of the fixed levels may come in any number
  // between them.
  logic [COUNT_W-1:0] waited;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited <= '0;
    end else if (!watched_req || served) begin
      waited <= '0;
    end else if (take && fixed_idle) begin
      waited <= waited + 1'b1;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      assert ((grant & (grant - 1'b1)) == '0);
      assert ((grant & ~req_open) == '0);
      assert (any == (req_open != '0));
      assert ((req_open == '0) || (grant != '0));
      if (req[0] != '0) assert ((grant & ~req[0]) == '0);
      assert (waited <= COUNT_W'(BOUND));
      if (fixed_idle && watched_req && waited == COUNT_W'(BOUND)) assert (served);
    end
  end

endmodule
