// SECDED decoder for ptl_secded_enc codes. A single flipped bit anywhere in
// the code is corrected and flagged, and two flipped bits raise fatal with the
// data passed through uncorrected.
module ptl_secded_dec #(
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
    input  logic [CODE_W-1:0] code,
    output logic [DATA_W-1:0] data,
    output logic              corrected,
    output logic              fatal
);

  typedef logic [HAM_W-1:0][DATA_W-1:0] mask_t;
  typedef logic [DATA_W-1:0][HAM_W-1:0] position_t;

  function automatic position_t data_positions();
    position_t   positions;
    int unsigned position;
    position = 3;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      while ((position & (position - 1)) == 0) begin
        position++;
      end
      positions[i] = HAM_W'(position);
      position++;
    end
    return positions;
  endfunction

  function automatic mask_t check_masks(input position_t positions);
    mask_t masks;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      for (int unsigned j = 0; j < HAM_W; j++) begin
        masks[j][i] = positions[i][j];
      end
    end
    return masks;
  endfunction

  localparam position_t POSITIONS = data_positions();
  localparam mask_t MASKS = check_masks(POSITIONS);
  localparam int unsigned LAST_POSITION = DATA_W + HAM_W;

  logic [DATA_W-1:0] data_in;
  logic [ HAM_W-1:0] hamming_in;
  logic [ HAM_W-1:0] syndrome;
  logic              parity_error;
  logic              position_valid;

  assign data_in    = code[DATA_W-1:0];
  assign hamming_in = code[DATA_W+:HAM_W];

  always_comb begin
    for (int unsigned j = 0; j < HAM_W; j++) begin
      syndrome[j] = hamming_in[j] ^ (^(data_in & MASKS[j]));
    end
  end

  // Overall parity covers every code bit, so it is odd for one flip
  assign parity_error   = ^code;

  // A syndrome past the last position can only come from three or more flips
  assign position_valid = (32'(syndrome) <= LAST_POSITION);

  always_comb begin
    for (int unsigned i = 0; i < DATA_W; i++) begin
      data[i] = data_in[i] ^ (parity_error && (syndrome == POSITIONS[i]));
    end
  end

  assign corrected = parity_error && position_valid;
  assign fatal     = (!parity_error && (syndrome != '0)) || (parity_error && !position_valid);

endmodule
