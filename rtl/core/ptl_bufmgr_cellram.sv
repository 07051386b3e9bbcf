// Two-bank cell RAM with SECDED per 64-bit lane. Bank 0 holds beat 0 and the
// next pointer, bank 1 holds beat 1. Bank 0 is written on even cycles and read
// on odd ones and bank 1 the other way round, so we take exactly one cell write
// (accepted on odd cycles) and one cell read (accepted on even cycles) every
// two cycles. The free walk borrows a read slot to fetch a next pointer.
module ptl_bufmgr_cellram
  import ptl_pkg::*;
  import ptl_bufmgr_pkg::*;
#(
    // Sizes shadow the package defaults they are taken from
    /* verilator lint_off VARHIDDEN */
    parameter  int unsigned NUM_CELLS = ptl_pkg::NUM_CELLS,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned CELL_AW   = $clog2(NUM_CELLS)
) (
    input logic clk,
    input logic rst_n,
    input logic phase_odd,
    input logic init_done,

    // Cell write from ingress
    input  logic     ingress_bufmgr_cellwr_valid,
    input  cell_wr_t ingress_bufmgr_cellwr,
    output logic     bufmgr_ingress_cellwr_ready,

    // Cell joining its frame, valid on the even cycle of the write
    output logic              cellram_join_valid,
    output cell_t             cellram_join_idx,
    output cell_t             cellram_join_next,
    output cell_t             cellram_join_head,
    output logic  [GEN_W-1:0] cellram_join_gen,
    output logic              cellram_join_first,

    // Cell read from egress
    input  logic      egress_bufmgr_cellrd_valid,
    // Egress orders express reads itself, so the flag is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cell_rd_t  egress_bufmgr_cellrd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      bufmgr_egress_cellrd_ready,
    output logic      bufmgr_egress_cellrsp_valid,
    output cell_rsp_t bufmgr_egress_cellrsp,

    // Next pointer fetch for the free walk
    input  logic  walk_cellram_fetch_valid,
    input  cell_t walk_cellram_fetch_idx,
    output logic  cellram_walk_fetch_ready,
    output logic  cellram_walk_next_valid,
    output cell_t cellram_walk_next,
    output logic  cellram_walk_next_fatal,

    // Check results of every beat read
    output logic  cellram_ecc_corrected,
    output logic  cellram_ecc_fatal,
    output cell_t cellram_ecc_idx
);

  localparam int unsigned BANK0_W = BEAT_CODE_W + CELL_CODE_W;
  localparam int unsigned BANK1_W = BEAT_CODE_W;

  typedef struct packed {
    logic  valid;
    logic  walk;
    cell_t idx;
    ctx_t  tag;
  } read_slot_t;

  typedef struct packed {
    logic  valid;
    logic  walk;
    logic  beat;
    cell_t idx;
    ctx_t  tag;
  } decode_slot_t;

  logic                              write_accept;
  logic                              write_valid_q;
  // The last and express flags do not change how a cell is stored
  /* verilator lint_off UNUSEDSIGNAL */
  cell_wr_t                          write_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [     BEAT_BITS-1:0] write_beat;
  logic         [   BEAT_CODE_W-1:0] write_beat_code;
  logic         [   CELL_CODE_W-1:0] write_next_code;

  logic                              read_accept;
  read_slot_t                        read_q;
  read_slot_t                        read_d;
  decode_slot_t                      decode_q;
  logic         [   BEAT_CODE_W-1:0] decode_data_q;
  logic         [   CELL_CODE_W-1:0] decode_next_q;

  logic                              bank0_en;
  logic                              bank0_we;
  logic         [       CELL_AW-1:0] bank0_addr;
  logic         [       BANK0_W-1:0] bank0_wdata;
  logic         [       BANK0_W-1:0] bank0_rdata;
  logic                              bank1_en;
  logic                              bank1_we;
  logic         [       CELL_AW-1:0] bank1_addr;
  logic         [       BANK1_W-1:0] bank1_rdata;

  logic         [     BEAT_BITS-1:0] beat_data;
  logic         [LANES_PER_BEAT-1:0] lane_corrected;
  logic         [LANES_PER_BEAT-1:0] lane_fatal;
  cell_t                             next_data;
  logic                              next_corrected;
  logic                              next_fatal;
  logic                              beat_corrected;
  logic                              beat_fatal;

  // Write slot, loaded on odd cycles
  assign bufmgr_ingress_cellwr_ready = init_done && phase_odd;
  assign write_accept = ingress_bufmgr_cellwr_valid && bufmgr_ingress_cellwr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else if (phase_odd) begin
      write_valid_q <= write_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (write_accept) begin
      write_q <= ingress_bufmgr_cellwr;
    end
  end

  assign cellram_join_valid = write_valid_q && !phase_odd;
  assign cellram_join_idx = write_q.idx;
  assign cellram_join_next = write_q.next;
  assign cellram_join_head = write_q.head;
  assign cellram_join_gen = write_q.gen;
  assign cellram_join_first = write_q.first;

  // Encode beat 0 on even cycles and beat 1 on odd ones
  assign write_beat = phase_odd ? write_q.data[BEAT_BITS+:BEAT_BITS] : write_q.data[0+:BEAT_BITS];

  for (genvar lane = 0; lane < LANES_PER_BEAT; lane++) begin : g_encode
    ptl_secded_enc #(
        .DATA_W(WORD_BITS)
    ) u_encode (
        .data(write_beat[lane*WORD_BITS+:WORD_BITS]),
        .code(write_beat_code[lane*LANE_CODE_W+:LANE_CODE_W])
    );
  end

  ptl_secded_enc #(
      .DATA_W(CELL_W)
  ) u_encode_next (
      .data(write_q.next),
      .code(write_next_code)
  );

  // Read slot, loaded on even cycles; the walk goes first
  assign cellram_walk_fetch_ready = init_done && !phase_odd;
  assign bufmgr_egress_cellrd_ready = init_done && !phase_odd && !walk_cellram_fetch_valid;
  assign read_accept = cellram_walk_fetch_ready && read_d.valid;

  always_comb begin
    read_d = '0;
    if (walk_cellram_fetch_valid) begin
      read_d.valid = 1'b1;
      read_d.walk  = 1'b1;
      read_d.idx   = walk_cellram_fetch_idx;
    end else if (egress_bufmgr_cellrd_valid) begin
      read_d.valid = 1'b1;
      read_d.idx   = egress_bufmgr_cellrd.idx;
      read_d.tag   = egress_bufmgr_cellrd.tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
    end else if (!phase_odd) begin
      read_q.valid <= read_accept;
      if (read_accept) begin
        read_q.walk <= read_d.walk;
        read_q.idx  <= read_d.idx;
        read_q.tag  <= read_d.tag;
      end
    end
  end

  // Bank 0: write even, read odd
  assign bank0_en = phase_odd ? read_q.valid : write_valid_q;
  assign bank0_we = !phase_odd;
  assign bank0_addr = phase_odd ? read_q.idx[CELL_AW-1:0] : write_q.idx[CELL_AW-1:0];
  assign bank0_wdata = {write_next_code, write_beat_code};

  ptl_ram_1rw #(
      .DEPTH(NUM_CELLS),
      .WIDTH(BANK0_W)
  ) u_bank0 (
      .clk  (clk),
      .en   (bank0_en),
      .we   (bank0_we),
      .addr (bank0_addr),
      .wdata(bank0_wdata),
      .rdata(bank0_rdata)
  );

  // Bank 1: write odd, read even; a walk fetch needs beat 0 only
  assign bank1_en   = phase_odd ? write_valid_q : (read_q.valid && !read_q.walk);
  assign bank1_we   = phase_odd;
  assign bank1_addr = phase_odd ? write_q.idx[CELL_AW-1:0] : read_q.idx[CELL_AW-1:0];

  ptl_ram_1rw #(
      .DEPTH(NUM_CELLS),
      .WIDTH(BANK1_W)
  ) u_bank1 (
      .clk  (clk),
      .en   (bank1_en),
      .we   (bank1_we),
      .addr (bank1_addr),
      .wdata(write_beat_code),
      .rdata(bank1_rdata)
  );

  // Read data register. Bank 0 data arrives on even cycles, bank 1 on odd ones,
  // and the slot that follows the data is kept one more cycle for beat 1.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_q <= '0;
    end else if (!phase_odd) begin
      decode_q.valid <= read_q.valid;
      decode_q.walk  <= read_q.walk;
      decode_q.beat  <= 1'b0;
      decode_q.idx   <= read_q.idx;
      decode_q.tag   <= read_q.tag;
    end else begin
      decode_q.valid <= decode_q.valid && !decode_q.walk && !decode_q.beat;
      decode_q.beat  <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!phase_odd && read_q.valid) begin
      decode_data_q <= bank0_rdata[BEAT_CODE_W-1:0];
      decode_next_q <= bank0_rdata[BEAT_CODE_W+:CELL_CODE_W];
    end else if (phase_odd && decode_q.valid && !decode_q.walk && !decode_q.beat) begin
      decode_data_q <= bank1_rdata;
    end
  end

  // Check and correct
  for (genvar lane = 0; lane < LANES_PER_BEAT; lane++) begin : g_decode
    ptl_secded_dec #(
        .DATA_W(WORD_BITS)
    ) u_decode (
        .code     (decode_data_q[lane*LANE_CODE_W+:LANE_CODE_W]),
        .data     (beat_data[lane*WORD_BITS+:WORD_BITS]),
        .corrected(lane_corrected[lane]),
        .fatal    (lane_fatal[lane])
    );
  end

  ptl_secded_dec #(
      .DATA_W(CELL_W)
  ) u_decode_next (
      .code     (decode_next_q),
      .data     (next_data),
      .corrected(next_corrected),
      .fatal    (next_fatal)
  );

  // A walk fetch uses only the next pointer
  assign beat_corrected = decode_q.walk ? next_corrected :
      ((|lane_corrected) || (!decode_q.beat && next_corrected));
  assign beat_fatal = decode_q.walk ? next_fatal :
      ((|lane_fatal) || (!decode_q.beat && next_fatal));

  // Responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bufmgr_egress_cellrsp_valid <= 1'b0;
      cellram_walk_next_valid     <= 1'b0;
      cellram_ecc_corrected       <= 1'b0;
      cellram_ecc_fatal           <= 1'b0;
    end else begin
      bufmgr_egress_cellrsp_valid <= decode_q.valid && !decode_q.walk;
      cellram_walk_next_valid     <= decode_q.valid && decode_q.walk;
      cellram_ecc_corrected       <= decode_q.valid && beat_corrected;
      cellram_ecc_fatal           <= decode_q.valid && beat_fatal;
    end
  end

  always_ff @(posedge clk) begin
    if (decode_q.valid) begin
      bufmgr_egress_cellrsp.tag           <= decode_q.tag;
      bufmgr_egress_cellrsp.beat          <= decode_q.beat;
      bufmgr_egress_cellrsp.data          <= beat_data;
      bufmgr_egress_cellrsp.next          <= next_data;
      bufmgr_egress_cellrsp.ecc_corrected <= beat_corrected;
      bufmgr_egress_cellrsp.ecc_fatal     <= beat_fatal;
      cellram_walk_next                   <= next_data;
      cellram_walk_next_fatal             <= next_fatal;
      cellram_ecc_idx                     <= decode_q.idx;
    end
  end

endmodule
