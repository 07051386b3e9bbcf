// Free walk. Jobs wait in a short queue, and the walk follows each frame's
// chain through the cell link RAM, marks every cell free in the owner RAM and
// pushes it on the free list, one cell every odd cycle. A link entry that fails
// its check is replaced by the next pointer stored with the cell, which we
// fetch through a cell RAM read slot. The freed cells are reported for
// accounting.
module ptl_bufmgr_walk
  import ptl_pkg::*;
  import ptl_bufmgr_pkg::*;
#(
    // Sizes shadow the package defaults they are taken from
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CELLS = ptl_pkg::NUM_CELLS,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned WALK_DEPTH = 8,
    localparam int unsigned CELL_AW = $clog2(NUM_CELLS),
    localparam int unsigned WALK_COUNT_W = $clog2(WALK_DEPTH + 1)
) (
    input logic  clk,
    input logic  rst_n,
    input logic  phase_odd,
    input logic  init_valid,
    input cell_t init_idx,

    // Link entry of a cell joining its frame
    input logic  join_valid,
    input cell_t join_idx,
    input cell_t join_next,

    // Jobs
    input  logic                         frame_walk_job_valid,
    input  walk_job_t                    frame_walk_job,
    output logic      [WALK_COUNT_W-1:0] walk_frame_slots,
    input  cell_t                        frame_walk_query_head,
    input  logic      [       GEN_W-1:0] frame_walk_query_gen,
    output logic                         walk_frame_query_hit,

    // Freed cells, on odd cycles
    output logic  walk_owner_free_valid,
    output cell_t walk_owner_free_idx,
    output logic  walk_freelist_push_valid,
    output cell_t walk_freelist_push_cell,

    // Next pointer from the cell RAM
    output logic  walk_cellram_fetch_valid,
    output cell_t walk_cellram_fetch_idx,
    input  logic  cellram_walk_fetch_ready,
    input  logic  cellram_walk_next_valid,
    input  cell_t cellram_walk_next,
    input  logic  cellram_walk_next_fatal,

    // Accounting
    output logic   bufmgr_admit_freed_valid,
    output freed_t bufmgr_admit_freed,

    // Events and status
    output logic  walk_link_corrected,
    output logic  walk_link_fatal,
    output cell_t walk_link_idx,
    output logic  walk_chain_broken,
    output logic  walk_busy,
    output logic  walk_overflow
);

  localparam int unsigned PTR_W = (WALK_DEPTH > 1) ? $clog2(WALK_DEPTH) : 1;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_STEP,
    WALK_LINK,
    WALK_FETCH,
    WALK_FETCH_WAIT
  } walk_state_e;

  // Job queue
  walk_job_t                      jobs_q         [WALK_DEPTH];
  logic        [       PTR_W-1:0] job_write_q;
  logic        [       PTR_W-1:0] job_read_q;
  logic        [WALK_COUNT_W-1:0] job_count_q;
  logic        [  WALK_DEPTH-1:0] job_live;
  logic        [  WALK_DEPTH-1:0] job_hit;
  logic                           job_push;
  logic                           job_pop;
  walk_job_t                      job_next;

  // Walk
  walk_state_e                    state_q;
  // The cell count moves to remaining_q when a job starts
  /* verilator lint_off UNUSEDSIGNAL */
  walk_job_t                      job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  cell_t                          cell_q;
  logic        [  CELL_CNT_W-1:0] remaining_q;
  logic        [  CELL_CNT_W-1:0] freed_q;
  logic                           step;
  cell_t                          step_cell;
  logic                           job_done;
  logic                           chain_end;
  logic                           link_read;
  logic                           link_read_q;
  logic        [ CELL_CODE_W-1:0] link_rdata;
  logic        [ CELL_CODE_W-1:0] link_data_q;
  logic        [ CELL_CODE_W-1:0] link_wcode;
  cell_t                          link_next;
  logic                           link_corrected;
  logic                           link_fatal;
  logic                           link_check;

  // Job queue
  assign job_push = frame_walk_job_valid && (job_count_q != WALK_COUNT_W'(WALK_DEPTH));
  assign walk_overflow = frame_walk_job_valid && (job_count_q == WALK_COUNT_W'(WALK_DEPTH));
  assign walk_frame_slots = WALK_COUNT_W'(WALK_DEPTH) - job_count_q;
  assign job_next = jobs_q[job_read_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_write_q <= '0;
      job_read_q  <= '0;
      job_count_q <= '0;
    end else begin
      if (job_push) begin
        job_write_q <= job_write_q + 1'b1;
      end
      if (job_pop) begin
        job_read_q <= job_read_q + 1'b1;
      end
      job_count_q <= job_count_q + WALK_COUNT_W'(job_push) - WALK_COUNT_W'(job_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (job_push) begin
      jobs_q[job_write_q] <= frame_walk_job;
    end
  end

  // Frames queued or being walked count as alive for the audit
  always_comb begin
    for (int unsigned k = 0; k < WALK_DEPTH; k++) begin
      job_live[k] = (WALK_COUNT_W'(PTR_W'(k - job_read_q)) < job_count_q);
      job_hit[k] = job_live[k] && !jobs_q[k].leak && (jobs_q[k].head == frame_walk_query_head) &&
          (jobs_q[k].gen == frame_walk_query_gen);
    end
  end

  assign walk_frame_query_hit = (|job_hit) ||
      ((state_q != WALK_IDLE) && !job_q.leak && (job_q.head == frame_walk_query_head) &&
       (job_q.gen == frame_walk_query_gen));

  // Link RAM
  ptl_secded_enc #(
      .DATA_W(CELL_W)
  ) u_link_encode (
      .data(init_valid ? '0 : join_next),
      .code(link_wcode)
  );

  ptl_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(CELL_CODE_W)
  ) u_link (
      .clk    (clk),
      .rd_en  (link_read),
      .rd_addr(step_cell[CELL_AW-1:0]),
      .rd_data(link_rdata),
      .wr_en  (init_valid || join_valid),
      .wr_addr(init_valid ? init_idx[CELL_AW-1:0] : join_idx[CELL_AW-1:0]),
      .wr_data(link_wcode)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_read_q <= 1'b0;
    end else begin
      link_read_q <= link_read;
    end
  end

  always_ff @(posedge clk) begin
    if (link_read_q) begin
      link_data_q <= link_rdata;
    end
  end

  ptl_secded_dec #(
      .DATA_W(CELL_W)
  ) u_link_decode (
      .code     (link_data_q),
      .data     (link_next),
      .corrected(link_corrected),
      .fatal    (link_fatal)
  );

  // One step per odd cycle; the link entry read on one step gives the next
  assign link_check = phase_odd && (state_q == WALK_LINK);
  assign step = phase_odd && ((state_q == WALK_STEP) || (link_check && !link_fatal));
  assign step_cell = (state_q == WALK_LINK) ? link_next : cell_q;
  assign link_read = step && (remaining_q > CELL_CNT_W'(1));
  assign chain_end = (state_q == WALK_FETCH_WAIT) && cellram_walk_next_valid &&
      cellram_walk_next_fatal;
  assign job_done = (step && !link_read) || chain_end;
  assign job_pop = (job_count_q != '0) && ((state_q == WALK_IDLE) || job_done);

  assign walk_owner_free_valid = step;
  assign walk_owner_free_idx = step_cell;
  assign walk_freelist_push_valid = step;
  assign walk_freelist_push_cell = step_cell;

  assign walk_cellram_fetch_valid = (state_q == WALK_FETCH);
  assign walk_cellram_fetch_idx = cell_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WALK_IDLE;
    end else begin
      if (job_pop) begin
        state_q <= WALK_STEP;
      end else if (job_done) begin
        state_q <= WALK_IDLE;
      end else if (link_read) begin
        state_q <= WALK_LINK;
      end else begin
        case (state_q)
          WALK_LINK: begin
            if (link_check) begin
              state_q <= WALK_FETCH;
            end
          end
          WALK_FETCH: begin
            if (cellram_walk_fetch_ready) begin
              state_q <= WALK_FETCH_WAIT;
            end
          end
          WALK_FETCH_WAIT: begin
            if (cellram_walk_next_valid) begin
              state_q <= WALK_STEP;
            end
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_pop) begin
      job_q       <= job_next;
      cell_q      <= job_next.head;
      remaining_q <= (job_next.cells == '0) ? CELL_CNT_W'(1) : job_next.cells;
      freed_q     <= '0;
    end else if (step) begin
      cell_q      <= step_cell;
      remaining_q <= remaining_q - 1'b1;
      freed_q     <= freed_q + 1'b1;
    end else if ((state_q == WALK_FETCH_WAIT) && cellram_walk_next_valid) begin
      cell_q <= cellram_walk_next;
    end
  end

  // Accounting report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bufmgr_admit_freed_valid <= 1'b0;
      walk_link_corrected      <= 1'b0;
      walk_link_fatal          <= 1'b0;
      walk_chain_broken        <= 1'b0;
    end else begin
      bufmgr_admit_freed_valid <= job_done;
      walk_link_corrected      <= link_check && link_corrected;
      walk_link_fatal          <= link_check && link_fatal;
      walk_chain_broken        <= chain_end;
    end
  end

  always_ff @(posedge clk) begin
    if (job_done) begin
      bufmgr_admit_freed.in_port <= job_q.in_port;
      bufmgr_admit_freed.tclass  <= job_q.tclass;
      bufmgr_admit_freed.cells   <= step ? freed_q + 1'b1 : freed_q;
    end
    if (link_check) begin
      walk_link_idx <= cell_q;
    end
  end

  assign walk_busy = (state_q != WALK_IDLE) || (job_count_q != '0);

endmodule
