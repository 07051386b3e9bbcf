// Frame state by head cell, and the leak audit. Every operation on the frame
// state RAM passes one read-modify-write pipeline (issue, RAM, check and
// modify, write), and a bypass from the three writes a read can miss lets
// operations on one frame follow each other every cycle. The audit sweeps the
// owner RAM and checks the frame of each allocated cell through the same
// pipeline. A cell found with the same dead owner on two sweeps in a row is a
// leak and is freed.
module ptl_bufmgr_frame
  import ptl_pkg::*;
  import ptl_bufmgr_pkg::*;
#(
    // Sizes shadow the package defaults they are taken from
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CELLS = ptl_pkg::NUM_CELLS,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned WALK_DEPTH = 8,
    parameter int unsigned CANDIDATE_DEPTH = 16,
    parameter int unsigned AUDIT_PATIENCE = 4,
    localparam int unsigned CELL_AW = $clog2(NUM_CELLS),
    localparam int unsigned WALK_COUNT_W = $clog2(WALK_DEPTH + 1)
) (
    input logic  clk,
    input logic  rst_n,
    input logic  init_valid,
    input cell_t init_idx,
    input logic  init_done,

    // First cell of a frame written
    input logic              join_first_valid,
    input cell_t             join_head,
    input logic  [GEN_W-1:0] join_gen,

    // Owner RAM write port
    input logic   owner_write_valid,
    input cell_t  owner_write_idx,
    input owner_t owner_write,

    // Reference count set and copy release
    input  logic     admit_bufmgr_ref_valid,
    input  ref_set_t admit_bufmgr_ref,
    output logic     bufmgr_admit_ref_ready,
    input  logic     release_valid,
    input  cell_t    release_head,
    output logic     release_ready,

    // Audit pacing
    input logic        audit_enable,
    input logic [15:0] audit_gap,

    // Free walk
    output logic                         frame_walk_job_valid,
    output walk_job_t                    frame_walk_job,
    input  logic      [WALK_COUNT_W-1:0] walk_frame_slots,
    output cell_t                        frame_walk_query_head,
    output logic      [       GEN_W-1:0] frame_walk_query_gen,
    input  logic                         walk_frame_query_hit,

    // Events
    output logic         frame_ecc_corrected,
    output logic         frame_quarantine,
    output cell_t        frame_quarantine_head,
    output port_t        frame_quarantine_port,
    output logic         owner_ecc_corrected,
    output logic         owner_ecc_fatal,
    output cell_t        owner_ecc_cell,
    output logic         frame_leak_valid,
    output cell_t        frame_leak_cell,
    output port_t        frame_leak_port,
    output logic  [31:0] frame_audit_sweeps,
    output logic         frame_audit_busy
);

  typedef struct packed {
    frame_op_t    op;
    logic         write;
    frame_state_t state;
    logic         job;
    logic         candidate;
    logic         quarantine;
    logic         corrected;
  } write_stage_t;

  typedef struct packed {
    cell_t        head;
    frame_state_t state;
  } history_t;

  typedef struct packed {
    cell_t            swept;
    cell_t            head;
    logic [GEN_W-1:0] gen;
    logic             parity;
  } candidate_t;

  // Issue
  logic                                         slots_ok;
  logic         [                          2:0] inflight;
  logic                                         grant_first;
  logic                                         grant_ref;
  logic                                         grant_release;
  logic                                         grant_audit;
  logic                                         prefer_release_q;
  logic                                         audit_urgent;
  logic         [                          2:0] audit_wait_q;
  frame_op_t                                    issue_op;
  logic                                         issue_valid;

  // Pipeline
  logic                                         stage_b_valid_q;
  logic                                         stage_c_valid_q;
  logic                                         stage_d_valid_q;
  logic                                         history1_valid_q;
  logic                                         history2_valid_q;
  frame_op_t                                    stage_b_q;
  frame_op_t                                    stage_c_q;
  write_stage_t                                 stage_d_q;
  write_stage_t                                 stage_d;
  history_t                                     history1_q;
  history_t                                     history2_q;
  logic         [             FRAME_CODE_W-1:0] frame_rdata;
  logic         [             FRAME_CODE_W-1:0] frame_raw_q;
  logic         [             FRAME_CODE_W-1:0] frame_wcode;
  frame_state_t                                 frame_ram;
  logic                                         frame_corrected;
  logic                                         frame_fatal;
  frame_state_t                                 current;
  logic                                         bypass;
  logic                                         current_fatal;
  logic                                         freeing_active;
  logic                                         alive;
  logic         [                 REFCNT_W-1:0] refcount_sum;
  logic                                         frame_write_valid;
  cell_t                                        frame_write_idx;
  frame_state_t                                 frame_write_state;

  // Audit sweep
  logic                                         audit_issue;
  logic         [                  CELL_AW-1:0] sweep_cell_q;
  logic                                         sweep_parity_q;
  logic         [                         15:0] gap_count_q;
  logic                                         owner_read_q;
  logic                                         owner_data_valid_q;
  cell_t                                        owner_read_cell_q;
  cell_t                                        owner_data_cell_q;
  logic                                         owner_read_parity_q;
  logic                                         owner_data_parity_q;
  logic         [             OWNER_CODE_W-1:0] owner_rdata;
  logic         [             OWNER_CODE_W-1:0] owner_data_q;
  logic         [             OWNER_CODE_W-1:0] owner_wcode;
  owner_t                                       owner_data;
  logic                                         owner_corrected;
  logic                                         owner_fatal;
  logic                                         audit_valid_q;
  frame_op_t                                    audit_op_q;

  // Candidates
  logic                                         candidate_push;
  // A full list drops new candidates, which the next sweep finds again
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                         candidate_full;
  logic         [$clog2(CANDIDATE_DEPTH+1)-1:0] candidate_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         candidate_pop;
  candidate_t                                   candidate_front;
  logic                                         candidate_empty;
  logic                                         front_old;
  logic                                         front_match;
  logic                                         front_stale;
  logic                                         leak_confirm;

  // Issue arbitration. The first cell of a frame always wins, because its
  // slot is fixed by the cell write phase.
  assign inflight = 3'(stage_b_valid_q && stage_b_q.op != FOP_FIRST) +
      3'(stage_c_valid_q && stage_c_q.op != FOP_FIRST) +
      3'(stage_d_valid_q && stage_d_q.op.op != FOP_FIRST);
  assign slots_ok = init_done && (WALK_COUNT_W + 1)'(walk_frame_slots) > (WALK_COUNT_W + 1)'(inflight);

  // An audit check that has waited AUDIT_PATIENCE cycles goes ahead of
  // counts and releases, which bounds the sweep time under full load.
  assign audit_urgent = audit_valid_q && (audit_wait_q == 3'(AUDIT_PATIENCE));
  assign grant_first = join_first_valid;
  assign grant_release = !join_first_valid && slots_ok && !audit_urgent && release_valid &&
      (!admit_bufmgr_ref_valid || prefer_release_q);
  assign grant_ref = !join_first_valid && slots_ok && !audit_urgent && admit_bufmgr_ref_valid &&
      !grant_release;
  assign grant_audit = !join_first_valid && slots_ok && audit_valid_q &&
      (audit_urgent || (!admit_bufmgr_ref_valid && !release_valid));
  assign bufmgr_admit_ref_ready = grant_ref;
  assign release_ready = grant_release;
  assign issue_valid = grant_first || grant_ref || grant_release || grant_audit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_release_q <= 1'b0;
    end else if (grant_ref || grant_release) begin
      prefer_release_q <= grant_ref;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      audit_wait_q <= '0;
    end else if (!audit_valid_q || grant_audit) begin
      audit_wait_q <= '0;
    end else if (!audit_urgent) begin
      audit_wait_q <= audit_wait_q + 1'b1;
    end
  end

  always_comb begin
    issue_op = '0;
    if (grant_first) begin
      issue_op.op   = FOP_FIRST;
      issue_op.head = join_head;
      issue_op.gen  = join_gen;
    end else if (grant_ref) begin
      issue_op.op      = FOP_REF;
      issue_op.head    = admit_bufmgr_ref.head;
      issue_op.count   = admit_bufmgr_ref.count;
      issue_op.cells   = admit_bufmgr_ref.cells;
      issue_op.in_port = admit_bufmgr_ref.in_port;
      issue_op.tclass  = admit_bufmgr_ref.tclass;
    end else if (grant_release) begin
      issue_op.op   = FOP_REL;
      issue_op.head = release_head;
    end else begin
      issue_op = audit_op_q;
    end
  end

  // Frame state RAM
  ptl_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(FRAME_CODE_W)
  ) u_frame (
      .clk    (clk),
      .rd_en  (issue_valid),
      .rd_addr(issue_op.head[CELL_AW-1:0]),
      .rd_data(frame_rdata),
      .wr_en  (frame_write_valid),
      .wr_addr(frame_write_idx[CELL_AW-1:0]),
      .wr_data(frame_wcode)
  );

  // Stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_b_valid_q  <= 1'b0;
      stage_c_valid_q  <= 1'b0;
      stage_d_valid_q  <= 1'b0;
      history1_valid_q <= 1'b0;
      history2_valid_q <= 1'b0;
    end else begin
      stage_b_valid_q  <= issue_valid;
      stage_c_valid_q  <= stage_b_valid_q;
      stage_d_valid_q  <= stage_c_valid_q;
      history1_valid_q <= stage_d_valid_q && stage_d_q.write;
      history2_valid_q <= history1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      stage_b_q <= issue_op;
    end
    if (stage_b_valid_q) begin
      stage_c_q   <= stage_b_q;
      frame_raw_q <= frame_rdata;
    end
    if (stage_c_valid_q) begin
      stage_d_q <= stage_d;
    end
    if (stage_d_valid_q) begin
      history1_q.head  <= stage_d_q.op.head;
      history1_q.state <= stage_d_q.state;
    end
    if (history1_valid_q) begin
      history2_q.head  <= history1_q.head;
      history2_q.state <= history1_q.state;
    end
  end

  // Check, bypass and modify
  ptl_secded_dec #(
      .DATA_W($bits(frame_state_t))
  ) u_frame_decode (
      .code     (frame_raw_q),
      .data     (frame_ram),
      .corrected(frame_corrected),
      .fatal    (frame_fatal)
  );

  always_comb begin
    bypass  = 1'b1;
    current = frame_ram;
    if (stage_d_valid_q && stage_d_q.write && stage_d_q.op.head == stage_c_q.head) begin
      current = stage_d_q.state;
    end else if (history1_valid_q && history1_q.head == stage_c_q.head) begin
      current = history1_q.state;
    end else if (history2_valid_q && history2_q.head == stage_c_q.head) begin
      current = history2_q.state;
    end else begin
      bypass = 1'b0;
    end
  end

  assign current_fatal = !bypass && frame_fatal;

  // A frame being walked is alive until its walk ends
  assign frame_walk_query_head = stage_c_q.head;
  assign frame_walk_query_gen = stage_c_q.gen;
  assign freeing_active = walk_frame_query_hit ||
      (stage_d_valid_q && stage_d_q.job && stage_d_q.op.head == stage_c_q.head &&
       stage_d_q.state.gen == stage_c_q.gen);

  assign alive = current_fatal || current.quarantined ||
      ((current.gen == stage_c_q.gen) &&
       (current.building || current.refcount != '0 || (current.freeing && freeing_active)));

  // A release may overtake its reference count set, so the set adds
  assign refcount_sum = current.refcount + stage_c_q.count;

  always_comb begin
    stage_d           = '0;
    stage_d.op        = stage_c_q;
    stage_d.state     = current;
    stage_d.corrected = !bypass && frame_corrected;
    case (stage_c_q.op)
      FOP_FIRST: begin
        stage_d.write          = 1'b1;
        stage_d.state          = '0;
        stage_d.state.building = 1'b1;
        stage_d.state.gen      = stage_c_q.gen;
      end
      FOP_REF: begin
        if (current_fatal) begin
          stage_d.write             = 1'b1;
          stage_d.quarantine        = 1'b1;
          stage_d.state.quarantined = 1'b1;
        end else if (!current.quarantined) begin
          stage_d.write          = 1'b1;
          stage_d.state.refcount = refcount_sum;
          stage_d.state.building = 1'b0;
          stage_d.state.cells    = stage_c_q.cells;
          stage_d.state.in_port  = stage_c_q.in_port;
          stage_d.state.tclass   = stage_c_q.tclass;
          if (refcount_sum == '0) begin
            stage_d.state.freeing = 1'b1;
            stage_d.job           = 1'b1;
          end
        end
      end
      FOP_REL: begin
        if (current_fatal) begin
          stage_d.write             = 1'b1;
          stage_d.quarantine        = 1'b1;
          stage_d.state.quarantined = 1'b1;
        end else if (!current.quarantined) begin
          stage_d.write          = 1'b1;
          stage_d.state.refcount = current.refcount - 1'b1;
          if (current.refcount == REFCNT_W'(1) && !current.building) begin
            stage_d.state.freeing = 1'b1;
            stage_d.job           = 1'b1;
          end
        end
      end
      default: begin
        stage_d.candidate = stage_c_q.allocated && !stage_c_q.owner_fatal && !alive;
      end
    endcase
  end

  // Write back
  assign frame_write_valid = init_valid || (stage_d_valid_q && stage_d_q.write);
  assign frame_write_idx   = init_valid ? init_idx : stage_d_q.op.head;
  assign frame_write_state = init_valid ? '0 : stage_d_q.state;

  ptl_secded_enc #(
      .DATA_W($bits(frame_state_t))
  ) u_frame_encode (
      .data(frame_write_state),
      .code(frame_wcode)
  );

  // Candidates from the last sweep come first, in cell order
  assign front_old = !candidate_empty && (candidate_front.parity != stage_d_q.op.parity);
  assign front_match = front_old && (candidate_front.swept == stage_d_q.op.swept);
  assign front_stale = front_old && (candidate_front.swept < stage_d_q.op.swept);
  assign leak_confirm = stage_d_valid_q && (stage_d_q.op.op == FOP_AUDIT) && front_match &&
      stage_d_q.candidate && (candidate_front.head == stage_d_q.op.head) &&
      (candidate_front.gen == stage_d_q.op.gen);
  assign candidate_pop = stage_d_valid_q && (stage_d_q.op.op == FOP_AUDIT) &&
      (front_match || front_stale);
  assign candidate_push = stage_d_valid_q && (stage_d_q.op.op == FOP_AUDIT) &&
      stage_d_q.candidate && !leak_confirm;

  ptl_fifo #(
      .WIDTH($bits(candidate_t)),
      .DEPTH(CANDIDATE_DEPTH)
  ) u_candidates (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (candidate_push),
      .push_data({stage_d_q.op.swept, stage_d_q.op.head, stage_d_q.op.gen, stage_d_q.op.parity}),
      .full     (candidate_full),
      .pop      (candidate_pop),
      .pop_data (candidate_front),
      .empty    (candidate_empty),
      .count    (candidate_count)
  );

  // Walk jobs: a frame whose count reached zero, or one leaked cell
  assign frame_walk_job_valid = (stage_d_valid_q && stage_d_q.job) || leak_confirm;

  always_comb begin
    frame_walk_job         = '0;
    frame_walk_job.in_port = stage_d_q.state.in_port;
    frame_walk_job.tclass  = stage_d_q.state.tclass;
    if (leak_confirm) begin
      frame_walk_job.head  = stage_d_q.op.swept;
      frame_walk_job.gen   = stage_d_q.op.gen;
      frame_walk_job.cells = CELL_CNT_W'(1);
      frame_walk_job.leak  = 1'b1;
    end else begin
      frame_walk_job.head  = stage_d_q.op.head;
      frame_walk_job.gen   = stage_d_q.state.gen;
      frame_walk_job.cells = stage_d_q.state.cells;
    end
  end

  // Owner RAM
  ptl_secded_enc #(
      .DATA_W($bits(owner_t))
  ) u_owner_encode (
      .data(owner_write),
      .code(owner_wcode)
  );

  ptl_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(OWNER_CODE_W)
  ) u_owner (
      .clk    (clk),
      .rd_en  (audit_issue),
      .rd_addr(sweep_cell_q),
      .rd_data(owner_rdata),
      .wr_en  (owner_write_valid),
      .wr_addr(owner_write_idx[CELL_AW-1:0]),
      .wr_data(owner_wcode)
  );

  // Audit sweep, one owner read at a time. A sweep that has started runs to
  // its last cell after the enable is cleared, so the busy status means a
  // whole sweep.
  assign audit_issue = init_done && (audit_enable || (sweep_cell_q != '0)) &&
      (gap_count_q == '0) && !owner_read_q && !owner_data_valid_q &&
      (!audit_valid_q || grant_audit);
  assign frame_audit_busy = init_done && (audit_enable || (sweep_cell_q != '0) || owner_read_q ||
      owner_data_valid_q || audit_valid_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_cell_q       <= '0;
      sweep_parity_q     <= 1'b0;
      gap_count_q        <= '0;
      owner_read_q       <= 1'b0;
      owner_data_valid_q <= 1'b0;
      audit_valid_q      <= 1'b0;
      frame_audit_sweeps <= '0;
    end else begin
      if (audit_issue) begin
        sweep_cell_q <= sweep_cell_q + 1'b1;
        gap_count_q  <= audit_gap;
        if (sweep_cell_q == CELL_AW'(NUM_CELLS - 1)) begin
          sweep_parity_q     <= !sweep_parity_q;
          frame_audit_sweeps <= frame_audit_sweeps + 1'b1;
        end
      end else if (gap_count_q != '0) begin
        gap_count_q <= gap_count_q - 1'b1;
      end
      owner_read_q       <= audit_issue;
      owner_data_valid_q <= owner_read_q;
      if (owner_data_valid_q) begin
        audit_valid_q <= 1'b1;
      end else if (grant_audit) begin
        audit_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (audit_issue) begin
      owner_read_cell_q   <= cell_t'(sweep_cell_q);
      owner_read_parity_q <= sweep_parity_q;
    end
    if (owner_read_q) begin
      owner_data_q        <= owner_rdata;
      owner_data_cell_q   <= owner_read_cell_q;
      owner_data_parity_q <= owner_read_parity_q;
    end
    if (owner_data_valid_q) begin
      audit_op_q             <= '0;
      audit_op_q.op          <= FOP_AUDIT;
      audit_op_q.head        <= owner_data.head;
      audit_op_q.gen         <= owner_data.gen;
      audit_op_q.swept       <= owner_data_cell_q;
      audit_op_q.allocated   <= owner_data.allocated;
      audit_op_q.owner_fatal <= owner_fatal;
      audit_op_q.parity      <= owner_data_parity_q;
    end
  end

  ptl_secded_dec #(
      .DATA_W($bits(owner_t))
  ) u_owner_decode (
      .code     (owner_data_q),
      .data     (owner_data),
      .corrected(owner_corrected),
      .fatal    (owner_fatal)
  );

  // Events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_ecc_corrected <= 1'b0;
      frame_quarantine    <= 1'b0;
      owner_ecc_corrected <= 1'b0;
      owner_ecc_fatal     <= 1'b0;
      frame_leak_valid    <= 1'b0;
    end else begin
      frame_ecc_corrected <= stage_d_valid_q && stage_d_q.corrected;
      frame_quarantine    <= stage_d_valid_q && stage_d_q.quarantine;
      owner_ecc_corrected <= owner_data_valid_q && owner_corrected;
      owner_ecc_fatal     <= owner_data_valid_q && owner_fatal;
      frame_leak_valid    <= leak_confirm;
    end
  end

  always_ff @(posedge clk) begin
    if (owner_data_valid_q) begin
      owner_ecc_cell <= owner_data_cell_q;
    end
    if (stage_d_valid_q) begin
      frame_quarantine_head <= stage_d_q.op.head;
      frame_quarantine_port <= stage_d_q.state.in_port;
      frame_leak_cell       <= stage_d_q.op.swept;
      frame_leak_port       <= stage_d_q.state.in_port;
    end
  end

endmodule
