// Three-level round-robin pick: express network, other network, host
module ptl_ingress_pick #(
    parameter int unsigned N = 19
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req_high,
    input  logic [N-1:0] req_mid,
    input  logic [N-1:0] req_low,
    input  logic         take,
    output logic [N-1:0] grant,
    output logic         any
);

  logic [N-1:0] grant_high;
  logic [N-1:0] grant_mid;
  logic [N-1:0] grant_low;
  logic         high_any;
  logic         mid_any;
  logic         low_any;

  assign high_any = |req_high;
  assign mid_any  = |req_mid;
  assign low_any  = |req_low;
  assign any      = high_any || mid_any || low_any;

  ptl_rr_arb #(
      .N(N)
  ) u_high (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req_high),
      .advance(take && high_any),
      .grant  (grant_high)
  );

  ptl_rr_arb #(
      .N(N)
  ) u_mid (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req_mid),
      .advance(take && !high_any && mid_any),
      .grant  (grant_mid)
  );

  ptl_rr_arb #(
      .N(N)
  ) u_low (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req_low),
      .advance(take && !high_any && !mid_any),
      .grant  (grant_low)
  );

  assign grant = high_any ? grant_high : (mid_any ? grant_mid : grant_low);

endmodule
