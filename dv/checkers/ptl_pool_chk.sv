// Checker of the shared pool against the credit promise
module ptl_pool_chk
  import ptl_pkg::*;
  import ptl_credit_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            init_done,
    input logic [CELL_W:0] free_cells,
    input logic [DESC_W:0] free_desc,
    input logic [CELL_W:0] promised_cells,
    input logic [DESC_W:0] promised_desc,
    input logic            credit_err_valid,
    input err_evt_t        credit_err
);

  default clocking cb @(posedge clk);
  endclocking
  // The promise holds from init on. Before the first reset both inputs can
  // still be unknown, which must not count as a broken promise.
  default disable iff (rst_n !== 1'b1 || init_done !== 1'b1);

  // Credited cells and descriptors are always there when their frames come
  cells_kept :
  assert property (free_cells >= promised_cells)
  else $error("ptl_pool_chk: %0d free cells, %0d promised", free_cells, promised_cells);

  desc_kept :
  assert property (free_desc >= promised_desc)
  else $error("ptl_pool_chk: %0d free descriptors, %0d promised", free_desc, promised_desc);

  // A configuration error names no port and only the limits that are past
  config_index :
  assert property (credit_err_valid && (credit_err.kind == ERR_CONFIG) |->
                   (credit_err.port == '0) && (credit_err.index[15:3] == '0)
                   && (credit_err.index[2:0] != '0))
  else
    $error("ptl_pool_chk: configuration error with port %0d and index %0h", credit_err.port,
           credit_err.index);

  // The grants keep back more descriptors than the host margin plus one
  // grant at the largest fan-out, or the host could be held for good. The
  // margins cover the credited cells (14 per link and three takes on stale
  // counts) and frames (107 of 10 copies) between a link's check and the
  // buffer. Every pair fits its long-packet floor in cells, and in
  // descriptors at fan-out 4. The floor guard covers the credited cells
  // between the links and their contexts and the longest frame.
  initial begin
    desc_margin :
    assert (GRANT_DESC_RESERVE > HOST_HOLD_DESC + GRANT_QUANTUM * ((1 << FANOUT_W) - 1))
    else $error("ptl_pool_chk: grant descriptor reserve %0d within the host margin",
                GRANT_DESC_RESERVE);
    floor_fit :
    assert (CELL_COMMIT_LIMIT >= NUM_PAIRS * LONG_PACKET_CELLS
            && DESC_COMMIT_LIMIT >= NUM_PAIRS * LONG_PACKET_CELLS * 4)
    else $error("ptl_pool_chk: long-packet floors of every pair past the buffer");
    floor_guard :
    assert (FLOOR_GUARD >= 14 * NUM_LINKS + (1924 + CELL_BYTES - 1) / CELL_BYTES)
    else $error("ptl_pool_chk: floor guard %0d too small", FLOOR_GUARD);
    cell_margin :
    assert (POOL_CELL_MARGIN >= 14 * NUM_LINKS + 3)
    else $error("ptl_pool_chk: cell margin %0d too small", POOL_CELL_MARGIN);
    desc_floor :
    assert (POOL_DESC_MARGIN >= 107 * NUM_NET_PORTS)
    else $error("ptl_pool_chk: descriptor margin %0d too small", POOL_DESC_MARGIN);
  end

  // Lowest unpromised counts, reported at the end of the run
  int lowest_cells = NUM_CELLS;
  int lowest_desc = NUM_DESC;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && init_done === 1'b1) begin
      if (int'(free_cells) - int'(promised_cells) < lowest_cells) begin
        lowest_cells = int'(free_cells) - int'(promised_cells);
      end
      if (int'(free_desc) - int'(promised_desc) < lowest_desc) begin
        lowest_desc = int'(free_desc) - int'(promised_desc);
      end
    end
  end

  final begin
    $display("pool: lowest unpromised %0d cells, %0d descriptors", lowest_cells, lowest_desc);
  end

endmodule

// The bind reads nets inside the hub, which a netlist does not keep by name
`ifndef PTL_GATE_LEVEL
bind ptl_hub ptl_pool_chk pool_chk (
    .clk           (core_clk),
    .rst_n         (core_rst_sync_n),
    .init_done     (core_init_done),
    .free_cells    (bufmgr_admit_free_cells),
    .free_desc     (bufmgr_admit_free_desc),
    .promised_cells  (credit_admit_promised_cells),
    .promised_desc   (credit_admit_promised_desc),
    .credit_err_valid(credit_irq_err_valid),
    .credit_err      (credit_irq_err)
);
`endif
