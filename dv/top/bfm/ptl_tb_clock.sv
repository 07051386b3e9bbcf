// Free-running clock with a frequency offset in ppm and a start phase
`timescale 1ns / 1ps

module ptl_tb_clock #(
    parameter longint PERIOD_FS = 6_400_000
) (
    input  int   ppm,
    input  int   phase_ps,
    output logic clk
);

  // Edges are placed from a femtosecond accumulator so that the average
  // period keeps its offset exactly, although each delay rounds to 1 ps.
  longint edge_fs;
  longint now_ps;
  longint next_ps;
  longint half_fs;

  initial begin
    clk = 1'b0;
    // Settings are read after the testbench has set them at time zero
    #0.001;
    #(real'(phase_ps) * 0.001);
    now_ps  = phase_ps + 1;
    edge_fs = 1000 * now_ps;
    forever begin
      half_fs = PERIOD_FS / 2 + (PERIOD_FS / 2) * ppm / 1_000_000;
      edge_fs += half_fs;
      next_ps = edge_fs / 1000;
      #(real'(next_ps - now_ps) * 0.001);
      now_ps = next_ps;
      clk = ~clk;
    end
  end

endmodule
