// Synchronous FIFO at several depths
module tb;

  logic [2:0] done;
  int         errors[3];

  tb_fifo_depth #(
      .DEPTH(4)
  ) depth_4 (
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_fifo_depth #(
      .DEPTH(5)
  ) depth_5 (
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_fifo_depth #(
      .DEPTH(1)
  ) depth_1 (
      .done  (done[2]),
      .errors(errors[2])
  );

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) begin
      $display("PASS tb_ptl_fifo");
    end else begin
      $error("%0d mismatches", total);
    end
    $finish;
  end

endmodule
