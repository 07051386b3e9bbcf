// SECDED at the data widths in use
module tb;

  localparam int NUM_WIDTHS = 6;

  logic [NUM_WIDTHS-1:0] done;
  int                    errors[NUM_WIDTHS];

  tb_secded_width #(
      .DATA_W (64),
      .CHECK_W(8)
  ) width_64 (
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_secded_width #(
      .DATA_W (32),
      .CHECK_W(7)
  ) width_32 (
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_secded_width #(
      .DATA_W (26),
      .CHECK_W(6)
  ) width_26 (
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_secded_width #(
      .DATA_W (16),
      .CHECK_W(6)
  ) width_16 (
      .done  (done[3]),
      .errors(errors[3])
  );

  tb_secded_width #(
      .DATA_W (13),
      .CHECK_W(6)
  ) width_13 (
      .done  (done[4]),
      .errors(errors[4])
  );

  tb_secded_width #(
      .DATA_W (4),
      .CHECK_W(4)
  ) width_4 (
      .done  (done[5]),
      .errors(errors[5])
  );

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) begin
      $display("PASS tb_ptl_secded");
    end else begin
      $error("%0d mismatches", total);
    end
    $finish;
  end

endmodule
