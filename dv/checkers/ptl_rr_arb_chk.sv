// Checker for ptl_rr_arb
module ptl_rr_arb_chk #(
    parameter  int unsigned N      = 4,
    localparam int unsigned WAIT_W = $clog2(N + 1)
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance,
    input logic [N-1:0] grant
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Grants
  grant_onehot :
  assert property ($onehot0(grant))
  else $error("ptl_rr_arb_chk: grant %b not one-hot", grant);

  grant_to_requester :
  assert property ((grant & ~req) == '0)
  else $error("ptl_rr_arb_chk: grant %b without request %b", grant, req);

  grant_when_requested :
  assert property ((req == '0) || (grant != '0))
  else $error("ptl_rr_arb_chk: request %b left without grant", req);

  // A waiting requester sees at most N-1 advances served to others
  for (genvar i = 0; i < N; i++) begin : gen_wait
    logic [WAIT_W-1:0] waited;

    always @(posedge clk) begin
      if (!rst_n) begin
        waited <= '0;
      end else if (!req[i] || (grant[i] && advance)) begin
        waited <= '0;
      end else if (advance && (grant != '0)) begin
        waited <= waited + 1'b1;
      end
    end

    wait_bounded :
    assert property (!req[i] || (waited < WAIT_W'(N - 1)) || grant[i])
    else $error("ptl_rr_arb_chk: requester %0d passed over %0d times", i, waited);
  end

endmodule
