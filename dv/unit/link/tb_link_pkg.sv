// Reference CRCs and symbol builders for the link testbenches
package tb_link_pkg;
  import ptl_pkg::*;

  typedef logic [7:0] byte_q_t[$];
  typedef logic [17:0] symbol_q_t[$];

  function automatic logic [31:0] ref_crc32_byte(input logic [31:0] state, input logic [7:0] data);
    logic [31:0] crc;
    crc = state ^ {24'd0, data};
    for (int i = 0; i < 8; i++) begin
      crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return crc;
  endfunction

  function automatic logic [15:0] ref_crc16_byte(input logic [15:0] state, input logic [7:0] data);
    logic [15:0] crc;
    crc = state ^ {data, 8'd0};
    for (int i = 0; i < 8; i++) begin
      crc = crc[15] ? (crc << 1) ^ 16'h1021 : crc << 1;
    end
    return crc;
  endfunction

  function automatic logic [31:0] link_crc(input byte_q_t body, input logic [7:0] terminator);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (body[i]) crc = ref_crc32_byte(crc, body[i]);
    crc = ref_crc32_byte(crc, terminator);
    return ~crc;
  endfunction

  function automatic logic [15:0] block_check(input link_cb_t block);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int i = 3; i >= 0; i--) begin
      crc = ref_crc16_byte(crc, block[8*i+:8]);
    end
    return crc;
  endfunction

  // Symbols are {k[1:0], data[15:0]}
  function automatic logic [17:0] k_word(input logic [7:0] code);
    return {2'b11, code, code};
  endfunction

  function automatic symbol_q_t frame_symbols(input link_hdr_t hdr, input byte_q_t payload,
                                              input logic [7:0] terminator, input bit bad_crc);
    byte_q_t body;
    byte_q_t bytes;
    logic [31:0] crc;
    symbol_q_t symbols;
    for (int i = 3; i >= 0; i--) body.push_back(hdr[8*i+:8]);
    foreach (payload[i]) body.push_back(payload[i]);
    crc = link_crc(body, terminator);
    if (bad_crc) crc ^= 32'h0000_0100;
    bytes = body;
    for (int i = 0; i < 4; i++) bytes.push_back(crc[8*i+:8]);
    symbols.push_back(k_word(K_SLF));
    for (int i = 0; i + 1 < bytes.size(); i += 2) begin
      symbols.push_back({2'b00, bytes[i+1], bytes[i]});
    end
    if (bytes.size() % 2 == 1) begin
      symbols.push_back({2'b10, terminator, bytes[bytes.size()-1]});
    end else begin
      symbols.push_back({2'b11, K_IDLE, terminator});
    end
    return symbols;
  endfunction

  function automatic symbol_q_t block_symbols(input link_cb_t block, input bit bad_check);
    logic [15:0] check;
    symbol_q_t symbols;
    check = block_check(block);
    if (bad_check) check ^= 16'h0001;
    symbols.push_back(k_word(K_SCB));
    symbols.push_back({2'b00, block[23:16], block[31:24]});
    symbols.push_back({2'b00, block[7:0], block[15:8]});
    symbols.push_back({2'b00, check[7:0], check[15:8]});
    return symbols;
  endfunction

endpackage
