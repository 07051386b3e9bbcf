// One direction of an XGMII cable between two uplinks, with a cut and bit errors
`timescale 1ns / 1ps

module ptl_tb_xgmii_channel
  import ptl_tb_pkg::*;
#(
    parameter int unsigned CHANNEL  = 0,
    parameter int unsigned CHANNELS = 1
) (
    input  logic               clk,
    input  bit                 cut,
    input  int unsigned        error_ppm,
    input  logic        [63:0] txd,
    input  logic        [ 7:0] txc,
    output logic        [63:0] rxd,
    output logic        [ 7:0] rxc
);

  localparam logic [63:0] LOCAL_FAULT = 64'h0100_009C_0100_009C;
  localparam int KEY_BYTES = 22;

  // Frames damaged on the way, for the receiver's FCS counter
  int unsigned frames_corrupted = 0;
  longint unsigned data_bits = 0;
  bit in_frame = 0;
  bit frame_hit = 0;
  int preamble_left = 0;
  bytes_t header;

  // Errors follow the data bits that pass, one every 1e6 / error_ppm bits,
  // and not the testbench's shared random sequence. Which process draws from
  // that sequence first differs between simulators, so drawn errors could
  // hit no frame in one simulator and several in another. The first error of
  // channel c comes after (c + 1) / (CHANNELS + 1) of an interval, so the
  // channels of a ring take their errors at evenly spread points. The
  // channel's own generator only picks the bit.
  longint unsigned rng_state;
  longint unsigned bits_since_error;
  bit schedule_started = 0;

  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[47:16];
  endfunction

  initial begin
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(CHANNEL + 1) * 64'hBF58_476D_1CE4_E5B9);
    rxd = {8{8'h07}};
    rxc = 8'hFF;
  end

  // Both copies of an R-tagged frame carry the same addresses, VLAN tag and
  // R-tag. An error due in a copy whose twin was already damaged on another
  // channel waits for the next frame, because losing both copies would lose
  // the frame on any ring.
  function automatic bit may_damage();
    string key;
    int    offset;
    offset = header[12] == 8'h81 && header[13] == 8'h00 ? 16 : 12;
    if ({header[offset], header[offset+1]} != rtag_ethertype) return 1;
    key = "";
    foreach (header[i]) key = {key, $sformatf("%02x", header[i])};
    if (ring_copy_damaged.exists(key)) return 0;
    ring_copy_damaged[key] = 1;
    return 1;
  endfunction

  // Bit errors go only into columns of pure data, so a damaged frame always
  // ends as an FCS error and never as a framing error.
  always @(posedge clk) begin
    logic [63:0] data;
    longint unsigned interval;
    data = txd;
    for (int lane = 0; lane < 8; lane++) begin
      if (txc[lane] && txd[8*lane+:8] == 8'hFB) begin
        in_frame = 1;
        frame_hit = 0;
        preamble_left = 7;
        header.delete();
      end else if (!txc[lane] && in_frame) begin
        if (preamble_left != 0) preamble_left--;
        else if (header.size() < KEY_BYTES) header.push_back(txd[8*lane+:8]);
      end
      if (txc[lane] && txd[8*lane+:8] == 8'hFD) in_frame = 0;
    end
    if (!cut && txc == 8'h00 && in_frame) data_bits += 64;
    if (!cut && error_ppm != 0 && txc == 8'h00 && in_frame) begin
      interval = 1_000_000 / error_ppm;
      if (!schedule_started) begin
        bits_since_error = interval - interval * (CHANNEL + 1) / (CHANNELS + 1);
        schedule_started = 1;
      end
      bits_since_error += 64;
      // A second error due in the same frame waits for the next one, so
      // every error is one FCS drop at the receiver
      if (bits_since_error >= interval && !frame_hit && header.size() == KEY_BYTES) begin
        frame_hit = 1;
        if (may_damage()) begin
          bits_since_error -= interval;
          data[next_random()%64] ^= 1'b1;
          frames_corrupted++;
        end
      end
    end
    if (cut) begin
      rxd <= LOCAL_FAULT;
      rxc <= 8'h11;
    end else begin
      rxd <= data;
      rxc <= txc;
    end
  end

endmodule
