// Round-robin arbiter against a pointer model
module tb;

  localparam int unsigned N_SMALL = 5;
  localparam int unsigned N_LARGE = 19;
  localparam int unsigned CYCLES = 20000;

  logic               clk;
  logic               rst_n;
  logic [N_LARGE-1:0] req;
  logic               advance;
  logic [N_SMALL-1:0] grant_small;
  logic [N_LARGE-1:0] grant_large;
  int                 pointer_small;
  int                 pointer_large;
  int                 errors;
  int                 grants_large  [N_LARGE];

  ptl_rr_arb #(
      .N(N_SMALL)
  ) arb_small (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req[N_SMALL-1:0]),
      .advance(advance),
      .grant  (grant_small)
  );

  ptl_rr_arb #(
      .N(N_LARGE)
  ) arb_large (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(advance),
      .grant  (grant_large)
  );

  // First request at or after the pointer, cyclically
  function automatic int model_grant(input logic [N_LARGE-1:0] requests, input int n,
                                     input int pointer);
    for (int k = 0; k < n; k++) begin
      int index = (pointer + k) % n;
      if (requests[index]) return index;
    end
    return -1;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    int expect_small;
    int expect_large;
    errors = 0;
    pointer_small = 0;
    pointer_large = 0;
    rst_n = 1'b0;
    req = '0;
    advance = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      case (cycle / 5000)
        0: req = N_LARGE'({$urandom()});
        1: req = N_LARGE'(1) << $urandom_range(N_LARGE - 1);
        2: req = '1;
        default: req = N_LARGE'({$urandom()} & {$urandom()});
      endcase
      advance = ($urandom_range(3) != 0);
      #1;
      expect_small = model_grant(req, N_SMALL, pointer_small);
      expect_large = model_grant(req, N_LARGE, pointer_large);
      if (grant_small !== ((expect_small < 0) ? '0 : N_SMALL'(1) << expect_small)) begin
        errors++;
        $error("small grant %b for req %b, pointer %0d", grant_small, req[N_SMALL-1:0],
               pointer_small);
      end
      if (grant_large !== ((expect_large < 0) ? '0 : N_LARGE'(1) << expect_large)) begin
        errors++;
        $error("large grant %b for req %b, pointer %0d", grant_large, req, pointer_large);
      end
      if (advance && expect_small >= 0) pointer_small = (expect_small + 1) % N_SMALL;
      if (advance && expect_large >= 0) begin
        pointer_large = (expect_large + 1) % N_LARGE;
        grants_large[expect_large]++;
      end
    end

    // With every requester asking, each one gets its turn
    foreach (grants_large[i]) begin
      if (grants_large[i] < 100) begin
        errors++;
        $error("requester %0d granted only %0d times", i, grants_large[i]);
      end
    end
    if (errors == 0) begin
      $display("PASS tb_ptl_rr_arb");
    end
    $finish;
  end

endmodule
