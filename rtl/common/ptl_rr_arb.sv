// Round-robin arbiter. The grant is the first request at or after the
// priority pointer, and advance moves the pointer past the granted requester.
module ptl_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    input  logic         advance,
    output logic [N-1:0] grant
);

  // Requesters above the last one served
  logic [N-1:0] upper_mask;
  logic [N-1:0] upper_req;
  logic [N-1:0] upper_grant;
  logic [N-1:0] lower_grant;

  assign upper_req   = req & upper_mask;
  assign upper_grant = upper_req & (~upper_req + 1'b1);
  assign lower_grant = req & (~req + 1'b1);
  assign grant       = (upper_req != '0) ? upper_grant : lower_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_mask <= '0;
    end else if (advance && (grant != '0)) begin
      upper_mask <= ~(grant | (grant - 1'b1));
    end
  end

endmodule
