// SECDED encoder, extended Hamming code with the overall parity on top
module ptl_secded_enc #(
    parameter int unsigned DATA_W = 64,
    localparam int unsigned HAM_W = (DATA_W <= 1) ? 2 :
                                    (DATA_W <= 4) ? 3 :
                                    (DATA_W <= 11) ? 4 :
                                    (DATA_W <= 26) ? 5 :
                                    (DATA_W <= 57) ? 6 :
                                    (DATA_W <= 120) ? 7 :
                                    (DATA_W <= 247) ? 8 : 9,
    localparam int unsigned CHECK_W = HAM_W + 1,
    localparam int unsigned CODE_W = DATA_W + CHECK_W
) (
    input  logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] code
);

  typedef logic [HAM_W-1:0][DATA_W-1:0] mask_t;

  // Data bit i sits at the i-th codeword position that is not a power of two
  function automatic mask_t check_masks();
    mask_t       masks;
    int unsigned position;
    masks    = '0;
    position = 3;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      while ((position & (position - 1)) == 0) begin
        position++;
      end
      for (int unsigned j = 0; j < HAM_W; j++) begin
        masks[j][i] = position[j];
      end
      position++;
    end
    return masks;
  endfunction

  localparam mask_t MASKS = check_masks();

  logic [HAM_W-1:0] hamming;

  always_comb begin
    for (int unsigned j = 0; j < HAM_W; j++) begin
      hamming[j] = ^(data & MASKS[j]);
    end
  end

  assign code = {(^data) ^ (^hamming), hamming, data};

endmodule
