// Formal properties of ptl_rr_arb
module ptl_rr_arb_prop #(
    parameter  int unsigned N       = 4,
    localparam int unsigned INDEX_W = $clog2(N),
    localparam int unsigned WAIT_W  = $clog2(N + 1)
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance
);

  logic [N-1:0] grant;

  ptl_rr_arb #(
      .N(N)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(advance),
      .grant  (grant)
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

  // Watched requester, fixed but arbitrary
  logic [INDEX_W-1:0] watched;

  always_ff @(posedge clk) begin
    watched <= watched;
  end

  always_comb begin
    assume (32'(watched) < N);
  end

  // Advances served to others while the watched request waits
  logic [WAIT_W-1:0] waited;
  logic              served;

  assign served = grant[watched] && advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited <= '0;
    end else if (!req[watched] || served) begin
      waited <= '0;
    end else if (advance && grant != '0) begin
      waited <= waited + 1'b1;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      assert ((grant & (grant - 1'b1)) == '0);
      assert ((grant & ~req) == '0);
      assert ((req == '0) || (grant != '0));
      assert (waited <= WAIT_W'(N - 1));
      if (req[watched] && waited == WAIT_W'(N - 1)) assert (grant[watched]);
    end
  end

endmodule
