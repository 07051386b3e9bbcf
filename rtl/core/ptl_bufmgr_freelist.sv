// Free cell list: a FIFO of cell indices in a 1R1W RAM with a short prefetch
// in flops that feeds the ingress pop interface. Every push is one cell, and
// the init sweep fills the list through the same push port.
module ptl_bufmgr_freelist
  import ptl_pkg::*;
  import ptl_bufmgr_pkg::*;
#(
    // Sizes shadow the package defaults they are taken from
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CELLS = ptl_pkg::NUM_CELLS,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned PREFETCH_DEPTH = 4,
    localparam int unsigned CELL_AW = $clog2(NUM_CELLS)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic  freelist_push_valid,
    input cell_t freelist_push_cell,

    output logic  bufmgr_ingress_cell_valid,
    output cell_t bufmgr_ingress_cell,
    input  logic  ingress_bufmgr_cell_pop,

    output logic  freelist_overflow,
    output logic  freelist_ecc_corrected,
    output logic  freelist_ecc_fatal,
    output cell_t freelist_ecc_idx
);

  localparam int unsigned PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);

  logic  [           CELL_AW:0] write_ptr;
  logic  [           CELL_AW:0] read_ptr;
  logic  [           CELL_AW:0] used;
  logic                         full;
  logic                         push_accept;
  logic  [     CELL_CODE_W-1:0] push_code;

  logic                         read_issue;
  logic                         read_valid_q;
  logic                         data_valid_q;
  logic  [     CELL_CODE_W-1:0] ram_rdata;
  logic  [     CELL_CODE_W-1:0] data_q;
  logic  [         CELL_AW-1:0] read_addr_q;
  logic  [         CELL_AW-1:0] data_addr_q;
  cell_t                        data_cell;
  logic                         data_corrected;
  logic                         data_fatal;

  logic                         prefetch_push;
  // Prefetch room is tracked with the reads in flight
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         prefetch_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         prefetch_empty;
  logic  [PREFETCH_COUNT_W-1:0] prefetch_count;
  logic  [PREFETCH_COUNT_W+1:0] prefetch_committed;

  // List pointers
  assign used = write_ptr - read_ptr;
  assign full = used[CELL_AW];
  assign push_accept = freelist_push_valid && !full;
  assign freelist_overflow = freelist_push_valid && full;

  // Prefetch room counts reads still in flight
  assign prefetch_committed = (PREFETCH_COUNT_W + 2)'(prefetch_count) +
      (PREFETCH_COUNT_W + 2)'(read_valid_q) + (PREFETCH_COUNT_W + 2)'(data_valid_q);
  assign read_issue = init_done && (used != '0) && (prefetch_committed < (PREFETCH_COUNT_W + 2)'(PREFETCH_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr    <= '0;
      read_ptr     <= '0;
      read_valid_q <= 1'b0;
      data_valid_q <= 1'b0;
    end else begin
      if (push_accept) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (read_issue) begin
        read_ptr <= read_ptr + 1'b1;
      end
      read_valid_q <= read_issue;
      data_valid_q <= read_valid_q;
    end
  end

  ptl_secded_enc #(
      .DATA_W(CELL_W)
  ) u_encode (
      .data(freelist_push_cell),
      .code(push_code)
  );

  ptl_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(CELL_CODE_W)
  ) u_list (
      .clk    (clk),
      .rd_en  (read_issue),
      .rd_addr(read_ptr[CELL_AW-1:0]),
      .rd_data(ram_rdata),
      .wr_en  (push_accept),
      .wr_addr(write_ptr[CELL_AW-1:0]),
      .wr_data(push_code)
  );

  // Register the entry before the check
  always_ff @(posedge clk) begin
    if (read_issue) begin
      read_addr_q <= read_ptr[CELL_AW-1:0];
    end
    if (read_valid_q) begin
      data_q      <= ram_rdata;
      data_addr_q <= read_addr_q;
    end
  end

  ptl_secded_dec #(
      .DATA_W(CELL_W)
  ) u_decode (
      .code     (data_q),
      .data     (data_cell),
      .corrected(data_corrected),
      .fatal    (data_fatal)
  );

  // An entry that fails its check is dropped, since its cell is unknown
  assign prefetch_push = data_valid_q && !data_fatal;

  ptl_fifo #(
      .WIDTH($bits(cell_t)),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (prefetch_push),
      .push_data(data_cell),
      .full     (prefetch_full),
      .pop      (ingress_bufmgr_cell_pop),
      .pop_data (bufmgr_ingress_cell),
      .empty    (prefetch_empty),
      .count    (prefetch_count)
  );

  assign bufmgr_ingress_cell_valid = !prefetch_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freelist_ecc_corrected <= 1'b0;
      freelist_ecc_fatal     <= 1'b0;
    end else begin
      freelist_ecc_corrected <= data_valid_q && data_corrected;
      freelist_ecc_fatal     <= data_valid_q && data_fatal;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid_q) begin
      freelist_ecc_idx <= cell_t'(data_addr_q);
    end
  end

endmodule
