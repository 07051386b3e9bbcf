// Parallel Ethernet CRC-32 over up to BYTES bytes, byte 0 in data[7:0] first.
// The state is kept uninverted: start from all ones and send its complement
// low byte first. Every output bit of every byte count is one XOR tree whose
// terms are worked out at elaboration, and nbytes picks among them.
module ptl_crc32 #(
    parameter int unsigned BYTES = 8,
    localparam int unsigned NBYTES_W = $unsigned($clog2(BYTES + 1))
) (
    input  logic [        31:0] crc_in,
    input  logic [ 8*BYTES-1:0] data,
    input  logic [NBYTES_W-1:0] nbytes,
    output logic [        31:0] crc_out
);

  localparam logic [31:0] POLY = 32'hEDB8_8320;
  localparam int unsigned IN_W = 32 + 8 * BYTES;

  typedef logic [31:0][IN_W-1:0] matrix_t;

  // Terms of each state bit after count bytes, over {data, crc_in}
  function automatic matrix_t crc_matrix(input int unsigned count);
    matrix_t            state;
    logic    [IN_W-1:0] feedback;
    for (int unsigned j = 0; j < 32; j++) begin
      state[j]    = '0;
      state[j][j] = 1'b1;
    end
    for (int unsigned b = 0; b < 8 * count; b++) begin
      feedback = state[0];
      feedback[32+b] = ~feedback[32+b];
      for (int unsigned j = 0; j < 31; j++) begin
        state[j] = state[j+1] ^ (POLY[j] ? feedback : '0);
      end
      state[31] = POLY[31] ? feedback : '0;
    end
    return state;
  endfunction

  logic [IN_W-1:0] terms;
  logic [BYTES:0][31:0] result;

  assign terms     = {data, crc_in};
  assign result[0] = crc_in;

  for (genvar k = 1; k <= BYTES; k++) begin : g_count
    localparam matrix_t MATRIX = crc_matrix(k);
    for (genvar j = 0; j < 32; j++) begin : g_bit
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
