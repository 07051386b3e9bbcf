// RAM wrappers at the buffer manager's and tables' shapes, macro branch included
module tb;

  logic clk;
  int   errors_total;

  // Cell bank, descriptor, link and free lists, owner, frame state, FDB sets,
  // VLAN, replay, counters, and two shapes whose depth is no power of two
  localparam int unsigned NUM_SHAPES = 11;
  localparam int unsigned SHAPE_DEPTH[NUM_SHAPES] = '{
      8192,
      8192,
      8192,
      8192,
      8192,
      1024,
      4096,
      512,
      1024,
      300,
      96
  };
  localparam int unsigned SHAPE_WIDTH[NUM_SHAPES] = '{
      307,
      144,
      19,
      24,
      29,
      352,
      12,
      72,
      64,
      20,
      64
  };
  localparam bit SHAPE_1RW[NUM_SHAPES] = '{1, 1, 1, 0, 0, 1, 1, 1, 0, 1, 1};
  localparam bit SHAPE_1R1W[NUM_SHAPES] = '{0, 0, 1, 1, 1, 0, 1, 0, 1, 1, 1};

  logic [NUM_SHAPES-1:0] done;
  int                    errors[NUM_SHAPES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar shape = 0; shape < NUM_SHAPES; shape++) begin : g_shape
    tb_ram_shape #(
        .DEPTH    (SHAPE_DEPTH[shape]),
        .WIDTH    (SHAPE_WIDTH[shape]),
        .TEST_1RW (SHAPE_1RW[shape]),
        .TEST_1R1W(SHAPE_1R1W[shape])
    ) u_shape (
        .clk   (clk),
        .done  (done[shape]),
        .errors(errors[shape])
    );

`ifdef PTL_PDK_MACROS
    if (SHAPE_1RW[shape]) begin : g_show_1rw
      initial begin
        #1;
        if (!u_shape.g_1rw.ram_1rw.USE_MACRO) begin
          $error("1rw %0dx%0d is not mapped to macros", SHAPE_DEPTH[shape], SHAPE_WIDTH[shape]);
        end
        $display("1rw %0dx%0d: kind %0d, %0d x %0d macros", SHAPE_DEPTH[shape], SHAPE_WIDTH[shape],
                 u_shape.g_1rw.ram_1rw.g_macro.KIND, u_shape.g_1rw.ram_1rw.g_macro.BANKS,
                 u_shape.g_1rw.ram_1rw.g_macro.COLUMNS);
      end
    end
    if (SHAPE_1R1W[shape]) begin : g_show_1r1w
      initial begin
        #1;
        if (!u_shape.g_1r1w.ram_1r1w.USE_MACRO) begin
          $error("1r1w %0dx%0d is not mapped to macros", SHAPE_DEPTH[shape], SHAPE_WIDTH[shape]);
        end
        $display("1r1w %0dx%0d: kind %0d, %0d words a row, %0d x %0d macros", SHAPE_DEPTH[shape],
                 SHAPE_WIDTH[shape], u_shape.g_1r1w.ram_1r1w.g_macro.KIND,
                 u_shape.g_1r1w.ram_1r1w.g_macro.PACK, u_shape.g_1r1w.ram_1r1w.g_macro.BANKS,
                 u_shape.g_1r1w.ram_1r1w.g_macro.COLUMNS);
      end
    end
`endif
  end

  initial begin
    @(negedge clk);
    wait (&done);
    errors_total = 0;
    for (int shape = 0; shape < NUM_SHAPES; shape++) errors_total += errors[shape];
    if (errors_total == 0) begin
      $display("PASS tb_ram_macro");
    end else begin
      $error("%0d mismatches", errors_total);
    end
    $finish;
  end

endmodule
