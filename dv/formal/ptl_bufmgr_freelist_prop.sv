// Formal properties of the free cell list at 8 cells
module ptl_bufmgr_freelist_prop
  import ptl_pkg::*;
#(
    parameter int unsigned CELLS = 8
) (
    input logic  clk,
    input logic  rst_n,
    input logic  init_done,
    input logic  push_valid,
    input cell_t push_cell,
    input logic  pop
);

  logic  cell_valid;
  cell_t free_cell;
  logic  overflow;
  logic  ecc_corrected;
  logic  ecc_fatal;
  cell_t ecc_idx;

  ptl_bufmgr_freelist #(
      .NUM_CELLS(CELLS)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .init_done                (init_done),
      .freelist_push_valid      (push_valid),
      .freelist_push_cell       (push_cell),
      .bufmgr_ingress_cell_valid(cell_valid),
      .bufmgr_ingress_cell      (free_cell),
      .ingress_bufmgr_cell_pop  (pop),
      .freelist_overflow        (overflow),
      .freelist_ecc_corrected   (ecc_corrected),
      .freelist_ecc_fatal       (ecc_fatal),
      .freelist_ecc_idx         (ecc_idx)
  );

  // Reset in the first cycle
  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Environment: only a cell that is not free is pushed, and the ingress
  // pops only a valid cell
  logic [CELLS-1:0] free_set;
  logic             pop_fire;

  assign pop_fire = pop && cell_valid;

  always_comb begin
    if (push_valid) assume ((push_cell < cell_t'(CELLS)) && !free_set[push_cell[2:0]]);
    if (pop) assume (cell_valid);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_set <= '0;
    end else begin
      for (int unsigned c = 0; c < CELLS; c++) begin
        if (push_valid && push_cell == cell_t'(c)) begin
          free_set[c] <= 1'b1;
        end else if (pop_fire && free_cell == cell_t'(c)) begin
          free_set[c] <= 1'b0;
        end
      end
    end
  end

  // Cells held by the list, in its RAM, its reads and its prefetch
  logic [4:0] held;

  assign held = 5'(dut.used) + 5'(dut.read_valid_q) + 5'(dut.data_valid_q) + 5'(dut.prefetch_count);

  // Every place a free cell can be, for the inductive step: the 8 list
  // slots, the RAM read register, the check register and the 4 prefetch
  // entries
  localparam int unsigned PLACES = CELLS + 2 + 4;
  localparam int unsigned CODE_W = ptl_bufmgr_pkg::CELL_CODE_W;

  logic  [CODE_W-1:0] place_code  [CELLS+2];
  logic  [PLACES-1:0] place_live;
  cell_t              place_cell  [ PLACES];
  logic  [ CELLS+1:0] place_clean;

  always_comb begin
    for (int unsigned i = 0; i < CELLS; i++) begin
      place_code[i] = dut.u_list.g_flops.mem[i];
      place_live[i] = 4'(i - 32'(dut.read_ptr[2:0])) % 4'(CELLS) < 4'(dut.used) ||
          dut.used == 4'(CELLS);
    end
    place_code[CELLS]   = dut.u_list.rd_data;
    place_live[CELLS]   = dut.read_valid_q;
    place_code[CELLS+1] = dut.data_q;
    place_live[CELLS+1] = dut.data_valid_q;
    for (int unsigned i = 0; i < 4; i++) begin
      place_cell[CELLS+2+i] = dut.u_prefetch.mem[2'(dut.u_prefetch.rd_ptr+2'(i))];
      place_live[CELLS+2+i] = 3'(i) < dut.prefetch_count;
    end
  end

  for (genvar i = 0; i < CELLS + 2; i++) begin : g_decode
    logic corrected;
    logic fatal;

    ptl_secded_dec #(
        .DATA_W(CELL_W)
    ) u_decode (
        .code     (place_code[i]),
        .data     (place_cell[i]),
        .corrected(corrected),
        .fatal    (fatal)
    );

    assign place_clean[i] = !corrected && !fatal;
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // Conservation: the list holds exactly the free cells
      assert (held == 5'($countones(free_set)));
      // Exclusive: a cell handed out is free, so never handed out twice
      if (cell_valid) assert (free_cell < cell_t'(CELLS) && free_set[free_cell[2:0]]);
      assert (!overflow);
      assert (!ecc_fatal);

      // Inductive strengthening: pointers in range, every held place a
      // clean word of a distinct free cell
      assert (dut.used <= 4'(CELLS));
      assert (5'(dut.prefetch_count) + 5'(dut.read_valid_q) + 5'(dut.data_valid_q) <= 5'd4);
      assert (dut.u_prefetch.count <= 3'd4);
      assert (2'(dut.u_prefetch.wr_ptr - dut.u_prefetch.rd_ptr) == 2'(dut.u_prefetch.count));
      for (int unsigned i = 0; i < CELLS + 2; i++) begin
        if (place_live[i]) assert (place_clean[i]);
      end
      for (int unsigned i = 0; i < PLACES; i++) begin
        if (place_live[i]) assert (place_cell[i] < cell_t'(CELLS) && free_set[place_cell[i][2:0]]);
        for (int unsigned j = i + 1; j < PLACES; j++) begin
          if (place_live[i] && place_live[j]) assert (place_cell[i] != place_cell[j]);
        end
      end
    end
  end

endmodule
