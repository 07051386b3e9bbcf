// Checker for ptl_secded_enc, decoding every code it makes
module ptl_secded_chk #(
    parameter  int unsigned DATA_W = 64,
    parameter  int unsigned CODE_W = 72,
    localparam int unsigned PICK_W = $clog2(CODE_W)
) (
    input logic [DATA_W-1:0] data,
    input logic [CODE_W-1:0] code
);

  // Flip positions picked from the data, so that random traffic visits them all
  logic [PICK_W-1:0] first;
  logic [PICK_W-1:0] second;
  logic [CODE_W-1:0] single_flip;
  logic [CODE_W-1:0] double_flip;

  always_comb begin
    first               = PICK_W'(32'(data) % CODE_W);
    second              = PICK_W'((32'(first) + 1 + 32'(data >> PICK_W) % (CODE_W - 1)) % CODE_W);
    single_flip         = '0;
    double_flip         = '0;
    single_flip[first]  = 1'b1;
    double_flip[first]  = 1'b1;
    double_flip[second] = 1'b1;
  end

  logic [DATA_W-1:0] clean_data;
  logic              clean_corrected;
  logic              clean_fatal;
  logic [DATA_W-1:0] single_data;
  logic              single_corrected;
  logic              single_fatal;
  logic [DATA_W-1:0] double_data;
  logic              double_corrected;
  logic              double_fatal;

  ptl_secded_dec #(
      .DATA_W(DATA_W)
  ) clean_dec (
      .code     (code),
      .data     (clean_data),
      .corrected(clean_corrected),
      .fatal    (clean_fatal)
  );

  ptl_secded_dec #(
      .DATA_W(DATA_W)
  ) single_dec (
      .code     (code ^ single_flip),
      .data     (single_data),
      .corrected(single_corrected),
      .fatal    (single_fatal)
  );

  ptl_secded_dec #(
      .DATA_W(DATA_W)
  ) double_dec (
      .code     (code ^ double_flip),
      .data     (double_data),
      .corrected(double_corrected),
      .fatal    (double_fatal)
  );

  // Deferred, because the decoders settle in the same time step as the data
  always_comb begin
    if (!$isunknown(data)) begin
      clean_check :
      assert final (clean_data == data && !clean_corrected && !clean_fatal)
      else $error("ptl_secded_chk: clean code %h not passed clean", code);

      single_check :
      assert final (single_data == data && single_corrected && !single_fatal)
      else $error("ptl_secded_chk: flip of bit %0d in %h not corrected", first, code);

      double_check :
      assert final (double_fatal && !double_corrected)
      else $error("ptl_secded_chk: flips of bits %0d and %0d in %h not fatal", first, second, code);
    end
  end

endmodule
