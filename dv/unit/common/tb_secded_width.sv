// SECDED encoder and decoder at one data width
module tb_secded_width #(
    parameter int unsigned DATA_W  = 64,
    parameter int unsigned CHECK_W = 8,
    parameter int unsigned TRIALS  = 400
) (
    output logic done,
    output int   errors
);

  localparam int unsigned CODE_W = DATA_W + CHECK_W;

  logic [DATA_W-1:0] data;
  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] flipped;
  logic [DATA_W-1:0] data_out;
  logic              corrected;
  logic              fatal;

  ptl_secded_enc #(
      .DATA_W(DATA_W)
  ) enc (
      .data(data),
      .code(code)
  );

  ptl_secded_dec #(
      .DATA_W(DATA_W)
  ) dec (
      .code     (flipped),
      .data     (data_out),
      .corrected(corrected),
      .fatal    (fatal)
  );

  task automatic expect_result(input string what, input logic want_data, input logic want_corrected,
                               input logic want_fatal);
    if ((want_data && data_out !== data) || corrected !== want_corrected || fatal !== want_fatal)
    begin
      errors++;
      $error("width %0d %s: data %h out %h corrected %b fatal %b", DATA_W, what, data, data_out,
             corrected, fatal);
    end
  endtask

  initial begin
    int first;
    int second;
    done   = 1'b0;
    errors = 0;
    #1;
    if ($bits(code) != CODE_W) begin
      errors++;
      $error("width %0d: code is %0d bits, expected %0d", DATA_W, $bits(code), CODE_W);
    end

    for (int trial = 0; trial < TRIALS; trial++) begin
      data = DATA_W'({$urandom(), $urandom(), $urandom()});
      if (trial == 0) data = '0;
      if (trial == 1) data = '1;
      #1;
      if (code[DATA_W-1:0] !== data) begin
        errors++;
        $error("width %0d: code does not carry the data in its low bits", DATA_W);
      end

      // Clean word
      flipped = code;
      #1;
      expect_result("clean", 1'b1, 1'b0, 1'b0);

      // Every single flip
      for (int bit_index = 0; bit_index < CODE_W; bit_index++) begin
        flipped = code;
        flipped[bit_index] = ~flipped[bit_index];
        #1;
        expect_result("single", 1'b1, 1'b1, 1'b0);
      end

      // Random double flips
      for (int pair = 0; pair < 16; pair++) begin
        first  = $urandom_range(CODE_W - 1);
        second = $urandom_range(CODE_W - 2);
        if (second >= first) second++;
        flipped = code;
        flipped[first] = ~flipped[first];
        flipped[second] = ~flipped[second];
        #1;
        expect_result("double", 1'b0, 1'b0, 1'b1);
      end
    end
    done = 1'b1;
  end

endmodule
