// Parallel CRC-16/CCITT-FALSE (polynomial 0x1021, most significant bit
// first) over up to BYTES bytes, byte 0 in data[7:0] first. Start from
// 16'hFFFF. Each byte count has its own XOR tree per output bit.
module ptl_crc16 #(
    parameter int unsigned BYTES = 2,
    localparam int unsigned NBYTES_W = $unsigned($clog2(BYTES + 1))
) (
    input  logic [        15:0] crc_in,
    input  logic [ 8*BYTES-1:0] data,
    input  logic [NBYTES_W-1:0] nbytes,
    output logic [        15:0] crc_out
);

  localparam logic [15:0] POLY = 16'h1021;
  localparam int unsigned IN_W = 16 + 8 * BYTES;

  typedef logic [15:0][IN_W-1:0] matrix_t;

  // Terms of each state bit after count bytes, over {data, crc_in}
  function automatic matrix_t crc_matrix(input int unsigned count);
    matrix_t            state;
    logic    [IN_W-1:0] feedback;
    for (int unsigned j = 0; j < 16; j++) begin
      state[j]    = '0;
      state[j][j] = 1'b1;
    end
    for (int unsigned n = 0; n < count; n++) begin
      for (int unsigned t = 0; t < 8; t++) begin
        feedback = state[15];
        feedback[16+8*n+7-t] = ~feedback[16+8*n+7-t];
        for (int unsigned j = 15; j > 0; j--) begin
          state[j] = state[j-1] ^ (POLY[j] ? feedback : '0);
        end
        state[0] = POLY[0] ? feedback : '0;
      end
    end
    return state;
  endfunction

  logic [IN_W-1:0] terms;
  logic [BYTES:0][15:0] result;

  assign terms     = {data, crc_in};
  assign result[0] = crc_in;

  for (genvar k = 1; k <= BYTES; k++) begin : g_count
    localparam matrix_t MATRIX = crc_matrix(k);
    for (genvar j = 0; j < 16; j++) begin : g_bit
      assign result[k][j] = ^(terms & MATRIX[j]);
    end
  end

  always_comb begin
    crc_out = crc_in;
    for (int unsigned k = 1; k <= BYTES; k++) begin
      if (nbytes == NBYTES_W'(k)) begin
        crc_out = result[k];
      end
    end
  end

endmodule
