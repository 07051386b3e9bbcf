// Reset synchronizer, asynchronous assertion and synchronous release
module ptl_rst_sync (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  // The last stage drives asynchronous resets, as a reset synchronizer must
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] stage;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      stage <= '0;
    end else begin
      stage <= {stage[0], 1'b1};
    end
  end

  assign rst_n_out = stage[1];

endmodule
