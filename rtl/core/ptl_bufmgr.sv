// Shared buffer manager. It holds the two-bank cell RAM, the cell chains and
// owners, the free cell and descriptor lists, the copy descriptors and the
// per-frame reference counts, and frees a frame's chain once its last copy is
// released. After reset an init sweep writes every state RAM and fills both
// free lists, and no port is served until it ends.
module ptl_bufmgr
  import ptl_pkg::*;
  import ptl_bufmgr_pkg::*;
#(
    // Sizes shadow the package defaults they are taken from
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CELLS  = ptl_pkg::NUM_CELLS,
    parameter int unsigned NUM_DESC   = ptl_pkg::NUM_DESC,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned WALK_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    // Ingress: free cell prefetch, spare return, cell write
    output logic     bufmgr_ingress_cell_valid,
    output cell_t    bufmgr_ingress_cell,
    input  logic     ingress_bufmgr_cell_pop,
    input  logic     ingress_bufmgr_spare_valid,
    input  cell_t    ingress_bufmgr_spare,
    output logic     bufmgr_ingress_spare_ready,
    input  logic     ingress_bufmgr_cellwr_valid,
    input  cell_wr_t ingress_bufmgr_cellwr,
    output logic     bufmgr_ingress_cellwr_ready,
    output logic     bufmgr_ingress_init_done,

    // Admission: descriptor prefetch and write, reference count, accounting
    output logic                 bufmgr_admit_desc_valid,
    output desc_idx_t            bufmgr_admit_desc,
    input  logic                 admit_bufmgr_desc_pop,
    input  logic                 admit_bufmgr_descwr_valid,
    input  desc_idx_t            admit_bufmgr_descwr_idx,
    input  desc_t                admit_bufmgr_descwr,
    output logic                 bufmgr_admit_descwr_ready,
    input  logic                 admit_bufmgr_ref_valid,
    input  ref_set_t             admit_bufmgr_ref,
    output logic                 bufmgr_admit_ref_ready,
    output logic                 bufmgr_admit_freed_valid,
    output freed_t               bufmgr_admit_freed,
    output logic      [CELL_W:0] bufmgr_admit_free_cells,
    output logic      [DESC_W:0] bufmgr_admit_free_desc,

    // Egress: descriptor read, cell read, copy release
    input  logic      egress_bufmgr_descrd_valid,
    input  desc_idx_t egress_bufmgr_descrd_idx,
    input  ctx_t      egress_bufmgr_descrd_tag,
    output logic      bufmgr_egress_descrd_ready,
    output logic      bufmgr_egress_desc_valid,
    output desc_t     bufmgr_egress_desc,
    output ctx_t      bufmgr_egress_desc_tag,
    output logic      bufmgr_egress_desc_fatal,
    input  logic      egress_bufmgr_cellrd_valid,
    input  cell_rd_t  egress_bufmgr_cellrd,
    output logic      bufmgr_egress_cellrd_ready,
    output logic      bufmgr_egress_cellrsp_valid,
    output cell_rsp_t bufmgr_egress_cellrsp,
    input  logic      egress_bufmgr_release_valid,
    // Only the descriptor and head cell of a release are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  release_t  egress_bufmgr_release,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      bufmgr_egress_release_ready,

    // Registers, errors and counters
    input  logic            regs_bufmgr_audit_enable,
    input  logic     [15:0] regs_bufmgr_audit_gap,
    output logic            bufmgr_irq_err_valid,
    output err_evt_t        bufmgr_irq_err,
    output logic     [31:0] bufmgr_regs_ecc_corrected,
    output logic     [31:0] bufmgr_regs_ecc_fatal,
    output logic     [31:0] bufmgr_regs_leak_cells,
    output logic     [31:0] bufmgr_regs_audit_sweeps,
    output logic            bufmgr_regs_audit_busy
);

  localparam int unsigned INIT_COUNT = (NUM_CELLS > NUM_DESC) ? NUM_CELLS : NUM_DESC;
  localparam int unsigned INIT_W = $clog2(INIT_COUNT + 1);
  localparam int unsigned WALK_COUNT_W = $clog2(WALK_DEPTH + 1);
  localparam int unsigned NUM_ERR_SOURCES = 7;

  typedef enum logic [2:0] {
    SRC_CELL  = 3'd0,
    SRC_DESC  = 3'd1,
    SRC_LINK  = 3'd2,
    SRC_FRAME = 3'd3,
    SRC_LEAK  = 3'd4,
    SRC_LIST  = 3'd5,
    SRC_OWNER = 3'd6
  } err_source_e;

  // Phase and init
  logic                            phase_odd_q;
  logic                            init_active_q;
  logic      [         INIT_W-1:0] init_count_q;
  logic                            init_done_q;
  logic                            init_cell;
  logic                            init_desc;
  cell_t                           init_idx;

  // Cell write join
  logic                            join_valid;
  cell_t                           join_idx;
  cell_t                           join_next;
  cell_t                           join_head;
  logic      [          GEN_W-1:0] join_gen;
  logic                            join_first;

  // Walk and frame
  logic                            walk_job_valid;
  walk_job_t                       walk_job;
  logic      [   WALK_COUNT_W-1:0] walk_slots;
  cell_t                           walk_query_head;
  logic      [          GEN_W-1:0] walk_query_gen;
  logic                            walk_query_hit;
  logic                            walk_owner_free_valid;
  cell_t                           walk_owner_free_idx;
  logic                            walk_push_valid;
  cell_t                           walk_push_cell;
  logic                            walk_fetch_valid;
  cell_t                           walk_fetch_idx;
  logic                            walk_fetch_ready;
  logic                            walk_next_valid;
  cell_t                           walk_next;
  logic                            walk_next_fatal;
  logic                            walk_link_corrected;
  logic                            walk_link_fatal;
  cell_t                           walk_link_idx;
  logic                            walk_chain_broken;
  // Observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            walk_busy;
  logic                            walk_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                            owner_write_valid;
  cell_t                           owner_write_idx;
  owner_t                          owner_write;
  logic                            release_frame_valid;
  logic                            release_frame_ready;
  logic                            release_desc_ready;

  // Free list
  logic                            freelist_push_valid;
  cell_t                           freelist_push_cell;
  logic                            spare_accept;
  logic                            freelist_overflow;

  // Events
  logic                            cell_ecc_corrected;
  logic                            cell_ecc_fatal;
  cell_t                           cell_ecc_idx;
  logic                            desc_ecc_corrected;
  logic                            desc_ecc_fatal;
  desc_idx_t                       desc_ecc_idx;
  logic                            desc_list_ecc_corrected;
  logic                            desc_list_ecc_fatal;
  logic                            list_ecc_corrected;
  logic                            list_ecc_fatal;
  cell_t                           list_ecc_idx;
  logic                            frame_ecc_corrected;
  logic                            frame_quarantine;
  cell_t                           frame_quarantine_head;
  port_t                           frame_quarantine_port;
  logic                            owner_ecc_corrected;
  logic                            owner_ecc_fatal;
  cell_t                           owner_ecc_cell;
  logic                            leak_valid;
  cell_t                           leak_cell;
  port_t                           leak_port;
  logic      [NUM_ERR_SOURCES-1:0] err_raise;
  err_evt_t                        err_event               [NUM_ERR_SOURCES];
  logic      [NUM_ERR_SOURCES-1:0] err_pending_q;
  err_evt_t                        err_held_q              [NUM_ERR_SOURCES];
  logic      [NUM_ERR_SOURCES-1:0] err_send;
  logic      [                2:0] corrected_sum;
  logic      [                2:0] fatal_sum;

  // Cycle phase: even cycles write bank 0, odd cycles write bank 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_odd_q <= 1'b0;
    end else begin
      phase_odd_q <= !phase_odd_q;
    end
  end

  // Init sweep over every state RAM entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_count_q  <= '0;
      init_done_q   <= 1'b0;
    end else if (init_active_q) begin
      init_count_q <= init_count_q + 1'b1;
      if (init_count_q == INIT_W'(INIT_COUNT - 1)) begin
        init_active_q <= 1'b0;
        init_done_q   <= 1'b1;
      end
    end
  end

  assign init_cell = init_active_q && (init_count_q < INIT_W'(NUM_CELLS));
  assign init_desc = init_active_q && (init_count_q < INIT_W'(NUM_DESC));
  assign init_idx = cell_t'(init_count_q);
  assign bufmgr_ingress_init_done = init_done_q;

  // Cell RAM
  ptl_bufmgr_cellram #(
      .NUM_CELLS(NUM_CELLS)
  ) u_cellram (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .phase_odd                  (phase_odd_q),
      .init_done                  (init_done_q),
      .ingress_bufmgr_cellwr_valid(ingress_bufmgr_cellwr_valid),
      .ingress_bufmgr_cellwr      (ingress_bufmgr_cellwr),
      .bufmgr_ingress_cellwr_ready(bufmgr_ingress_cellwr_ready),
      .cellram_join_valid         (join_valid),
      .cellram_join_idx           (join_idx),
      .cellram_join_next          (join_next),
      .cellram_join_head          (join_head),
      .cellram_join_gen           (join_gen),
      .cellram_join_first         (join_first),
      .egress_bufmgr_cellrd_valid (egress_bufmgr_cellrd_valid),
      .egress_bufmgr_cellrd       (egress_bufmgr_cellrd),
      .bufmgr_egress_cellrd_ready (bufmgr_egress_cellrd_ready),
      .bufmgr_egress_cellrsp_valid(bufmgr_egress_cellrsp_valid),
      .bufmgr_egress_cellrsp      (bufmgr_egress_cellrsp),
      .walk_cellram_fetch_valid   (walk_fetch_valid),
      .walk_cellram_fetch_idx     (walk_fetch_idx),
      .cellram_walk_fetch_ready   (walk_fetch_ready),
      .cellram_walk_next_valid    (walk_next_valid),
      .cellram_walk_next          (walk_next),
      .cellram_walk_next_fatal    (walk_next_fatal),
      .cellram_ecc_corrected      (cell_ecc_corrected),
      .cellram_ecc_fatal          (cell_ecc_fatal),
      .cellram_ecc_idx            (cell_ecc_idx)
  );

  // Owner RAM port: init, then joins on even cycles and the walk on odd ones
  always_comb begin
    owner_write_valid = 1'b0;
    owner_write_idx   = init_idx;
    owner_write       = '0;
    if (init_cell) begin
      owner_write_valid = 1'b1;
    end else if (join_valid) begin
      owner_write_valid     = 1'b1;
      owner_write_idx       = join_idx;
      owner_write.allocated = 1'b1;
      owner_write.head      = join_head;
      owner_write.gen       = join_gen;
    end else if (walk_owner_free_valid) begin
      owner_write_valid = 1'b1;
      owner_write_idx   = walk_owner_free_idx;
    end
  end

  // A release needs both the frame pipeline and a descriptor push slot
  assign release_frame_valid = egress_bufmgr_release_valid && release_desc_ready;
  assign bufmgr_egress_release_ready = release_frame_ready;

  ptl_bufmgr_frame #(
      .NUM_CELLS (NUM_CELLS),
      .WALK_DEPTH(WALK_DEPTH)
  ) u_frame (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .init_valid            (init_cell),
      .init_idx              (init_idx),
      .init_done             (init_done_q),
      .join_first_valid      (join_valid && join_first),
      .join_head             (join_head),
      .join_gen              (join_gen),
      .owner_write_valid     (owner_write_valid),
      .owner_write_idx       (owner_write_idx),
      .owner_write           (owner_write),
      .admit_bufmgr_ref_valid(admit_bufmgr_ref_valid),
      .admit_bufmgr_ref      (admit_bufmgr_ref),
      .bufmgr_admit_ref_ready(bufmgr_admit_ref_ready),
      .release_valid         (release_frame_valid),
      .release_head          (egress_bufmgr_release.head),
      .release_ready         (release_frame_ready),
      .audit_enable          (regs_bufmgr_audit_enable),
      .audit_gap             (regs_bufmgr_audit_gap),
      .frame_walk_job_valid  (walk_job_valid),
      .frame_walk_job        (walk_job),
      .walk_frame_slots      (walk_slots),
      .frame_walk_query_head (walk_query_head),
      .frame_walk_query_gen  (walk_query_gen),
      .walk_frame_query_hit  (walk_query_hit),
      .frame_ecc_corrected   (frame_ecc_corrected),
      .frame_quarantine      (frame_quarantine),
      .frame_quarantine_head (frame_quarantine_head),
      .frame_quarantine_port (frame_quarantine_port),
      .owner_ecc_corrected   (owner_ecc_corrected),
      .owner_ecc_fatal       (owner_ecc_fatal),
      .owner_ecc_cell        (owner_ecc_cell),
      .frame_leak_valid      (leak_valid),
      .frame_leak_cell       (leak_cell),
      .frame_leak_port       (leak_port),
      .frame_audit_sweeps    (bufmgr_regs_audit_sweeps),
      .frame_audit_busy      (bufmgr_regs_audit_busy)
  );

  ptl_bufmgr_walk #(
      .NUM_CELLS (NUM_CELLS),
      .WALK_DEPTH(WALK_DEPTH)
  ) u_walk (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .phase_odd               (phase_odd_q),
      .init_valid              (init_cell),
      .init_idx                (init_idx),
      .join_valid              (join_valid),
      .join_idx                (join_idx),
      .join_next               (join_next),
      .frame_walk_job_valid    (walk_job_valid),
      .frame_walk_job          (walk_job),
      .walk_frame_slots        (walk_slots),
      .frame_walk_query_head   (walk_query_head),
      .frame_walk_query_gen    (walk_query_gen),
      .walk_frame_query_hit    (walk_query_hit),
      .walk_owner_free_valid   (walk_owner_free_valid),
      .walk_owner_free_idx     (walk_owner_free_idx),
      .walk_freelist_push_valid(walk_push_valid),
      .walk_freelist_push_cell (walk_push_cell),
      .walk_cellram_fetch_valid(walk_fetch_valid),
      .walk_cellram_fetch_idx  (walk_fetch_idx),
      .cellram_walk_fetch_ready(walk_fetch_ready),
      .cellram_walk_next_valid (walk_next_valid),
      .cellram_walk_next       (walk_next),
      .cellram_walk_next_fatal (walk_next_fatal),
      .bufmgr_admit_freed_valid(bufmgr_admit_freed_valid),
      .bufmgr_admit_freed      (bufmgr_admit_freed),
      .walk_link_corrected     (walk_link_corrected),
      .walk_link_fatal         (walk_link_fatal),
      .walk_link_idx           (walk_link_idx),
      .walk_chain_broken       (walk_chain_broken),
      .walk_busy               (walk_busy),
      .walk_overflow           (walk_overflow)
  );

  // Free list port: init, then the walk on odd cycles and spares on even ones
  assign bufmgr_ingress_spare_ready = init_done_q && !phase_odd_q;
  assign spare_accept = ingress_bufmgr_spare_valid && bufmgr_ingress_spare_ready;
  assign freelist_push_valid = init_cell || walk_push_valid || spare_accept;
  assign freelist_push_cell = init_cell ? init_idx :
      (walk_push_valid ? walk_push_cell : ingress_bufmgr_spare);

  ptl_bufmgr_freelist #(
      .NUM_CELLS(NUM_CELLS)
  ) u_freelist (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .init_done                (init_done_q),
      .freelist_push_valid      (freelist_push_valid),
      .freelist_push_cell       (freelist_push_cell),
      .bufmgr_ingress_cell_valid(bufmgr_ingress_cell_valid),
      .bufmgr_ingress_cell      (bufmgr_ingress_cell),
      .ingress_bufmgr_cell_pop  (ingress_bufmgr_cell_pop),
      .freelist_overflow        (freelist_overflow),
      .freelist_ecc_corrected   (list_ecc_corrected),
      .freelist_ecc_fatal       (list_ecc_fatal),
      .freelist_ecc_idx         (list_ecc_idx)
  );

  // Descriptors
  ptl_bufmgr_desc #(
      .NUM_DESC(NUM_DESC)
  ) u_desc (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .init_done                 (init_done_q),
      .init_push_valid           (init_desc),
      .init_push_desc            (desc_idx_t'(init_count_q)),
      .admit_bufmgr_descwr_valid (admit_bufmgr_descwr_valid),
      .admit_bufmgr_descwr_idx   (admit_bufmgr_descwr_idx),
      .admit_bufmgr_descwr       (admit_bufmgr_descwr),
      .bufmgr_admit_descwr_ready (bufmgr_admit_descwr_ready),
      .egress_bufmgr_descrd_valid(egress_bufmgr_descrd_valid),
      .egress_bufmgr_descrd_idx  (egress_bufmgr_descrd_idx),
      .egress_bufmgr_descrd_tag  (egress_bufmgr_descrd_tag),
      .bufmgr_egress_descrd_ready(bufmgr_egress_descrd_ready),
      .bufmgr_egress_desc_valid  (bufmgr_egress_desc_valid),
      .bufmgr_egress_desc        (bufmgr_egress_desc),
      .bufmgr_egress_desc_tag    (bufmgr_egress_desc_tag),
      .bufmgr_egress_desc_fatal  (bufmgr_egress_desc_fatal),
      .release_desc_valid        (egress_bufmgr_release_valid && release_frame_ready),
      .release_desc              (egress_bufmgr_release.desc),
      .release_desc_ready        (release_desc_ready),
      .bufmgr_admit_desc_valid   (bufmgr_admit_desc_valid),
      .bufmgr_admit_desc         (bufmgr_admit_desc),
      .admit_bufmgr_desc_pop     (admit_bufmgr_desc_pop),
      .desc_ecc_corrected        (desc_ecc_corrected),
      .desc_ecc_fatal            (desc_ecc_fatal),
      .desc_ecc_idx              (desc_ecc_idx),
      .desc_list_ecc_corrected   (desc_list_ecc_corrected),
      .desc_list_ecc_fatal       (desc_list_ecc_fatal)
  );

  // Free counts. A free list entry that fails its check is lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bufmgr_admit_free_cells <= '0;
      bufmgr_admit_free_desc  <= '0;
    end else begin
      bufmgr_admit_free_cells <= bufmgr_admit_free_cells +
          (CELL_W + 1)'(freelist_push_valid && !freelist_overflow) -
          (CELL_W + 1)'(ingress_bufmgr_cell_pop && bufmgr_ingress_cell_valid) -
          (CELL_W + 1)'(list_ecc_fatal);
      bufmgr_admit_free_desc <= bufmgr_admit_free_desc +
          (DESC_W + 1)'(init_desc) +
          (DESC_W + 1)'(egress_bufmgr_release_valid && bufmgr_egress_release_ready) -
          (DESC_W + 1)'(admit_bufmgr_desc_pop && bufmgr_admit_desc_valid) -
          (DESC_W + 1)'(desc_list_ecc_fatal);
    end
  end

  // Error events, one held per source and sent lowest source first
  assign err_raise[SRC_CELL] = cell_ecc_fatal;
  assign err_raise[SRC_DESC] = desc_ecc_fatal;
  assign err_raise[SRC_LINK] = walk_link_fatal || walk_chain_broken;
  assign err_raise[SRC_FRAME] = frame_quarantine;
  assign err_raise[SRC_LEAK] = leak_valid;
  assign err_raise[SRC_LIST] = list_ecc_fatal || desc_list_ecc_fatal;
  assign err_raise[SRC_OWNER] = owner_ecc_fatal;

  assign err_event[SRC_CELL] = '{kind: ERR_CELL_ECC, port: '0, index: 16'(cell_ecc_idx)};
  assign err_event[SRC_DESC] = '{kind: ERR_DESC_ECC, port: '0, index: 16'(desc_ecc_idx)};
  assign err_event[SRC_LINK] = '{kind: ERR_LINK_ECC, port: '0, index: 16'(walk_link_idx)};
  assign err_event[SRC_FRAME] = '{
          kind: ERR_FRAME_ECC,
          port: frame_quarantine_port,
          index: 16'(frame_quarantine_head)
      };
  assign err_event[SRC_LEAK] = '{kind: ERR_LEAK, port: leak_port, index: 16'(leak_cell)};
  assign err_event[SRC_LIST] = '{kind: ERR_LINK_ECC, port: '0, index: 16'(list_ecc_idx)};
  assign err_event[SRC_OWNER] = '{kind: ERR_OWNER_ECC, port: '0, index: 16'(owner_ecc_cell)};

  always_comb begin
    err_send = '0;
    for (int unsigned k = 0; k < NUM_ERR_SOURCES; k++) begin
      if (err_pending_q[k] && (err_send == '0)) begin
        err_send[k] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_pending_q        <= '0;
      bufmgr_irq_err_valid <= 1'b0;
    end else begin
      err_pending_q        <= (err_pending_q & ~err_send) | err_raise;
      bufmgr_irq_err_valid <= |err_send;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < NUM_ERR_SOURCES; k++) begin
      if (err_raise[k] && !(err_pending_q[k] && !err_send[k])) begin
        err_held_q[k] <= err_event[k];
      end
      if (err_send[k]) begin
        bufmgr_irq_err <= err_held_q[k];
      end
    end
  end

  // Counters
  assign corrected_sum = 3'(cell_ecc_corrected) + 3'(desc_ecc_corrected) +
      3'(walk_link_corrected) + 3'(frame_ecc_corrected) + 3'(owner_ecc_corrected) +
      3'(list_ecc_corrected || desc_list_ecc_corrected);
  assign fatal_sum = 3'(cell_ecc_fatal) + 3'(desc_ecc_fatal) + 3'(walk_link_fatal) +
      3'(frame_quarantine) + 3'(owner_ecc_fatal) + 3'(list_ecc_fatal || desc_list_ecc_fatal);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bufmgr_regs_ecc_corrected <= '0;
      bufmgr_regs_ecc_fatal     <= '0;
      bufmgr_regs_leak_cells    <= '0;
    end else begin
      bufmgr_regs_ecc_corrected <= bufmgr_regs_ecc_corrected + 32'(corrected_sum);
      bufmgr_regs_ecc_fatal     <= bufmgr_regs_ecc_fatal + 32'(fatal_sum);
      bufmgr_regs_leak_cells    <= bufmgr_regs_leak_cells + 32'(leak_valid);
    end
  end

endmodule
