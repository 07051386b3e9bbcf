// Formal properties of the SECDED encoder and decoder pair
module ptl_secded_prop #(
    parameter int unsigned DATA_W = 13,
    localparam int unsigned HAM_W  = (DATA_W <= 1) ? 2 :
                                     (DATA_W <= 4) ? 3 :
                                     (DATA_W <= 11) ? 4 :
                                     (DATA_W <= 26) ? 5 :
                                     (DATA_W <= 57) ? 6 :
                                     (DATA_W <= 120) ? 7 :
                                     (DATA_W <= 247) ? 8 : 9,
    localparam int unsigned CODE_W = DATA_W + HAM_W + 1
) (
    input logic [DATA_W-1:0] data,
    input logic [CODE_W-1:0] flip
);

  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] received;
  logic [DATA_W-1:0] decoded;
  logic              corrected;
  logic              fatal;

  ptl_secded_enc #(
      .DATA_W(DATA_W)
  ) encoder (
      .data(data),
      .code(code)
  );

  assign received = code ^ flip;

  ptl_secded_dec #(
      .DATA_W(DATA_W)
  ) decoder (
      .code     (received),
      .data     (decoded),
      .corrected(corrected),
      .fatal    (fatal)
  );

  // At most two flipped bits
  logic single;
  logic double;

  assign single = (flip != '0) && ((flip & (flip - 1'b1)) == '0);

  always_comb begin
    assume ((flip == '0) || single || ($countones(flip) == 2));
  end

  assign double = (flip != '0) && !single;

  always_comb begin
    if (flip == '0) begin
      assert (decoded == data);
      assert (!corrected);
      assert (!fatal);
    end
    if (single) begin
      assert (decoded == data);
      assert (corrected);
      assert (!fatal);
    end
    if (double) begin
      assert (fatal);
      assert (!corrected);
    end
  end

endmodule
