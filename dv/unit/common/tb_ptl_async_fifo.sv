// Asynchronous FIFO across fast, slow and nearly equal clocks
module tb;

  timeunit 1ns; timeprecision 1ps;

  logic [2:0] done;
  int         errors[3];

  tb_async_pair #(
      .WR_PERIOD(3.125ns),
      .RD_PERIOD(6.4ns)
  ) core_to_port (
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_async_pair #(
      .WR_PERIOD(6.4ns),
      .RD_PERIOD(3.125ns),
      .ADDR_W   (2)
  ) port_to_core (
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_async_pair #(
      .WR_PERIOD(6.4ns),
      .RD_PERIOD(6.40128ns),
      .ADDR_W   (4)
  ) port_to_port (
      .done  (done[2]),
      .errors(errors[2])
  );

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) begin
      $display("PASS tb_ptl_async_fifo");
    end else begin
      $error("%0d mismatches", total);
    end
    $finish;
  end

  initial begin
    #1ms;
    $fatal(1, "timeout");
  end

endmodule
