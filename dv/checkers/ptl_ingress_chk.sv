// Handshake, priority and cell-holding checks for ptl_ingress
module ptl_ingress_chk
  import ptl_pkg::*;
#(
    parameter int unsigned COMMIT_WAIT   = 32,
    parameter int unsigned COMMIT_COPIES = 24,
    parameter int unsigned DUE_COPIES = 34,
    parameter int unsigned COMMIT_OVERDUE = 16
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_PORTS-1:0] ingress_xing_ready,
    input logic [NUM_PORTS-1:0] xing_ingress_port_up,

    input logic  bufmgr_ingress_cell_valid,
    input logic  ingress_bufmgr_cell_pop,
    input logic  ingress_bufmgr_spare_valid,
    input cell_t ingress_bufmgr_spare,
    input logic  bufmgr_ingress_spare_ready,

    input logic     ingress_bufmgr_cellwr_valid,
    input cell_wr_t ingress_bufmgr_cellwr,
    input logic     bufmgr_ingress_cellwr_ready,

    input logic     ingress_parser_hdr_valid,
    input hdr_req_t ingress_parser_hdr,
    input logic     parser_ingress_hdr_ready,

    input logic    ingress_admit_commit_valid,
    input commit_t ingress_admit_commit,
    input logic    admit_ingress_commit_ready,

    input logic bufmgr_ingress_init_done,
    input logic admit_ingress_frame_done,

    // Arbitration inside the unit
    input logic               cellwr_load,
    input logic [NUM_CTX-1:0] cellwr_grant,
    input logic [NUM_CTX-1:0] ctx_cellwr_req,
    input logic               hdr_load,
    input logic [NUM_CTX-1:0] hdr_grant,
    input logic [NUM_CTX-1:0] ctx_hdr_req,
    input logic               commit_load,
    input logic [NUM_CTX-1:0] commit_grant,
    input logic [NUM_CTX-1:0] ctx_commit_req,
    input logic [NUM_CTX-1:0] ctx_express,

    // Commit gate
    input logic [NUM_CTX-1:0][$clog2(NUM_PORTS+1)-1:0] ctx_copies,
    input logic [$clog2(19*NUM_PORTS+1)-1:0] ahead_copies,
    input logic [3:0] commit_hold,
    input logic [3:0] commit_hold_due,
    input logic [3:0] commit_level_due,
    input logic [3:0] commit_level_overdue,
    input logic flight_full,
    input logic flight_empty,

    // Pool gate
    input logic [NUM_CTX-1:0] alloc_grant,
    input logic [NUM_CTX-1:0] ctx_alloc_credited,
    input logic               take_credited_q,
    input logic               take_open_q
);

  localparam logic [NUM_CTX-1:0] HOST_MASK = NUM_CTX'(1) << HOST_CTX;
  localparam logic [NUM_CTX-1:0] NET_MASK = ~HOST_MASK;
  localparam logic [NUM_CTX-1:0] LINK_MASK = (NUM_CTX'(1) << UPLINK_CTX_BASE) - 1'b1;
  localparam logic [NUM_CTX-1:0] UPLINK_MASK = NET_MASK & ~LINK_MASK;

  // Committed frames not yet reported by admission: the commit output
  // register, up to ten in the stream filter and up to eight in FRER
  localparam int unsigned FLIGHT_FRAMES = 19;

  // Cells popped and not yet written or returned: two held and two staged per
  // context, plus the one in the write register
  localparam int unsigned HELD_LIMIT = 4 * NUM_CTX + 1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Output handshakes hold until taken
  a_cellwr_hold :
  assert property (ingress_bufmgr_cellwr_valid && !bufmgr_ingress_cellwr_ready |=>
                   ingress_bufmgr_cellwr_valid && $stable(
      ingress_bufmgr_cellwr
  ));
  a_hdr_hold :
  assert property (ingress_parser_hdr_valid && !parser_ingress_hdr_ready |=>
                   ingress_parser_hdr_valid && $stable(
      ingress_parser_hdr
  ));
  a_commit_hold :
  assert property (ingress_admit_commit_valid && !admit_ingress_commit_ready |=>
                   ingress_admit_commit_valid && $stable(
      ingress_admit_commit
  ));
  a_spare_hold :
  assert property (ingress_bufmgr_spare_valid && !bufmgr_ingress_spare_ready |=>
                   ingress_bufmgr_spare_valid && $stable(
      ingress_bufmgr_spare
  ));

  a_pop_valid :
  assert property (ingress_bufmgr_cell_pop |-> bufmgr_ingress_cell_valid);

  // Nothing is taken from a port that is down or before init
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_down_ready :
    assert property (!xing_ingress_port_up[p] |-> !ingress_xing_ready[p]);
    a_init_ready :
    assert property (!bufmgr_ingress_init_done |-> !ingress_xing_ready[p]);
  end

  // One winner per load, and an express network request wins the cell
  // writes and header requests
  a_cellwr_onehot :
  assert property ($onehot0(cellwr_grant));
  a_hdr_onehot :
  assert property ($onehot0(hdr_grant));
  a_commit_onehot :
  assert property ($onehot0(commit_grant));

  a_cellwr_express_first :
  assert property (cellwr_load && ((ctx_cellwr_req & ctx_express & NET_MASK) != '0) |->
                   ((cellwr_grant & ctx_express & NET_MASK) != '0));
  a_cellwr_host_last :
  assert property (cellwr_load && ((ctx_cellwr_req & NET_MASK) != '0) |->
                   ((cellwr_grant & HOST_MASK) == '0));
  // Commit gate. The model keeps the copies of every committed frame in
  // commit order until admission reports it. A waiting level that is not due
  // commits only with no copies ahead, or within COMMIT_COPIES of them,
  // passed by at most one frame's copies when the frame started to wait in
  // the cycle before. A due level has DUE_COPIES instead, and an overdue one
  // no bound.
  localparam int unsigned MAX_COPIES = NUM_PORTS - 1;

  logic        [NUM_CTX-1:0] waiting_mask;
  int unsigned               flight_model  [$];
  int unsigned               flight_frames;
  int unsigned               model_copies;
  int unsigned               granted_copies;
  logic                      commit_due;
  logic                      commit_overdue;

  assign waiting_mask = ~ctx_express & ~UPLINK_MASK;

  always_comb begin
    granted_copies = 0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      if (commit_grant[c]) granted_copies = 32'(ctx_copies[c]);
    end
    commit_due = ((commit_grant & ~ctx_express & LINK_MASK) != '0) ? commit_level_due[2] :
        commit_level_due[3];
    commit_overdue = ((commit_grant & ~ctx_express & LINK_MASK) != '0) ?
        commit_level_overdue[2] : commit_level_overdue[3];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_model.delete();
      model_copies = 0;
    end else begin
      if (admit_ingress_frame_done) begin
        if (flight_model.size() == 0) begin
          $error("ptl_ingress_chk: frame done with no frame in flight");
        end else begin
          model_copies -= flight_model[0];
          void'(flight_model.pop_front());
        end
      end
      if (commit_load) begin
        flight_model.push_back(granted_copies);
        model_copies += granted_copies;
      end
    end
    flight_frames = flight_model.size();
  end

  a_flight_bound :
  assert property (flight_frames <= FLIGHT_FRAMES);
  a_flight_push :
  assert property (commit_load |-> !flight_full);
  a_flight_pop :
  assert property (admit_ingress_frame_done |-> !flight_empty);
  a_ahead_model :
  assert property (32'(ahead_copies) == model_copies);
  a_copies_range :
  assert property (commit_load |-> (granted_copies >= 1) && (granted_copies <= MAX_COPIES));
  a_gate_copies :
  assert property (commit_load && ((commit_grant & waiting_mask) != '0) && !commit_overdue |->
                   (ahead_copies == '0) || (32'(ahead_copies) + granted_copies <=
                   (commit_due ? DUE_COPIES : COMMIT_COPIES) + MAX_COPIES));
  a_gate_fast_levels :
  assert property ((commit_hold[1:0] == '0) && (commit_hold_due[1:0] == '0));

  // Commits go to the uplinks first. Below them a level that requests is
  // served within the wait limit of the pick, counted in commits of the
  // other levels below the uplinks, and one more for each of the two other
  // levels that may have become due first. The commit gate can hold a due
  // level for COMMIT_OVERDUE more commits.
  a_commit_uplink_first :
  assert property (commit_load && ((ctx_commit_req & UPLINK_MASK) != '0) |->
                   ((commit_grant & UPLINK_MASK) != '0));

  logic [2:0][NUM_CTX-1:0] commit_level_mask;
  assign commit_level_mask[0] = ctx_express & ~UPLINK_MASK;
  assign commit_level_mask[1] = ~ctx_express & LINK_MASK;
  assign commit_level_mask[2] = ~ctx_express & HOST_MASK;

  for (genvar l = 0; l < 3; l++) begin : g_commit_wait
    int unsigned waited;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waited <= 0;
      end else if (((ctx_commit_req & commit_level_mask[l]) == '0)
                   || (commit_load && ((commit_grant & commit_level_mask[l]) != '0))) begin
        waited <= 0;
      end else if (commit_load && ((commit_grant & UPLINK_MASK) == '0)) begin
        waited <= waited + 1;
      end
    end

    a_commit_wait :
    assert property (waited <= COMMIT_WAIT + COMMIT_OVERDUE + 2);
  end

  a_hdr_express_first :
  assert property (hdr_load && ((ctx_hdr_req & ctx_express & NET_MASK) != '0) |->
                   ((hdr_grant & ctx_express & NET_MASK) != '0));

  // Every pop passes the gate of its kind
  a_pop_credited_gate :
  assert property (ingress_bufmgr_cell_pop && ((alloc_grant & ctx_alloc_credited) != '0) |->
                   take_credited_q);
  a_pop_open_gate :
  assert property (ingress_bufmgr_cell_pop && ((alloc_grant & ~ctx_alloc_credited) != '0) |->
                   take_open_q);
  a_pop_onehot :
  assert property (ingress_bufmgr_cell_pop |-> $onehot(alloc_grant));

  // Commit contents
  a_commit_cells :
  assert property (ingress_admit_commit_valid |->
                   ((ingress_admit_commit.cells != '0) || (ingress_admit_commit.err == WERR_NO_SPACE)) &&
                   (32'(ingress_admit_commit.len) <= 32'(ingress_admit_commit.cells) * CELL_BYTES));
  a_cellwr_last_next :
  assert property (ingress_bufmgr_cellwr_valid && !ingress_bufmgr_cellwr.last |->
                   ingress_bufmgr_cellwr.next != ingress_bufmgr_cellwr.idx);
  a_cellwr_first_head :
  assert property (ingress_bufmgr_cellwr_valid && ingress_bufmgr_cellwr.first |->
                   ingress_bufmgr_cellwr.head == ingress_bufmgr_cellwr.idx);

  // Cells held by the unit stay bounded
  int unsigned held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 0;
    end else begin
      held <= held + 32'(ingress_bufmgr_cell_pop && bufmgr_ingress_cell_valid)
          - 32'(ingress_bufmgr_spare_valid && bufmgr_ingress_spare_ready)
          - 32'(ingress_bufmgr_cellwr_valid && bufmgr_ingress_cellwr_ready);
    end
  end

  a_held_bound :
  assert property (held <= HELD_LIMIT);

endmodule

bind ptl_ingress ptl_ingress_chk #(
    .COMMIT_WAIT  (COMMIT_WAIT),
    .COMMIT_COPIES(COMMIT_COPIES),
    .DUE_COPIES(DUE_COPIES),
    .COMMIT_OVERDUE(COMMIT_OVERDUE)
) u_ingress_chk (
    .*,
    .commit_level_due(u_commit_pick.level_due),
    .commit_level_overdue(u_commit_pick.level_overdue)
);
