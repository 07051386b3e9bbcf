// Level and reset synchronizers
module tb;

  logic       clk;
  logic       rst_n;
  logic [3:0] d;
  logic [3:0] q2;
  logic [3:0] q3;
  logic       rst_n_in;
  logic       rst_n_out;
  logic [3:0] history   [$];
  int         errors;

  ptl_sync #(
      .WIDTH(4)
  ) sync_2 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (d),
      .q    (q2)
  );

  ptl_sync #(
      .WIDTH (4),
      .STAGES(3)
  ) sync_3 (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (d),
      .q    (q3)
  );

  ptl_rst_sync rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    errors = 0;
    rst_n = 1'b0;
    rst_n_in = 1'b0;
    d = '0;
    #1;
    if (q2 !== '0 || q3 !== '0 || rst_n_out !== 1'b0) begin
      errors++;
      $error("outputs not cleared by reset");
    end
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // Level delay of two and three edges
    for (int i = 0; i < 200; i++) begin
      @(negedge clk);
      if (history.size() >= 2 && q2 !== history[history.size()-2]) begin
        errors++;
        $error("2-stage q %h, expected %h", q2, history[history.size()-2]);
      end
      if (history.size() >= 3 && q3 !== history[history.size()-3]) begin
        errors++;
        $error("3-stage q %h, expected %h", q3, history[history.size()-3]);
      end
      d = 4'($urandom());
      history.push_back(d);
    end

    // Asynchronous clear
    #2 rst_n = 1'b0;
    #1;
    if (q2 !== '0 || q3 !== '0) begin
      errors++;
      $error("sync output not cleared at once by reset");
    end

    // Reset release after exactly two edges, assertion without a clock
    for (int trial = 0; trial < 4; trial++) begin
      @(negedge clk);
      rst_n_in = 1'b1;
      @(posedge clk);
      #1;
      if (rst_n_out !== 1'b0) begin
        errors++;
        $error("reset released after one edge");
      end
      @(posedge clk);
      #1;
      if (rst_n_out !== 1'b1) begin
        errors++;
        $error("reset not released after two edges");
      end
      #2 rst_n_in = 1'b0;
      #0.5;
      if (rst_n_out !== 1'b0) begin
        errors++;
        $error("reset not asserted at once");
      end
    end

    if (errors == 0) begin
      $display("PASS tb_ptl_sync");
    end
    $finish;
  end

endmodule
