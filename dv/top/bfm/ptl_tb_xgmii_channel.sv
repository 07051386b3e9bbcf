// One direction of an XGMII cable between two uplinks, with a cut and bit errors
`timescale 1ns / 1ps

module ptl_tb_xgmii_channel
  import ptl_tb_pkg::*;
(
    input  logic               clk,
    input  bit                 cut,
    input  int unsigned        flip_ppm,
    input  logic        [63:0] txd,
    input  logic        [ 7:0] txc,
    output logic        [63:0] rxd,
    output logic        [ 7:0] rxc
);

  localparam logic [63:0] LOCAL_FAULT = 64'h0100_009C_0100_009C;

  // Frames damaged on the way, for the receiver's FCS counter
  int unsigned frames_corrupted = 0;
  bit          in_frame = 0;
  bit          frame_hit = 0;

  initial begin
    rxd = {8{8'h07}};
    rxc = 8'hFF;
  end

  // Bit errors go only into columns of pure data, so a damaged frame always
  // ends as an FCS error and never as a framing error.
  always @(posedge clk) begin
    logic [63:0] data;
    data = txd;
    for (int lane = 0; lane < 8; lane++) begin
      if (txc[lane] && txd[8*lane+:8] == 8'hFB) begin
        in_frame  = 1;
        frame_hit = 0;
      end
      if (txc[lane] && txd[8*lane+:8] == 8'hFD) in_frame = 0;
    end
    if (!cut && flip_ppm != 0 && txc == 8'h00 && in_frame && !frame_hit && rand_ppm(flip_ppm)) begin
      data[rand32()%64] ^= 1'b1;
      frame_hit = 1;
      frames_corrupted++;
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
